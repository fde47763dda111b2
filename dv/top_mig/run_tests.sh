#!/usr/bin/env bash
# Usage: run_tests.sh BINARY BUILD JOBS
set -uo pipefail
binary=$1
build=$2
jobs=$3
root=$(cd "$(dirname "$0")/../.." && pwd)
list=$root/dv/tests/cases/top_mig_tests.txt
logs=$root/build/top_mig/$build/logs
mkdir -p "$logs"
rm -f "$logs"/*.log

# TEST LIST
# As in dv/top, an entry may end in plusargs for the bench, and they are part of its log name.
entries=()
while read -r name seed builds options; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  [[ ",$builds," == *",$build,"* ]] || continue
  tag="$name.$seed"
  for option in $options; do tag="$tag.${option#+}"; done
  entries+=("$tag $name $seed${options:+ $options}")
done <"$list"

printf '%s\n' "${entries[@]}" | xargs -P "$jobs" -L 1 bash -c \
  '"$0" +test="$2" +seed="$3" "${@:4}" >"'"$logs"'/$1.log" 2>&1; echo "exit $?" >>"'"$logs"'/$1.log"' "$binary"

# SUMMARY
prefix=top_mig_
[ "$build" = "small" ] && prefix=top_mig_small_
passed=0
failed=0
for entry in "${entries[@]}"; do
  read -r tag name _ <<<"$entry"
  log=$logs/$tag.log
  if grep -qE '^PASS ' "$log"; then
    grep -E '^PASS ' "$log"
    grep -E '^  (MET|MISSED) ' "$log"
    passed=$((passed + 1))
  elif grep -qE '^FAIL ' "$log"; then
    sed -n '/^FAIL /,/^[0-9]* passed/p' "$log" | grep -v '^[0-9]* passed' | head -n 42
    if [ "$(tail -n 1 "$log")" != "exit 1" ]; then
      echo "FAIL $prefix$name stopped after its result ($(tail -n 1 "$log"))"
    fi
    failed=$((failed + 1))
  else
    echo "FAIL $prefix$name stopped without a result ($(tail -n 1 "$log"))"
    tail -n 10 "$log" | sed 's/^/  | /'
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
