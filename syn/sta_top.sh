#!/usr/bin/env bash
# Times the paths between the units of the large build over timing models of the units.
set -euo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "${1:-$repo/build/sta_top}")
build=${2:-large}
jobs=${JOBS:-2}
flow="${FLOW_HOME:?FLOW_HOME is not set}"
lib_dir="$flow/platforms/asap7/lib/NLDM"
export TMPDIR=/tmp
export TERM="${TERM:-xterm}"
[ "$TERM" = dumb ] && export TERM=xterm
mkdir -p "$out/units" "$out/models"
start=$(date +%s)

# UNITS
# name, top module, parameters. Every distinct parameter set of the build is mapped once. The
# data buffer and the register block are wiring around their lanes and sub-blocks, so those are
# the units there.
units=(
  "ingress_0 hbc_ingress -GPORT_ID=0"
  "ingress_1 hbc_ingress -GPORT_ID=1"
  "ingress_2 hbc_ingress -GPORT_ID=2"
  "ingress_3 hbc_ingress -GPORT_ID=3"
  "router hbc_stack_router"
  "drain hbc_drain"
  "map_read hbc_addr_map -GMIGRATION=0 -GHAS_DATA=0"
  "map_write hbc_addr_map -GMIGRATION=0 -GHAS_DATA=1"
  "map_migrate hbc_addr_map -GMIGRATION=1 -GHAS_DATA=1"
  "migrate hbc_migrate"
  "data_lane hbc_data_lane"
  "rebalancer hbc_rebalancer"
  "pc_sched hbc_pc_sched"
  "regs_tables hbc_regs_tables"
  "regs_regions hbc_regs_regions"
  "regs_isolation hbc_regs_isolation"
  "regs_control hbc_regs_control"
  "regs_apb hbc_regs_apb"
  "regs_decode hbc_regs_decode"
  "refresh_tick hbc_refresh_tick"
  "sched_derive hbc_sched_derive"
  "rst_sync hbc_rst_sync"
)
[ "$build" = large ] || { echo "sta_top: only the large build has this unit list"; exit 1; }

libs() {
  local corner=$1
  echo "$lib_dir/asap7sc7p5t_AO_RVT_${corner}_nldm_211120.lib.gz" \
    "$lib_dir/asap7sc7p5t_INVBUF_RVT_${corner}_nldm_220122.lib.gz" \
    "$lib_dir/asap7sc7p5t_OA_RVT_${corner}_nldm_211120.lib.gz" \
    "$lib_dir/asap7sc7p5t_SEQ_RVT_${corner}_nldm_220123.lib" \
    "$lib_dir/asap7sc7p5t_SIMPLE_RVT_${corner}_nldm_211120.lib.gz"
}
macro_libs="$lib_dir/fakeregfile_128x64.lib $lib_dir/fakeregfile_32x46.lib"

# UNIT SYNTHESIS
# Each unit is mapped by the unit script with the layout view of the RAM wrapper, whose
# register-file macros have liberty views. A unit whose netlist is newer than every RTL file is
# not mapped again.
newest_rtl=$(sed "s|^|$repo/|" "$repo/rtl/hbc_${build}.f" | xargs ls -t "$repo/rtl/prim/hbc_ram_1r1w_asap7.sv" | head -1)
for entry in "${units[@]}"; do
  read -r name top params <<<"$entry"
  if [ "$out/units/$name/netlist.v" -nt "$newest_rtl" ] && grep -q '^synth_unit: top=' "$out/units/$name.log" 2>/dev/null; then
    continue
  fi
  echo "$name $top $params"
done | RAM_VIEW=layout xargs -r -P "$jobs" -L 1 bash -c '
  name=$0; top=$1; shift
  bash "'"$repo"'/syn/synth_unit.sh" "'"$out"'/units/$name" '"$build"' "$top" "$*" \
    > "'"$out"'/units/$name.log" 2>&1 || true
