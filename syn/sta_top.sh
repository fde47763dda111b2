#!/usr/bin/env bash
# Times the paths between the units of the large build over their synthesized netlists.
set -euo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "${1:-$repo/build/sta_top}")
build=${2:-large}
jobs=${JOBS:-3}
flow="${FLOW_HOME:?FLOW_HOME is not set}"
lib_dir="$flow/platforms/asap7/lib/NLDM"
export TMPDIR=/tmp
export TERM="${TERM:-xterm}"
[ "$TERM" = dumb ] && export TERM=xterm
export DESIGN_NAME=hbc_top
mkdir -p "$out/units"

# UNITS
# name, top module, parameters. Every distinct parameter set of the build is mapped once. The
# data buffer and the register block are wiring around their lanes and sub-blocks, so those are
# the units there.
units=(
  "ingress_0 hbc_ingress -GPORT_ID=0"
  "ingress_1 hbc_ingress -GPORT_ID=1"
  "ingress_2 hbc_ingress -GPORT_ID=2"
  "ingress_3 hbc_ingress -GPORT_ID=3"
  "pc_sched hbc_pc_sched"
  "router hbc_stack_router"
  "map_read hbc_addr_map -GMIGRATION=0 -GHAS_DATA=0"
  "map_write hbc_addr_map -GMIGRATION=0 -GHAS_DATA=1"
  "map_migrate hbc_addr_map -GMIGRATION=1 -GHAS_DATA=1"
  "data_lane hbc_data_lane"
  "migrate hbc_migrate"
  "rebalancer hbc_rebalancer"
  "regs_tables hbc_regs_tables"
  "regs_regions hbc_regs_regions"
  "regs_isolation hbc_regs_isolation"
  "regs_control hbc_regs_control"
  "regs_apb hbc_regs_apb"
  "regs_decode hbc_regs_decode"
  "drain hbc_drain"
  "refresh_tick hbc_refresh_tick"
  "sched_derive hbc_sched_derive"
  "rst_sync hbc_rst_sync"
)
[ "$build" = large ] || { echo "sta_top: only the large build has this unit list"; exit 1; }

# UNIT SYNTHESIS
# Each unit is mapped by the unit script with the layout view of the RAM wrapper, whose
# register-file macros have liberty views.
printf '%s\n' "${units[@]}" | RAM_VIEW=layout xargs -P "$jobs" -L 1 bash -c '
  name=$0; top=$1; shift
  bash "'"$repo"'/syn/synth_unit.sh" "'"$out"'/units/$name" '"$build"' "$top" "$*" \
    > "'"$out"'/units/$name.log" 2>&1 || true
' || true
reads=""
for entry in "${units[@]}"; do
  read -r name top params <<<"$entry"
  grep -q '^synth_unit: top=' "$out/units/$name.log" \
    || { echo "sta_top: unit $name failed (see $out/units/$name.log)"; exit 1; }
  reads+="read_verilog $out/units/$name/netlist.v; rename $top hbc_unit_$name; "
done

# TOP LEVEL
libs_ss=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
libs_ff=(
  "$lib_dir/asap7sc7p5t_AO_RVT_FF_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_FF_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_FF_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_FF_nldm_211120.lib.gz"
)
macro_libs=("$lib_dir/fakeregfile_128x64.lib" "$lib_dir/fakeregfile_32x46.lib")
lib_args=""
lib_reads=""
for lib in "${libs_ss[@]}"; do
  lib_args+=" -liberty $lib"
  lib_reads+="read_liberty -lib $lib; "
done
for lib in "${macro_libs[@]}"; do
  lib_reads+="read_liberty -lib $lib; "
done
dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"
files=$(sed "s|^|$repo/|" "$repo/rtl/hbc_${build}.f" | grep -v 'hbc_ram_1r1w.sv' | tr '\n' ' ')
files+=" $repo/rtl/prim/hbc_ram_1r1w_asap7.sv"
blackboxes=""
for top in $(printf '%s\n' "${units[@]}" | awk '{print $2}' | sort -u); do
  blackboxes+=" --blackboxed-module $top"
done
printf 'set_driving_cell BUFx2_ASAP7_75t_R\nset_load 3.898\n' > "$out/abc.constr"

