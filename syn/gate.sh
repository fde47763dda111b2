#!/usr/bin/env bash
# Synthesizes the small build and runs its netlist from unknown state in Icarus and through one top-level test.
set -euo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "${1:-$repo/build/gate}")
test_name=${GATE_TEST:-one_pc_single}
test_seed=${GATE_SEED:-1}
jobs=${JOBS:-3}
flow="${FLOW_HOME:?FLOW_HOME is not set}"
lib_dir="$flow/platforms/asap7/lib/NLDM"
cell_dir="$flow/platforms/asap7/verilog/stdcell"
export TMPDIR=/tmp
mkdir -p "$out"

liberty=()
for lib in asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  liberty+=(--liberty "$lib_dir/$lib")
done
platform_cells=("$cell_dir"/*RVT*.v "$cell_dir/empty.v")

usage() {
  awk -F': ' -v step="$2" '/Elapsed \(wall clock\)/ {wall = $2} /Maximum resident set size/ {rss = $2}
    END {printf "gate: %s wall=%s peak_rss_mb=%d\n", step, wall, rss / 1024}' "$1"
}

need() {
  for file in "$@"; do
    [ -s "$file" ] || { echo "gate: $file is missing or empty"; exit 1; }
  done
}

# The model is written again only when the netlist or its generator changes, so an unchanged
# netlist keeps its Verilator build.
cell_model() {
  local dir=$1
  if [ -s "$dir/model.v" ] && [ "$dir/model.v" -nt "$dir/netlist.v" ] && [ "$dir/model.v" -nt "$repo/syn/gate_model.py" ]; then
    return
  fi
  python3 "$repo/syn/gate_model.py" --netlist "$dir/netlist.v" "${liberty[@]}" \
    --output "$dir/model.v.tmp" --check "$dir/cells_tb.v" || { echo "gate: cell model of $dir failed"; exit 1; }
  mv "$dir/model.v.tmp" "$dir/model.v"
}

# SYNTHESIS
bash "$repo/syn/gate_synth.sh" "$out/hbc_top" hbc_top small
need "$out/hbc_top/netlist.v" "$out/hbc_top/ram_boxes.v" "$out/hbc_top/stat.txt"

# CELL MODELS
# Verilator takes no UDP tables, so every cell instance is replaced by its Liberty function. The
# functions are first checked against the platform's cell models, with the pins the netlist ties.
# The Icarus reset run takes a copy of the platform's models without their timing sections, which
# Icarus ignores without -gspecify, and the same check is run on that copy.
awk '
  /\/\/ Timing/ { skip = 1 }
  skip && /endspecify/ { skip = 0; next }
  skip { next }
  /^\twire delayed_/ || /^\treg notifier;/ { next }
  { gsub(/delayed_/, ""); gsub(/notifier/, "1'"'"'bx"); print }
' "$cell_dir"/*RVT*.v > "$out/cells_untimed.v"
grep -q '^module DFFASRHQNx1_ASAP7_75t_R' "$out/cells_untimed.v" || { echo "gate: no flop in $out/cells_untimed.v"; exit 1; }
untimed_cells=("$out/cells_untimed.v" "$cell_dir/empty.v")

cell_model "$out/hbc_top"
need "$out/hbc_top/model.v" "$out/hbc_top/cells_tb.v"
cell_check() {
  local name=$1
  shift
  iverilog -g2012 -o "$out/hbc_top/$name.vvp" -s hbc_gate_cells_tb "$@" "$out/hbc_top/cells_tb.v" \
    > "$out/hbc_top/$name.compile.log" 2>&1 \
    || { echo "gate: cell check compile failed (see $out/hbc_top/$name.compile.log)"; exit 1; }
  vvp -n "$out/hbc_top/$name.vvp" > "$out/hbc_top/$name.log" 2>&1 || true
  grep -E '^(PASS|FAIL|mismatch) ' "$out/hbc_top/$name.log" | head -20 | sed "s/^/$name: /" || true
  grep -q '^PASS gate.cell_models' "$out/hbc_top/$name.log" \
    || { echo "gate: cell models do not match the $name platform models"; exit 1; }
}
cell_check timed "${platform_cells[@]}"
cell_check untimed "${untimed_cells[@]}"

# SMALL NETLISTS
# The refresh tick generator and a gated register, which clocks its flops through the clock gate
# cell, are each run against their own netlist on the same models, with random inputs and resets,
# before the large build is trusted to them. Verilator's initial edge triggers stand in for the
# change from X of a four-valued simulator, without which a reset held from time zero would miss
# every flop whose gated clock does not run.
small_check() {
  local top=$1 params=$2 bench=$3 dir="$out/$1"
  shift 3
  bash "$repo/syn/gate_synth.sh" "$dir" "$top" small "$params"
  need "$dir/netlist.v"
  cell_model "$dir"
  sed "s/^module $top(/module ${top}_gate(/" "$dir/model.v" > "$dir/model_gate.v"
  grep -q "^module ${top}_gate(" "$dir/model_gate.v" || { echo "gate: no module $top in $dir/model.v"; exit 1; }
  verilator --binary --timing --x-initial-edge -Wno-fatal -Wno-lint -Wno-style --top-module "$bench" \
    -Mdir "$dir/obj" -j "$jobs" "$@" "$dir/model_gate.v" "$repo/dv/gate/$bench.sv" > "$dir/build.log" 2>&1 \
    || { echo "gate: $bench build failed (see $dir/build.log)"; exit 1; }
  "$dir/obj/V$bench" > "$dir/compare.log" 2>&1 || true
  grep -E '^(PASS|FAIL) ' "$dir/compare.log" || true
  grep -q '^PASS gate\.' "$dir/compare.log" \
    || { echo "gate: $top netlist differs from its RTL (see $dir/compare.log)"; exit 1; }
}
small_check hbc_refresh_tick "" hbc_gate_tick_tb \
  "$repo/rtl/cfg_small/hbc_cfg_pkg.sv" "$repo/rtl/hbc_pkg.sv" "$repo/rtl/hbc_refresh_tick.sv"
small_check hbc_gated_reg "-G WIDTH=4 -G RESET=1 -G RESET_VALUE=10" hbc_gate_gated_reg_tb \
  "$repo/rtl/prim/hbc_gated_reg.sv"

# RAM MODELS
# Each black box becomes a shell around the behavioural wrapper, sized from its own ports.
sed -e '/^endmodule/i\  hbc_ram_1r1w #(.DEPTH(1 << $bits(wr_addr)), .WIDTH($bits(wr_data))) u_ram (.*);' \
  "$out/hbc_top/ram_boxes.v" > "$out/hbc_top/ram_models.v"
grep -q 'u_ram' "$out/hbc_top/ram_models.v" || { echo "gate: no RAM black box in the netlist"; exit 1; }

# TOP-LEVEL TEST
# The bench reads its file list relative to the repository.
printf '%s\n' "$(realpath --relative-to="$repo" "$out/hbc_top/model.v")" rtl/prim/hbc_ram_1r1w.sv \
  "$(realpath --relative-to="$repo" "$out/hbc_top/ram_models.v")" > "$out/gate.f.tmp"
cmp -s "$out/gate.f.tmp" "$out/gate.f" && rm "$out/gate.f.tmp" || mv "$out/gate.f.tmp" "$out/gate.f"
/usr/bin/time -v -o "$out/top_build_time.txt" \
  make -s -C "$repo/dv/top" build BUILD=small GATE=1 JOBS="$jobs" FLIST="$out/gate.f" OUT="$out/top" \
  || { echo "gate: Verilator build failed (see $out/top)"; exit 1; }
need "$out/top/hbc_top_tb"
usage "$out/top_build_time.txt" "Verilator build"
if grep -q 'sources in 0 modules' "$out/top/verilate.log"; then
  echo "gate: Verilator found the model unchanged"
else
  grep -h 'Verilator: Walltime' "$out/top/verilate.log" | sed 's/^- /gate: verilate /' || true
fi

/usr/bin/time -v -o "$out/top_test_time.txt" "$out/top/hbc_top_tb" +test="$test_name" +seed="$test_seed" \
  > "$out/top_test.log" 2>&1 || true
usage "$out/top_test_time.txt" "$test_name"
grep -E '^(PASS|FAIL) ' "$out/top_test.log" || true
grep -q "^PASS .*\.$test_name " "$out/top_test.log" \
  || { echo "gate: $test_name did not pass (see $out/top_test.log)"; exit 1; }

# RESET FROM UNKNOWN STATE
# Each cell instance costs Icarus several kilobytes, and the netlist with the platform's models
# took 6.6 GB to compile. The combinational cells are therefore replaced by the gates of their
# platform models. The storage cells stay instances, because Icarus joins a gate pin to its net
# by a walk along the net, and with the flops flattened the compile stalled on the clock net.
# The tick generator's netlist, treated the same way, is first run against its RTL. This step
# runs last because its compile takes the most memory of the target.
reset="$out/reset"
mkdir -p "$reset"
python3 "$repo/syn/gate_flatten.py" --netlist "$out/hbc_refresh_tick/netlist.v" --cells "$out/cells_untimed.v" \
  --output "$reset/tick_flat.v" || { echo "gate: flattening of the tick netlist failed"; exit 1; }
sed 's/^module hbc_refresh_tick(/module hbc_refresh_tick_gate(/' "$reset/tick_flat.v" > "$reset/tick_flat_gate.v"
iverilog -g2012 -o "$reset/tick_tb.vvp" -s hbc_gate_tick_tb "$repo/rtl/cfg_small/hbc_cfg_pkg.sv" \
  "$repo/rtl/hbc_pkg.sv" "$repo/rtl/hbc_refresh_tick.sv" "${untimed_cells[@]}" "$reset/tick_flat_gate.v" \
  "$repo/dv/gate/hbc_gate_tick_tb.sv" > "$reset/tick_compile.log" 2>&1 \
  || { echo "gate: Icarus tick compile failed (see $reset/tick_compile.log)"; exit 1; }
vvp -n "$reset/tick_tb.vvp" > "$reset/tick.log" 2>&1 || true
grep -E '^(PASS|FAIL) ' "$reset/tick.log" | sed 's/^/icarus: /' || true
grep -q '^PASS gate.tick_compare' "$reset/tick.log" \
  || { echo "gate: flattened tick netlist differs from its RTL in Icarus (see $reset/tick.log)"; exit 1; }

python3 "$repo/syn/gate_flatten.py" --netlist "$out/hbc_top/netlist.v" --cells "$out/cells_untimed.v" \
  --output "$reset/netlist_flat.v" || { echo "gate: flattening of the netlist failed"; exit 1; }
/usr/bin/time -v -o "$reset/compile_time.txt" iverilog -g2012 -o "$reset/reset_tb.vvp" -s hbc_gate_reset_tb \
  "$repo/rtl/cfg_small/hbc_cfg_pkg.sv" "$repo/rtl/hbc_pkg.sv" "${untimed_cells[@]}" \
  "$repo/rtl/prim/hbc_ram_1r1w.sv" "$out/hbc_top/ram_models.v" "$reset/netlist_flat.v" \
  "$repo/dv/gate/hbc_gate_reset_tb.sv" > "$reset/compile.log" 2>&1 \
  || { echo "gate: Icarus compile failed (see $reset/compile.log)"; exit 1; }
usage "$reset/compile_time.txt" "Icarus compile"
/usr/bin/time -v -o "$reset/run_time.txt" vvp -n "$reset/reset_tb.vvp" > "$reset/reset.log" 2>&1 || true
usage "$reset/run_time.txt" "Icarus reset run"
grep -E '^(PASS|FAIL|unknown) ' "$reset/reset.log" || true
grep -q '^PASS gate.reset_known' "$reset/reset.log" \
  || { echo "gate: reset check did not pass (see $reset/reset.log)"; exit 1; }

echo "gate: cell models, small netlists, $test_name and reset check passed"