' || true
for entry in "${units[@]}"; do
  read -r name top params <<<"$entry"
  grep -q '^synth_unit: top=' "$out/units/$name.log" \
    || { echo "sta_top: unit $name failed (see $out/units/$name.log)"; exit 1; }
done

# TOP LEVEL
# The top is elaborated with every unit as a black box and its own logic is mapped as the units
# are. Each unit instance becomes a cell of its parameter set's model.
blackboxes=""
for top in $(printf '%s\n' "${units[@]}" | awk '{print $2}' | sort -u); do
  blackboxes+=" --blackboxed-module $top"
done
lib_args=""
lib_reads=""
for lib in $(libs SS); do
  lib_args+=" -liberty $lib"
  lib_reads+="read_liberty -lib $lib; "
done
for lib in $macro_libs; do
  lib_reads+="read_liberty -lib $lib; "
done
dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"
files=$(sed "s|^|$repo/|" "$repo/rtl/hbc_${build}.f" | grep -v 'hbc_ram_1r1w.sv' | tr '\n' ' ')
files+=" $repo/rtl/prim/hbc_ram_1r1w_asap7.sv"
printf 'set_driving_cell BUFx2_ASAP7_75t_R\nset_load 3.898\n' > "$out/abc.constr"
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

# The unit cells still carry the parameters of their elaboration, which a model does not take.
sed -i '/^    parameter /d' "$out/top.il"
yosys -l "$out/write.log" -q -p "read_rtlil $out/top.il; write_verilog -noattr -noexpr $out/top.v" \
  || { echo "sta_top: top-level netlist failed (see $out/write.log)"; exit 1; }

# UNIT MODELS
# Each unit netlist is abstracted at each corner with its own constraints, so its reset port is
# false there. The model maker can drop the clock-to-output arc of an output that also has an
# arc from an input, so a second model is made with every input false and its clocked arcs are
# added to the first. Both take the longest path of the corner, which makes hold through a model
# optimistic. A model newer than its netlist is not made again.
for corner in SS FF; do
  for entry in "${units[@]}"; do
    read -r name top params <<<"$entry"
    dir="$out/models/${name}_$corner"
    if [ "$dir/model.lib" -nt "$out/units/$name/netlist.v" ]; then
      continue
    fi
    mkdir -p "$dir"
    cat > "$dir/model.tcl" <<TCL
foreach lib {$(libs $corner) $macro_libs} { read_liberty \$lib }
read_verilog $out/units/$name/netlist.v
link_design $top
read_sdc $repo/syn/top/constraint.sdc
write_timing_model -library_name hbc_unit_${name}_$corner -cell_name hbc_unit_$name $dir/full.lib
set_false_path -from [all_inputs -no_clocks]
write_timing_model -library_name hbc_unit_${name}_$corner -cell_name hbc_unit_$name $dir/clocked.lib
exit
TCL
    echo "$dir"
  done
done | env -u DESIGN_NAME xargs -r -P "$jobs" -I {} bash -c '
  rm -f {}/model.lib
  /usr/bin/time -v sta -no_splash -exit {}/model.tcl > {}/model.log 2> {}/model.time \
    && python3 "'"$repo"'/syn/sta_model_merge.py" {}/full.lib {}/clocked.lib {}/model.lib >> {}/model.log
' || true
for corner in SS FF; do
  for entry in "${units[@]}"; do
    read -r name top params <<<"$entry"
    [ -s "$out/models/${name}_$corner/model.lib" ] \
      || { echo "sta_top: no $corner model of $name (see $out/models/${name}_$corner/model.log)"; exit 1; }
  done
done

# TIMING
# Each corner is timed with an ideal clock and no wire load, and the models carry the pin caps.
for corner in WC BC; do
  if [ "$corner" = WC ]; then lib_corner=SS; else lib_corner=FF; fi
  models=""
  for entry in "${units[@]}"; do
    models+=" $out/models/${entry%% *}_$lib_corner/model.lib"
  done
  STA_CORNER=$corner STA_LIBS="$(libs $lib_corner) $models" STA_NETLIST="$out/top.v" STA_OUT="$out" \
    STA_SDC="$repo/syn/top/constraint.sdc" /usr/bin/time -v sta -no_splash -exit "$repo/syn/sta_top.tcl" \
    > "$out/sta_$corner.log" 2> "$out/sta_$corner.time" \
    || { echo "sta_top: timing failed (see $out/sta_$corner.log)"; exit 1; }