# The top is elaborated with every unit as a black box and its own logic is mapped as the units
# are. Each unit instance then takes the netlist of its parameter set.
yosys -l "$out/synth.log" -q -p "
  $lib_reads
  read_slang -D HBC_ICG_CELL --top hbc_top $blackboxes $files
  proc
  opt -purge
  techmap
  opt -purge
  dfflibmap $lib_args $dont_use
  abc -script $flow/scripts/abc_speed.script -constr $out/abc.constr -D 2500 $lib_args $dont_use
  setundef -zero
  hilomap -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
  opt_clean -purge
  chtype -map hbc_ingress hbc_unit_ingress_0 t:hbc_ingress r:PORT_ID=0 %i
  chtype -map hbc_ingress hbc_unit_ingress_1 t:hbc_ingress r:PORT_ID=1 %i
  chtype -map hbc_ingress hbc_unit_ingress_2 t:hbc_ingress r:PORT_ID=2 %i
  chtype -map hbc_ingress hbc_unit_ingress_3 t:hbc_ingress r:PORT_ID=3 %i
  chtype -map hbc_addr_map hbc_unit_map_migrate t:hbc_addr_map r:MIGRATION=1'1 %i
  chtype -map hbc_addr_map hbc_unit_map_write t:hbc_addr_map r:HAS_DATA=1'1 %i
  chtype -map hbc_addr_map hbc_unit_map_read t:hbc_addr_map
  chtype -map hbc_stack_router hbc_unit_router
  chtype -map hbc_pc_sched hbc_unit_pc_sched
  chtype -map hbc_data_lane hbc_unit_data_lane
  chtype -map hbc_migrate hbc_unit_migrate
  chtype -map hbc_rebalancer hbc_unit_rebalancer
  chtype -map hbc_regs_tables hbc_unit_regs_tables
  chtype -map hbc_regs_regions hbc_unit_regs_regions
  chtype -map hbc_regs_isolation hbc_unit_regs_isolation
  chtype -map hbc_regs_control hbc_unit_regs_control
  chtype -map hbc_regs_apb hbc_unit_regs_apb
  chtype -map hbc_regs_decode hbc_unit_regs_decode
  chtype -map hbc_drain hbc_unit_drain
  chtype -map hbc_refresh_tick hbc_unit_refresh_tick
  chtype -map hbc_sched_derive hbc_unit_sched_derive
  chtype -map hbc_rst_sync hbc_unit_rst_sync
  delete t:\$scopeinfo
  write_rtlil $out/top.il
" || { echo "sta_top: top-level synthesis failed (see $out/synth.log)"; exit 1; }

# The unit cells still carry the parameters of their elaboration, which a mapped netlist does not
# take, so they are dropped before the netlists are linked.
sed -i '/^    parameter /d' "$out/top.il"
yosys -l "$out/link.log" -q -p "
  $lib_reads
  read_rtlil $out/top.il
  $reads
  hierarchy -check -top hbc_top
  tee -o $out/stat.txt stat -top hbc_top $lib_args
  write_verilog -noattr -noexpr $out/netlist.v
" || { echo "sta_top: netlist link failed (see $out/link.log)"; exit 1; }

