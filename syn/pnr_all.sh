#!/usr/bin/env bash
# Lays out every unit of syn/pnr/units.txt one after another, then reports them all.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
pins='IO_PLACER_H="M4 M6" IO_PLACER_V="M5 M7" PLACE_PINS_ARGS="-min_distance 1 -min_distance_in_tracks"'
cores=${NUM_CORES:-4}

while read -r unit variant args; do
  [[ -z "$unit" || "$unit" == \#* ]] && continue
  args=${args//PINS/$pins}
  echo "pnr-all: $unit/$variant"
  eval "make -C \"$root\" pnr-clean $args" >"$root/build/pnr_${unit}_${variant}.log" 2>&1
  eval "make -C \"$root\" pnr NUM_CORES=$cores $args" >>"$root/build/pnr_${unit}_${variant}.log" 2>&1 ||
    echo "pnr-all: $unit/$variant failed, see build/pnr_${unit}_${variant}.log"
done <"$root/syn/pnr/units.txt"

python3 "$root/syn/pnr_report.py"
