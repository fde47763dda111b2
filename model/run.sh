#!/usr/bin/env bash
set -u

here="$(cd "$(dirname "$0")" && pwd)"
out="${1:-$here/../build/model}"
threads="${MODEL_THREADS:-2}"
models="hbc_mig_messages hbc_mig_pipeline"

if ! command -v rumur >/dev/null 2>&1; then
  echo "rumur not found (Debian package rumur)" >&2
  echo "0 passed, 1 failed"
  exit 1
fi

mkdir -p "$out"
passed=0
failed=0

for model in $models; do
  log="$out/$model.log"
  ok=1

  # Liveness properties stand in for deadlock detection, because a finished
  # run has no enabled rule and the default check would flag it.
  if ! rumur --threads "$threads" --pack-state off --deadlock-detection off \
      --output "$out/$model.c" "$here/$model.m" >"$log" 2>&1; then
    ok=0
  elif ! cc -O2 -mcx16 -o "$out/$model" "$out/$model.c" -lpthread >>"$log" 2>&1; then
    ok=0
  elif ! timeout 300 "$out/$model" >>"$log" 2>&1; then
    ok=0
  elif ! grep -q "No error found" "$log"; then
    ok=0
  fi

  states="$(grep -E '^[[:space:]]*[0-9]+ states,' "$log" | tail -n 1 | sed 's/^[[:space:]]*//')"
  if [ "$ok" -eq 1 ]; then
    echo "PASS $model: $states"
    passed=$((passed + 1))
  else
    echo "FAIL $model (see $log)"
    grep -E 'error|failed|violated' "$log" | head -n 5
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
