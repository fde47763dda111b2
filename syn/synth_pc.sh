#!/usr/bin/env bash
# Synthesizes one large-build pseudo-channel scheduler and times it at the slow corner.
# A second argument names one of its parts (hbc_pc_sched_timing, hbc_refresh, hbc_age_matrix)
# to synthesize alone with the same flow settings.
set -euo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
part="${2:-hbc_pc_sched}"
work="$repo/build/pc_sched/orfs"
[ "$part" = hbc_pc_sched ] || work="$repo/build/pc_sched/$part"
config="$repo/syn/pc_sched/config.mk"
flow="${FLOW_HOME:?FLOW_HOME is not set}"
export DESIGN_NAME="$part"
export TMPDIR=/tmp
export TERM="${TERM:-xterm}"
[ "$TERM" = dumb ] && export TERM=xterm

mkdir -p "$work"
make -C "$flow" DESIGN_CONFIG="$config" WORK_HOME="$work" clean_synth >/dev/null 2>&1 || true
make -C "$flow" DESIGN_CONFIG="$config" WORK_HOME="$work" synth > "$work/synth.log" 2>&1 \
  || { echo "synth_pc: synthesis failed (see $work/synth.log)"; exit 1; }

base="$work/%s/asap7/pc_sched/base"
stat=$(printf "$base" reports)/synth_stat.txt
sta_log="$work/sta.log"
sta_tcl="$work/sta.tcl"

cat > "$sta_tcl" <<'TCL'
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
report_checks -path_delay max -group_path_count 1 -format full_clock_expanded
puts "worst_setup_slack [sta::format_time [sta::worst_slack_cmd max] 1]"
TCL

make -C "$flow" DESIGN_CONFIG="$config" WORK_HOME="$work" run RUN_SCRIPT="$sta_tcl" \
  > "$sta_log" 2>&1 || { echo "synth_pc: timing run failed (see $sta_log)"; exit 1; }

[ -s "$stat" ] || { echo "synth_pc: missing $stat"; exit 1; }
cells=$(awk '$NF == "cells" && $1 ~ /^[0-9]+$/ {n = $1} END {print n}' "$stat")
slack=$(awk '/^worst_setup_slack/ {print $2}' "$sta_log")
[ -n "$cells" ] || { echo "synth_pc: no cell count in $stat"; exit 1; }
[ -n "$slack" ] || { echo "synth_pc: no slack in $sta_log"; exit 1; }

echo "synth_pc: top=$part cells=$cells worst_setup_slack_ps=$slack period_ps=2500 corner=WC"