# BUFFERED NETS
# A top level buffers its wide nets, which the unit mapping cannot do. The resizer's gain-based
# buffering works before placement, so with no wire load, and splits every net that is over the
# slew, capacitance or fan-out limit of the slow corner into a tree at a gain of 4. Every cell but
# the buffers is marked don't-use first, so the unit logic is neither resized nor restructured.
libs_ss+=("${macro_libs[@]}")
libs_ff+=("${macro_libs[@]}")
cat > "$out/buffer.tcl" <<TCL
read_lef $flow/platforms/asap7/lef/asap7_tech_1x_201209.lef
read_lef $flow/platforms/asap7/lef/asap7sc7p5t_28_R_1x_220121a.lef
read_lef $flow/platforms/asap7/lef/fakeregfile_128x64.lef
read_lef $flow/platforms/asap7/lef/fakeregfile_32x46.lef
foreach lib {${libs_ss[*]}} { read_liberty \$lib }
read_verilog $out/netlist.v
link_design hbc_top
read_sdc $repo/syn/top/constraint.sdc
set fixed {}
foreach cell [get_lib_cells */*] {
  set name [get_name \$cell]
  if {![string match BUFx*_ASAP7_75t_R \$name] || [string match *xp* \$name]} {
    lappend fixed \$cell
  }
}
set_dont_use \$fixed
repair_design -pre_placement -buffer_gain 4
write_verilog $out/netlist_buffered.v
exit
TCL
/usr/bin/time -v openroad -no_splash -exit "$out/buffer.tcl" > "$out/buffer.log" 2> "$out/buffer.time" \
  || { echo "sta_top: buffering failed (see $out/buffer.log)"; exit 1; }

# TIMING
# Each corner is timed in its own run to halve the peak memory, with an ideal clock and no wire
# load. The register-file macros have one view, which serves both corners.
for corner in WC BC; do
  if [ "$corner" = WC ]; then libs=("${libs_ss[@]}"); else libs=("${libs_ff[@]}"); fi
  cat > "$out/sta_$corner.tcl" <<TCL
foreach lib {${libs[*]}} { read_liberty \$lib }
read_verilog $out/netlist_buffered.v
link_design hbc_top
read_sdc $repo/syn/top/constraint.sdc
puts [format "$corner worst_setup_slack %.1f tns_setup %.1f worst_hold_slack %.1f tns_hold %.1f" \
  [sta::worst_slack -max] [sta::total_negative_slack -max] \
  [sta::worst_slack -min] [sta::total_negative_slack -min]]
foreach delay {max min} {
  report_checks -path_delay \$delay -group_path_count 2000 -endpoint_path_count 1 \
    -format full -fields {fanout capacitance} -digits 1 > $out/paths_${corner}_\$delay.txt
}
exit
TCL
  /usr/bin/time -v sta -no_splash -exit "$out/sta_$corner.tcl" > "$out/sta_$corner.log" \
    2> "$out/sta_$corner.time" || { echo "sta_top: timing failed (see $out/sta_$corner.log)"; exit 1; }
done

# CROSS-UNIT PATHS
# A path crosses units when its pins lie in more than one unit instance. Its delay is split by the
# unit of each pin, and the worst path of every pair of start and end units is kept.
for report in "$out"/paths_*_*.txt; do
  awk -v name="$(basename "$report" .txt)" '
    function unit(pin, parts, n) {
      n = split(pin, parts, "/")
      if (n == 1) return "port"
      if (n == 2) return "top"
      gsub(/\\/, "", parts[1])
      return parts[1]
    }
    /^Startpoint:/ { split("", share); order = ""; first = ""; last = ""; units = 0; data = 1 }
    /data arrival time/ { data = 0 }
    data && / [\^v] / && /\(/ {
      for (i = 1; i <= NF; i++) if ($i == "^" || $i == "v") break
      pin = $(i + 1); delay = $(i - 2)
      if (pin ~ /^\(/ || $0 ~ /clock network delay|clock core_clock/) next
      u = unit(pin)
      if (!(u in share)) { share[u] = 0; order = order " " u; if (u != "top" && u != "port") units++ }
      share[u] += delay
      if (first == "") first = u
      last = u
    }
    /slack \((MET|VIOLATED)\)/ {
      if (units < 2) next
      pair = first " -> " last
      gsub(/\[[0-9]+\]/, "[*]", pair)
      if (pair in worst) next
      worst[pair] = $1
      split(substr(order, 2), seen, " ")
      split_text = ""
      for (k = 1; k in seen; k++) split_text = split_text sprintf(" %s=%.1f", seen[k], share[seen[k]])
      printf "%s slack=%s %s:%s\n", name, $1, pair, split_text
    }
  ' "$report"
done > "$out/cross_unit.txt"

# SUMMARY
grep -h '^WC \|^BC ' "$out/sta_WC.log" "$out/sta_BC.log" > "$out/summary.txt" || true
grep -h 'RSZ-0038' "$out/buffer.log" >> "$out/summary.txt" || true
for tool in buffer sta_WC sta_BC; do
  awk -v tool="$tool" '/Maximum resident/ {printf "%s peak_rss_mb %d\n", tool, $6 / 1024}
    /Elapsed/ {printf "%s elapsed %s\n", tool, $8}' "$out/$tool.time" >> "$out/summary.txt"
done
cat "$out/summary.txt"
echo "sta_top: worst cross-unit paths (all in $out/cross_unit.txt)"
for name in WC_max BC_max WC_min BC_min; do
  grep "^paths_$name " "$out/cross_unit.txt" | sort -t= -k2 -g | head -5 || true
done

failed=0
grep -q 'RSZ-0038' "$out/summary.txt" || { echo "sta_top: no buffering line"; failed=1; }
for corner in WC BC; do
  line=$(grep "^$corner " "$out/summary.txt" || true)
  [ -n "$line" ] || { echo "sta_top: no $corner slack line"; failed=1; continue; }
  for field in 3 7; do
    slack=$(awk -v f="$field" '{print $f}' <<<"$line")
    awk "BEGIN {exit !($slack < 0)}" && { echo "sta_top: negative slack at $corner ($slack ps)"; failed=1; }
  done
done
[ "$(grep -c peak_rss_mb "$out/summary.txt")" -eq 3 ] || { echo "sta_top: no memory figure"; failed=1; }
[ "$failed" -eq 0 ] && echo "sta_top: build=$build pass (buffered nets, ideal clock, no wire load)"
[ "$failed" -eq 0 ]
