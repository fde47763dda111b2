#!/usr/bin/env bash
set -uo pipefail
out_dir=$(realpath -m "${1:-build/formal_mutants}")
root=$(cd "$(dirname "$0")/.." && pwd)
export TMPDIR=/tmp
mkdir -p "$out_dir"

# MUTANTS
# Each entry is a name, a file and the text that replaces the one occurrence of
# the original, separated by |. Every mutant must fail the isolation task.
mutants=(
  "rd_exit_open|rtl/hbc_ingress_rd.sv|(out_free && !iso_hold)|(out_free)"
  "wr_exit_open|rtl/hbc_ingress_wr.sv|(out_free && !iso_hold)|(out_free)"
  "rd_exit_unchecked|rtl/hbc_ingress_rd.sv|seg_fire && !spl_error && exit_owned;|seg_fire && !spl_error;"
  "flight_without_writes|rtl/hbc_ingress.sv|FLIGHT_W'(rd_line_exit) + FLIGHT_W'(wr_line_exit)|FLIGHT_W'(rd_line_exit)"
)

caught=0
missed=0
for entry in "${mutants[@]}"; do
  IFS='|' read -r name file original replacement <<<"$entry"
  dir="$out_dir/$name"
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$root/rtl" "$root/formal" "$dir/"
  if [ "$(grep -cF -- "$original" "$dir/$file")" != "1" ]; then
    echo "ERROR $name: the original text is not found exactly once in $file"
    missed=$((missed + 1))
    continue
  fi
  ORIGINAL=$original REPLACEMENT=$replacement perl -0pi -e \
    's/\Q$ENV{ORIGINAL}\E/$ENV{REPLACEMENT}/' "$dir/$file"

  # The first failure is enough here, so the run stops at it.
  sed -i 's/ --keep-going//' "$dir/formal/ingress_iso.sby"
  (cd "$dir/formal" && timeout 900 sby -f ingress_iso.sby -d "$dir/run" safety >"$dir.log" 2>&1)
  if grep -q 'DONE (FAIL' "$dir.log"; then
    echo "caught $name: $(grep -oE 'failed assertion [^ ]+' "$dir.log" | sort -u | tr '\n' ' ')"
    caught=$((caught + 1))
  else
    echo "MISSED $name: $(grep -oE 'DONE \([A-Z]+' "$dir.log" | tail -1)"
    missed=$((missed + 1))
  fi
done

echo "$caught caught, $missed missed"
[ "$missed" -eq 0 ]