done

# PATH SPLITS
# Each arc of a path is charged to the unit instance of its output pin, and the setup or hold
# time at the end to the capturing unit. Every pin that drives a top-level net is listed with its
# fan-out and load.
for report in "$out"/paths_*.txt "$out"/named_*.txt; do
  awk -v name="$(basename "$report" .txt)" '
    function owner(pin, parts, n) {
      n = split(pin, parts, "/")
      return n == 1 ? "port" : parts[1]
    }
    function charge(unit, delay) {
      if (!(unit in share)) { share[unit] = 0; order = order " " unit }
      share[unit] += delay
    }
    /^Startpoint:/ { start = $2; order = ""; nets = ""; split("", share); data = 1 }
    /^Endpoint:/ { end = $2 }
    /data arrival time/ { data = 0 }
    data && / [\^v] / {
      for (i = 1; i <= NF; i++) if ($i == "^" || $i == "v") break
      pin = $(i + 1)
      capture = $0 ~ /external delay|\(in\)|\(out\)/ ? "port" : owner(pin)
      charge(capture, $(i - 2))
      if (i == 6) nets = nets sprintf(" %s(fanout=%s,cap=%s)", pin, $1, $2)
    }
    /library setup time/ { charge(capture, -$1) }
    /library hold time/ { charge(capture, $1) }
    /slack \((MET|VIOLATED)\)/ {
      text = ""
      n = split(substr(order, 2), seen, " ")
      for (k = 1; k <= n; k++) text = text sprintf(" %s=%.1f", seen[k], share[seen[k]])
      printf "%s slack=%s from=%s to=%s units:%s drivers:%s\n", name, $1, start, end, text, nets
    }
  ' "$report"
done > "$out/splits.txt"

# SUMMARY
grep -h '^WC \|^BC ' "$out/sta_WC.log" "$out/sta_BC.log" > "$out/summary.txt" || true
for tool in sta_WC sta_BC; do
  awk -v tool="$tool" '/Maximum resident/ {printf "%s peak_rss_mb %d\n", tool, $6 / 1024}
    /Elapsed/ {printf "%s elapsed %s\n", tool, $8}' "$out/$tool.time" >> "$out/summary.txt"
done
awk '/Maximum resident/ {if ($6 > peak) peak = $6} END {printf "models peak_rss_mb %d\n", peak / 1024}' \
  "$out"/models/*/model.time >> "$out/summary.txt"
echo "total elapsed_s $(( $(date +%s) - start ))" >> "$out/summary.txt"
cat "$out/summary.txt"

failed=0
for corner in WC BC; do
  line=$(grep "^$corner worst_setup_slack" "$out/summary.txt" || true)
  [ -n "$line" ] || { echo "sta_top: no $corner slack line"; failed=1; continue; }
  for field in 3 7; do
    slack=$(awk -v f="$field" '{print $f}' <<<"$line")
    [[ "$slack" =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || { echo "sta_top: unparsed $corner slack ($slack)"; failed=1; continue; }
    awk "BEGIN {exit !($slack < 0)}" && { echo "sta_top: negative slack at $corner ($slack ps)"; failed=1; }
  done
  for name in decode_tables_apb hot_tick_sched derive_sched tick_sched; do
    grep -q "^$corner $name max slack" "$out/summary.txt" || { echo "sta_top: no $corner $name path"; failed=1; }
  done
done
[ "$(grep -c peak_rss_mb "$out/summary.txt")" -eq 3 ] || { echo "sta_top: no memory figure"; failed=1; }
[ "$failed" -eq 0 ] && echo "sta_top: build=$build pass (unit models, unbuffered top-level nets, ideal clock, no wire load)"
[ "$failed" -eq 0 ]
