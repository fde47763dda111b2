#!/usr/bin/env bash
# Runs every bench, collects PASS and FAIL lines and prints one closing count.
set -uo pipefail
cd "$(dirname "$0")/.."

log_dir=build/test_logs
mkdir -p "$log_dir"
known_file=dv/known_failures.txt

# Every bench takes these from the environment. With COVERAGE=1 each test process writes its
# coverage counts into the bench's own folder for make coverage.
export JOBS=${JOBS:-$(nproc)}
export COVERAGE=${COVERAGE:-0}
coverage_dir=$PWD/build/coverage/data

# BENCHES
# Each entry is a name and the command that runs it from the repository root.
benches=(
  "sched:make -s -C dv/sched test"
  "regs:make -s -C dv/regs run"
  "ingress_rd:make -s -C dv/ingress_rd run"
  "mig:make -s -C dv/mig run"
  "thermal:make -s -C dv/thermal run"
  "rebal:make -s -C dv/rebal run"
  "router:make -s -C dv/router run"
  "top_large:make -s -C dv/top run BUILD=large"
  "top_small:make -s -C dv/top run BUILD=small"
  "top_mig_large:make -s -C dv/top_mig run BUILD=large"
  "top_mig_small:make -s -C dv/top_mig run BUILD=small"
)

# A failing test is a known issue when the list names it and every failure message it printed
# contains one of the checks listed for it. dv/known_failures.awk sorts the lines.
match_known() {
  awk -f dv/known_failures.awk "$known_file" "$1"
}

passed=0
failed=0
known=0

# An entry that cannot be read fails the run, because its test would count as plain failing.
if [ ! -f "$known_file" ]; then
  echo "FAIL known failures: no $known_file"
  failed=$((failed + 1))
else
  while IFS=$'\t' read -r kind text; do
    [ "$kind" = entry ] || continue
    echo "FAIL known failures: $text"
    failed=$((failed + 1))
  done < <(match_known /dev/null)
fi

for entry in "${benches[@]}"; do
  name="${entry%%:*}"
  command="${entry#*:}"
  log="$log_dir/$name.log"
  echo "=== $name: $command"
  rm -rf "${coverage_dir:?}/$name"
  if [ "$COVERAGE" = "1" ]; then
    mkdir -p "$coverage_dir/$name"
    export HBC_COVERAGE_DIR=$coverage_dir/$name
  else
    unset HBC_COVERAGE_DIR
  fi
  start=$SECONDS
  bash -c "$command" >"$log" 2>&1
  rc=$?

  bench_pass=$(grep -cE '^PASS ' "$log" || true)
  bench_fail=0
  while IFS=$'\t' read -r kind text; do
    case $kind in
      known)
        echo "  known issue: $text"
        known=$((known + 1)) ;;
      fail)
        echo "  $text"
        bench_fail=$((bench_fail + 1)) ;;
      why) echo "    not a listed check: $text" ;;
      passed) echo "  $text is listed in $known_file but passed" ;;
    esac
  done < <(match_known "$log")

  # A bench that ran nothing or stopped without its closing count is a failure.
  if ! grep -qE '^[0-9]+ passed, [0-9]+ failed' "$log"; then
    echo "  FAIL $name: no closing count (exit $rc), see $log"
    tail -n 20 "$log" | sed 's/^/    /'
    bench_fail=$((bench_fail + 1))
  elif [ "$rc" -ne 0 ] && [ "$(grep -cE '^FAIL ' "$log")" -eq 0 ]; then
    echo "  FAIL $name: exit $rc with no failing test named, see $log"
    bench_fail=$((bench_fail + 1))
  fi

  echo "  $bench_pass passed, $bench_fail failed, $((SECONDS - start)) s"
  passed=$((passed + bench_pass))
  failed=$((failed + bench_fail))
done

echo "known issues run: $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
