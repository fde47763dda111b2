#!/usr/bin/env bash
# Synthesizes the small build and runs its netlist from unknown state in Icarus and through one top-level test.
set -euo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "${1:-$repo/build/gate}")
test_name=${GATE_TEST:-one_pc_single}
test_seed=${GATE_SEED:-1}
flow="${FLOW_HOME:?FLOW_HOME is not set}"
lib_dir="$flow/platforms/asap7/lib/NLDM"
cell_dir="$flow/platforms/asap7/verilog/stdcell"
export TMPDIR=/tmp
export TERM="${TERM:-xterm}"
[ "$TERM" = dumb ] && export TERM=xterm
mkdir -p "$out"

libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
lib_args=""
for lib in "${libs[@]}"; do
  lib_args+=" -liberty $lib"
done
dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"
rtl_files=$(grep -v '^\s*$' "$repo/rtl/hbc_small.f" | sed "s|^|$repo/|" | tr '\n' ' ')

# SYNTHESIS
# Every RAM wrapper instance is kept as a black box and simulated with the behavioural wrapper, so
# the netlist holds no memory arrays. Each instance is its own module after elaboration, so its
# black box carries its own port widths.
if [ -s "$out/hbc_top_flat.v" ] && [ -z "$(find $rtl_files -newer "$out/hbc_top_flat.v")" ]; then
  echo "gate: netlist is newer than the RTL, synthesis skipped"
else
  /usr/bin/time -v -o "$out/synth_time.txt" yosys -l "$out/synth.log" -q -p "
    read_slang --top hbc_top --keep-hierarchy $rtl_files
    hierarchy -check -top hbc_top
    blackbox hbc_ram_1r1w\$*
    synth -flatten -top hbc_top
    dfflibmap $lib_args $dont_use
    abc $lib_args $dont_use
    setundef -zero
    hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
    opt_clean -purge
    tee -o $out/stat.txt stat $lib_args
    write_verilog -noattr -noexpr $out/hbc_top_gate.v
    write_verilog -noattr -blackboxes $out/ram_boxes.v
    read_liberty -ignore_miss_func ${libs[*]}
    hierarchy -top hbc_top
    flatten
    opt_clean
    write_verilog -noattr $out/hbc_top_flat.v
  " || { echo "gate: synthesis failed (see $out/synth.log)"; exit 1; }
fi

cells=$(awk '$NF == "cells" && $1 ~ /^[0-9]+$/ {n = $1} END {print n}' "$out/stat.txt")
seconds=$(awk -F': ' '/Elapsed \(wall clock\)/ {print $2}' "$out/synth_time.txt")
memory_kb=$(awk -F': ' '/Maximum resident set size/ {print $2}' "$out/synth_time.txt")
[ -n "$cells" ] || { echo "gate: no cell count in $out/stat.txt"; exit 1; }
echo "gate: synthesis cells=$cells wall=$seconds peak_rss_mb=$((memory_kb / 1024))"

# RAM MODELS
# Each black box becomes a shell around the behavioural wrapper, sized from its own ports.
sed -e '/^endmodule/i\  hbc_ram_1r1w #(.DEPTH(1 << $bits(wr_addr)), .WIDTH($bits(wr_data))) u_ram (.*);' \
  "$out/ram_boxes.v" > "$out/ram_models.v"
grep -q 'u_ram' "$out/ram_models.v" || { echo "gate: no RAM black box in the netlist"; exit 1; }

# RESET FROM UNKNOWN STATE
cell_models=$(ls "$cell_dir"/*RVT*.v)
iverilog -g2012 -o "$out/reset_tb.vvp" -s hbc_gate_reset_tb \
  "$repo/rtl/cfg_small/hbc_cfg_pkg.sv" "$repo/rtl/hbc_pkg.sv" \
  $cell_models "$cell_dir/empty.v" "$repo/rtl/prim/hbc_ram_1r1w.sv" "$out/ram_models.v" \
  "$out/hbc_top_gate.v" "$repo/dv/gate/hbc_gate_reset_tb.sv" > "$out/reset_compile.log" 2>&1 \
  || { echo "gate: Icarus compile failed (see $out/reset_compile.log)"; exit 1; }
vvp -n "$out/reset_tb.vvp" > "$out/reset.log" 2>&1 || true
grep -E '^(PASS|FAIL|unknown) ' "$out/reset.log" || true
grep -q '^PASS gate.reset_known' "$out/reset.log" \
  || { echo "gate: reset check did not pass (see $out/reset.log)"; exit 1; }

# TOP-LEVEL TEST
# Verilator has no 1995 UDP tables, so the top-level test takes the netlist flattened over the
# Liberty cell functions instead of the cell models. The bench reads its file list relative to the
# repository.
printf '%s\n' "$(realpath --relative-to="$repo" "$out/hbc_top_flat.v")" rtl/prim/hbc_ram_1r1w.sv \
  "$(realpath --relative-to="$repo" "$out/ram_models.v")" > "$out/gate.f"
/usr/bin/time -v -o "$out/verilator_time.txt" \
  make -s -C "$repo/dv/top" build BUILD=small JOBS="${JOBS:-3}" FLIST="$out/gate.f" CHKLIST= OUT="$out/top" \
  || { echo "gate: Verilator build failed (see $out/top)"; exit 1; }
seconds=$(awk -F': ' '/Elapsed \(wall clock\)/ {print $2}' "$out/verilator_time.txt")
memory_kb=$(awk -F': ' '/Maximum resident set size/ {print $2}' "$out/verilator_time.txt")
echo "gate: Verilator build wall=$seconds peak_rss_mb=$((memory_kb / 1024))"

"$out/top/hbc_top_tb" +test="$test_name" +seed="$test_seed" > "$out/top_test.log" 2>&1 || true
grep -E '^(PASS|FAIL) ' "$out/top_test.log" || true
grep -q "^PASS .*$test_name" "$out/top_test.log" \
  || { echo "gate: $test_name did not pass (see $out/top_test.log)"; exit 1; }
echo "gate: reset check and $test_name passed on the netlist"
