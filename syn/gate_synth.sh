#!/usr/bin/env bash
# Synthesizes one unit of a build flat to ASAP7 RVT cells for gate-level simulation.
set -euo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "${1:?usage: gate_synth.sh OUT [TOP] [BUILD] [PARAMETERS]}")
top=${2:-hbc_top}
build=${3:-small}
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
rtl_files=$(grep -v '^\s*$' "$repo/rtl/hbc_${build}.f" | sed "s|^|$repo/|" | tr '\n' ' ')

# SYNTHESIS
# Every RAM wrapper instance is kept as a black box and simulated with the behavioural wrapper, so
# the netlist holds no memory arrays. Each instance is its own module after elaboration, so its
# black box carries its own port widths. The clock-gate wrapper takes its synthesis view, which
# instantiates the integrated clock gate, as in layout.
echo "$top $build $params" > "$out/target.tmp"
if [ -s "$out/netlist.v" ] && [ -s "$out/stat.txt" ] && cmp -s "$out/target.tmp" "$out/target.txt" \
  && [ -z "$(find $rtl_files "$0" -newer "$out/netlist.v")" ]; then
  echo "gate: netlist of $top is newer than the RTL, synthesis skipped"
else
  rm -f "$out/netlist.v" "$out/ram_boxes.v" "$out/stat.txt"
  mv "$out/target.tmp" "$out/target.txt"
  /usr/bin/time -v -o "$out/synth_time.txt" yosys -l "$out/synth.log" -q -p "
    read_liberty -lib $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
    read_slang -D HBC_ICG_CELL --top $top --keep-hierarchy $params $rtl_files
    hierarchy -check -top $top
    blackbox hbc_ram_1r1w\$*
    synth -flatten -top $top
    dfflibmap $lib_args $dont_use
    abc $lib_args $dont_use
    setundef -zero
    hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
    opt_clean -purge
    tee -o $out/stat.txt stat $lib_args
    select =hbc_ram_1r1w\$*
    write_verilog -noattr -noexpr -blackboxes -selected $out/ram_boxes.v
    select -clear
    write_verilog -noattr -noexpr $out/netlist.v
  " || { echo "gate: synthesis of $top failed (see $out/synth.log)"; exit 1; }
fi
rm -f "$out/target.tmp"

cells=$(awk '$NF == "cells" && $1 ~ /^[0-9]+$/ {n = $1} END {print n}' "$out/stat.txt")
seconds=$(awk -F': ' '/Elapsed \(wall clock\)/ {print $2}' "$out/synth_time.txt")
memory_kb=$(awk -F': ' '/Maximum resident set size/ {print $2}' "$out/synth_time.txt")
[ -n "$cells" ] || { echo "gate: no cell count in $out/stat.txt"; exit 1; }
echo "gate: synthesis of $top cells=$cells wall=$seconds peak_rss_mb=$((memory_kb / 1024))"
