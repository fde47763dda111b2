#!/usr/bin/env bash
# Synthesizes every distinct unit of the large build and sums the cells over its instances.
set -uo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "${1:-$repo/build/synth}")
jobs=${JOBS:-4}
mkdir -p "$out"

# UNITS
# name, instances in the large build, top module, parameters
units=(
  "ingress 4 hbc_ingress"
  "map_read 4 hbc_addr_map -GMIGRATION=0 -GHAS_DATA=0"
  "map_write 4 hbc_addr_map -GMIGRATION=0 -GHAS_DATA=1"
  "map_migrate 1 hbc_addr_map -GMIGRATION=1 -GHAS_DATA=1"
  "router 2 hbc_stack_router"
  "pc_sched 64 hbc_pc_sched"
  "refresh_tick 2 hbc_refresh_tick"
  "data_buf 2 hbc_data_buf"
  "drain 1 hbc_drain"
  "regs 1 hbc_regs"
  "rebalancer 1 hbc_rebalancer"
  "migrate 1 hbc_migrate"
  "sched_derive 1 hbc_sched_derive"
  "rst_sync 1 hbc_rst_sync"
)

printf '%s\n' "${units[@]}" | xargs -P "$jobs" -L 1 bash -c '
  name=$0; top=$2; shift 2
  bash "'"$repo"'/syn/synth_unit.sh" "'"$out"'/$name" large "$top" "$*" > "'"$out"'/$name.log" 2>&1
  echo "exit $?" >> "'"$out"'/$name.log"
'

# SUMMARY
total=0
worst=""
failed=0
printf '%-14s %9s %12s %14s %14s\n' unit instances cells cells_total slack_ps > "$out/summary.txt"
for entry in "${units[@]}"; do
  read -r name count _ <<<"$entry"
  line=$(grep '^synth_unit: top=' "$out/$name.log" || true)
  if [ -z "$line" ]; then
    echo "synth: $name failed (see $out/$name.log)"
    failed=1
    continue
  fi
  cells=$(sed 's/.* cells=\([0-9]*\).*/\1/' <<<"$line")
  slack=$(sed 's/.* worst_setup_slack_ps=\([-0-9.]*\).*/\1/' <<<"$line")
  total=$((total + cells * count))
  if [ -z "$worst" ] || awk "BEGIN {exit !($slack < $worst)}"; then
    worst=$slack
  fi
  printf '%-14s %9s %12s %14s %14s\n' "$name" "$count" "$cells" "$((cells * count))" "$slack" >> "$out/summary.txt"
done
cat "$out/summary.txt"
echo "synth: large build total_cells=$total worst_setup_slack_ps=$worst (RAM macros excluded, 4 x 128x512 and 16 x 16x576)"
[ "$failed" -eq 0 ]
