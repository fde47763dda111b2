#!/usr/bin/env bash
# Synthesizes one unit for ASAP7 with Yosys and times it at the slow corner.
set -euo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "${1:-$repo/build/synth_top}")
build=${2:-large}
top=${3:-hbc_top}
params=${4:-}
flow="${FLOW_HOME:?FLOW_HOME is not set}"
lib_dir="$flow/platforms/asap7/lib/NLDM"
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

# The RAM wrapper is replaced by its synthesis view around a black-box macro, so memories are not
# built from flops. RAM_VIEW=layout takes the layout view instead, whose register-file macros have
# liberty views, so that a top-level run can time the paths into and out of them.
files=$(sed "s|^|$repo/|" "$repo/rtl/hbc_${build}.f" | grep -v 'hbc_ram_1r1w.sv' | tr '\n' ' ')
macro_libs=()
if [ "${RAM_VIEW:-macro}" = layout ]; then
  files+=" $repo/rtl/prim/hbc_ram_1r1w_asap7.sv"
  macro_libs=("$lib_dir/fakeregfile_128x64.lib" "$lib_dir/fakeregfile_32x46.lib")
else
  files+=" $repo/syn/top/hbc_ram_1r1w_macro.sv $repo/syn/top/hbc_ram_macro.sv"
fi
macro_reads=""
for lib in "${macro_libs[@]}"; do
  macro_reads+="read_liberty -lib $lib; "
done

# SYNTHESIS
# The mapping script is the flow's own speed script, which buffers and sizes as it maps.
printf 'set_driving_cell BUFx2_ASAP7_75t_R\nset_load 3.898\n' > "$out/abc.constr"
# The clock-gate wrapper instantiates the integrated clock gate, read here as a black box.
yosys -l "$out/synth.log" -q -p "
  read_liberty -lib $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  $macro_reads
  read_slang -D HBC_ICG_CELL --top $top $params $files
  hierarchy -check -top $top
  synth -top $top
  dfflibmap $lib_args $dont_use
  abc -script $flow/scripts/abc_speed.script -constr $out/abc.constr -D 2500 $lib_args $dont_use
  setundef -zero
  hilomap -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
  opt_clean -purge
  tee -o $out/stat.txt stat $lib_args
  write_verilog -noattr -noexpr $out/netlist.v
" || { echo "synth_unit: synthesis failed (see $out/synth.log)"; exit 1; }

# TIMING
cat > "$out/sta.tcl" <<TCL
foreach lib {${libs[*]} ${macro_libs[*]}} { read_liberty \$lib }
read_verilog $out/netlist.v
link_design $top
read_sdc $repo/syn/top/constraint.sdc
report_checks -path_delay max -group_path_count 10 -format full > $out/paths.txt
puts "worst_setup_slack [sta::format_time [sta::worst_slack_cmd max] 1]"
puts "total_negative_slack [sta::format_time [sta::total_negative_slack_cmd max] 1]"
exit
TCL
sta -no_splash -exit "$out/sta.tcl" > "$out/sta.log" 2>&1 \
  || { echo "synth_unit: timing failed (see $out/sta.log)"; exit 1; }

cells=$(awk '/cells$/ && $1 ~ /^[0-9]+$/ {n = $1} END {print n}' "$out/stat.txt")
slack=$(awk '/^worst_setup_slack/ {print $2}' "$out/sta.log")
tns=$(awk '/^total_negative_slack/ {print $2}' "$out/sta.log")
[ -n "$cells" ] || { echo "synth_unit: no cell count in $out/stat.txt"; exit 1; }
[ -n "$slack" ] || { echo "synth_unit: no slack in $out/sta.log"; exit 1; }
echo "synth_unit: top=$top build=$build cells=$cells worst_setup_slack_ps=$slack tns_ps=$tns period_ps=2500 corner=WC"
