#!/usr/bin/env bash
set -uo pipefail
binary=$1
build=$2
jobs=$3
long=$4
selftest=${5:-}
root=$(cd "$(dirname "$0")/../.." && pwd)
list=$root/dv/tests/cases/top_tests.txt
logs=$root/build/top/$build/logs
mkdir -p "$logs"
rm -f "$logs"/*.log

extra=""
[ "$long" = "1" ] && extra="+long"

# TEST LIST
# Each line is a test name, its seed, the builds it runs in and any plusargs for the bench. An entry
# is known by its log name, which adds the plusargs to the name and seed.
entries=()
while read -r name seed builds options; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  [[ ",$builds," == *",$build,"* ]] || continue
  tag="$name.$seed"
  for option in $options; do tag="$tag.${option#+}"; done
  entries+=("$tag $name $seed${options:+ $options}")
done <"$list"

printf '%s\n' "${entries[@]}" | xargs -P "$jobs" -L 1 bash -c \
  '"$0" +test="$2" +seed="$3" "${@:4}" '"$extra"' >"'"$logs"'/$1.log" 2>&1; echo "exit $?" >>"'"$logs"'/$1.log"' "$binary"

passed=0
failed=0
if [ -n "$selftest" ]; then
  "$selftest" >"$logs/selftest.log" 2>&1
  grep -E '^(PASS|FAIL) ' "$logs/selftest.log" | sed "s/^\(PASS\|FAIL\) tlm\./\1 $build.tlm_/"
  passed=$((passed + $(grep -c '^PASS ' "$logs/selftest.log")))
  failed=$((failed + $(grep -c '^FAIL ' "$logs/selftest.log")))
fi
for entry in "${entries[@]}"; do
  read -r tag name _ <<<"$entry"
  log=$logs/$tag.log
  if grep -qE '^PASS ' "$log"; then
    grep -E '^PASS ' "$log"
    grep -E '^  (MET|MISSED) ' "$log"
    passed=$((passed + 1))
  else
    # The bench lists at most 40 failure messages under its FAIL line, and a test that failed must
    # also have ended with exit 1. The tail of a stopped test is marked with a bar, because lines
    # indented by four spaces would read as failure messages of a known failure.
    if grep -qE '^FAIL ' "$log"; then
      sed -n '/^FAIL /,/^[0-9]* passed/p' "$log" | grep -v '^[0-9]* passed' | head -n 42
      if [ "$(tail -n 1 "$log")" != "exit 1" ]; then
        echo "FAIL $build.$name: stopped after its result ($(tail -n 1 "$log"))"
      fi
    else
      echo "FAIL $build.$name: stopped without a result ($(tail -n 1 "$log"))"
      tail -n 15 "$log" | sed 's/^/  | /'
    fi
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
