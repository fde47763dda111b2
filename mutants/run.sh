#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/.."
root=$PWD
table=$root/mutants/mutants.tsv
out=$root/${MUTANT_OUT:-build/mutants}
jobs=${JOBS:-$(nproc)}
build_limit=${MUTANT_BUILD_LIMIT:-1800}  # seconds
test_limit=${MUTANT_TEST_LIMIT:-900}     # seconds
max_waived=2

# CCACHE
# Every copy has the same layout, and the top-level benches read the checkers from the working tree,
# so the generated code of an unchanged module is the same in every copy and hits the cache.
export CCACHE_BASEDIR=$out
export CCACHE_DIR=${CCACHE_DIR:-$out/ccache}
make_jobs=${MUTANT_MAKE_JOBS:-1}
checkers=$(sed "s|^|$root/|" "$root/rtl/hbc_chk.f" | grep '\.sv$' | tr '\n' ' ')

# TABLE
# Columns: id, class, file:line, old line, new line, test, result and note. Leading blanks are not
# part of the old and new text, and the copy keeps the indentation of the original line. Lines
# that begin with # are notes on the draw, and the first other line names the columns.
rows() {
  awk -F'\t' '/^#/ { next } header++' "$table"
}

row_of() {
  rows | awk -F'\t' -v id="$1" '$1 == id'
}

# Prints one line for every fault of the table itself.
# Rows 1 to 30 are the draw. Rows above 30 put back faults of an earlier draw and say so in their
# note. With MUTANT_PARTIAL=1, while rows are still being drawn, fewer than 30 drawn rows and
# fewer than 15 of a class are accepted.
check_table() {
  rows | awk -F'\t' -v root="$root" -v full="$1" -v partial="${MUTANT_PARTIAL:-0}" '
    NF != 8 { print "row " NR " has " NF " columns, not 8"; next }
    {
      if (seen[$1]++) print "row id " $1 " is used twice"
      if ($2 != "control" && $2 != "other") print "row " $1 " has class " $2
      if ($1 !~ /^[0-9]+$/) print "row id " $1 " is not a number"
      if ($1 + 0 > 30) {
        if ($8 !~ /^restored /) print "row " $1 " is past the draw and its note does not begin with restored"
      } else {
        rows++
        count[$2]++
      }
      file = $3
      sub(/:[0-9]+$/, "", file)
      if (file == $3 || system("test -f \"" root "/" file "\"") != 0) print "row " $1 " names no RTL line: " $3
      if ($7 != "killed" && $7 != "equivalent" && $7 != "waived") print "row " $1 " has result " $7
      if ($7 == "waived") {
        waived++
        if ($8 == "") print "row " $1 " is waived without a reason"
      }
      if ($7 == "equivalent" && $8 == "") print "row " $1 " is equivalent without a reason"
    }
    END {
      if (waived > max_waived) print waived " rows waived, at most " max_waived " allowed"
      if (full && partial != 1 && rows != 30) print rows " drawn rows, not 30"
      if (full && partial != 1 && (count["control"] != 15 || count["other"] != 15))
        print count["control"] + 0 " control and " count["other"] + 0 " other rows, not 15 and 15"
      if (full && partial == 1 && (rows > 30 || count["control"] > 15 || count["other"] > 15))
        print rows " drawn rows, " count["control"] + 0 " control and " count["other"] + 0 " other, more than 30, 15 and 15"
    }
  ' max_waived="$max_waived"
}

# COPY OF THE RTL
# A mutant is applied at its line when that line still reads as the old text, otherwise at the one
# line of the file that does. Anything else means the table no longer fits the RTL.
make_copy() {
  local dir=$1 location=${2:-} old=${3:-} new=${4:-}
  rm -rf "$dir/rtl" "$dir/dv" "$dir/sw"
  mkdir -p "$dir"
  cp -r "$root/rtl" "$dir/rtl"
  ln -s "$root/dv" "$dir/dv"
  ln -s "$root/sw" "$dir/sw"
  [ -z "$location" ] && return 0

  local file=${location%%:*} line=${location##*:}
  local target=$dir/$file
  local lines=() trimmed index found=() i
  mapfile -t lines <"$target"
  for i in "${!lines[@]}"; do
    trimmed="${lines[$i]#"${lines[$i]%%[![:space:]]*}"}"
    [ "$trimmed" = "$old" ] && found+=("$i")
  done
  index=$((line - 1))
  trimmed="${lines[$index]#"${lines[$index]%%[![:space:]]*}"}"
  if [ "$trimmed" != "$old" ]; then
    if [ "${#found[@]}" -ne 1 ]; then
      echo "old text found on ${#found[@]} lines of $file, none of them line $line"
      return 1
    fi
    echo "note: old text of $location is now at line $((found[0] + 1))"
    index=${found[0]}
  fi
  local indent="${lines[$index]%%[![:space:]]*}"
  lines[$index]="$indent$new"
  printf '%s\n' "${lines[@]}" >"$target"
  if [ "$(diff "$root/$file" "$target" | grep -c '^[<>]')" -ne 2 ]; then
    echo "copy of $file differs from the original in more than one line"
    return 1
  fi
}

# BENCHES
# A test is named as bench/build, the case and an optional seed (top/small random_traffic 11).
# The layout view of the RAM wrapper has one build, ram/layout.
limited() {
  timeout "$build_limit" "$@"
}

build_bench() {
  local dir=$1 bench=$2 build=$3
  case $bench in
    sched) limited make -s -C "$root/dv/sched" ROOT="$dir" OUT="$dir/out" JOBS="$make_jobs" "$dir/out/$build/Vhbc_pc_sched_tb" ;;
    regs) limited make -s -C "$root/dv/regs" ROOT="$dir" OUT="$dir/out" JOBS="$make_jobs" "$dir/out/$build/hbc_regs_test" ;;
    mig) limited make -s -C "$root/dv/mig" ROOT="$dir" OUT="$dir/out" JOBS="$make_jobs" "$dir/out/$build/Vhbc_migrate" ;;
    map) limited make -s -C "$root/dv/mig" ROOT="$dir" OUT="$dir/out" JOBS="$make_jobs" "$dir/out/map_$build/Vhbc_addr_map" ;;
    ram) limited make -s -C "$root/dv/mig" ROOT="$dir" OUT="$dir/out" JOBS="$make_jobs" "$dir/out/ram_$build/Vhbc_ram_layout_tb" ;;
    thermal) limited make -s -C "$root/dv/thermal" ROOT="$dir" OUT="$dir/out" JOBS="$make_jobs" "$dir/out/$build/Vhbc_thermal_tb" ;;
    rebal) limited make -s -C "$root/dv/rebal" ROOT="$dir" OUT="$dir/out" JOBS="$make_jobs" "$dir/out/$build/Vhbc_rebal_tb" ;;
    top) limited make -s -C "$root/dv/top" ROOT="$dir" BUILD="$build" JOBS="$make_jobs" CHECKERS="$checkers" build ;;
    top_mig)
      limited make -s -C "$root/dv/top" ROOT="$dir" BUILD="$build" JOBS="$make_jobs" CHECKERS="$checkers" build &&
        limited make -s -C "$root/dv/top_mig" ROOT="$dir" BUILD="$build" JOBS="$make_jobs" CHECKERS="$checkers" build ;;
    *) echo "unknown bench $bench"; return 1 ;;
  esac
}

# Prints the line that reports the named case in the log of its run.
run_bench() {
  local dir=$1 bench=$2 build=$3 name=$4 seed=$5
  local seed_arg=${seed:+--seed=$seed}
  case $bench in
    sched) timeout "$test_limit" "$dir/out/$build/Vhbc_pc_sched_tb" --build="$build" --test="$name" $seed_arg ;;
    regs) timeout "$test_limit" "$dir/out/$build/hbc_regs_test" +verilator+rand+reset+2 ;;
    mig) timeout "$test_limit" "$dir/out/$build/Vhbc_migrate" ${seed_arg:---seed=1} +verilator+rand+reset+2 ;;
    map) timeout "$test_limit" "$dir/out/map_$build/Vhbc_addr_map" ${seed_arg:---seed=1} +verilator+rand+reset+2 ;;
    ram) timeout "$test_limit" "$dir/out/ram_$build/Vhbc_ram_layout_tb" ${seed_arg:---seed=1} --test="$name" ;;
    thermal) timeout "$test_limit" "$dir/out/$build/Vhbc_thermal_tb" ${seed_arg:---seed=1} --test="$name" ;;
    rebal) timeout "$test_limit" "$dir/out/$build/Vhbc_rebal_tb" ${seed_arg:---seed=1} --test="$name" ;;
    top) timeout "$test_limit" "$dir/build/top/$build/hbc_top_tb" +test="$name" +seed="${seed:-1}" ;;
    top_mig) timeout "$test_limit" "$dir/build/top_mig/$build/hbc_top_mig_tb" +test="$name" +seed="${seed:-1}" ;;
  esac
}

case_pattern() {
  local bench=$1 build=$2 name=$3
  case $bench in
    sched) echo "^(PASS|FAIL) $build $name:" ;;
    regs) echo "^(PASS|FAIL) regs\.$build\.$name " ;;
    mig | map | ram) echo "^(PASS|FAIL) mig_${build}_$name " ;;
    thermal) echo "^(PASS|FAIL) thermal_${build}_$name " ;;
    rebal) echo "^(PASS|FAIL) rebal_${build}_$name " ;;
    top) echo "^(PASS|FAIL) $build\.$name[ :]" ;;
    top_mig) echo "^(PASS|FAIL) top_mig_(small_)?$name([ :]|$)" ;;
  esac
}

# VERDICT OF ONE RUN
# Written as verdict, how and detail. A kill is a failing case, an assertion or a watchdog, and a
# build error, a crash or a time-out is never one.
judge() {
  local log=$1 rc=$2 pattern=$3 line
  line=$(grep -E "$pattern" "$log" | head -n 1)
  if [ "$rc" -eq 124 ]; then
    printf 'error\ttime-out\tno result within %s s\n' "$test_limit"
  elif grep -qE 'Assertion failed|%Error: [^ ]*\.sv:[0-9]+' "$log" && [[ "$line" != PASS* ]]; then
    printf 'killed\tassertion\t%s\n' "$(grep -m 1 -E 'Assertion failed|%Error: [^ ]*\.sv:[0-9]+' "$log" | cut -c1-160)"
  elif [[ "$line" == FAIL* ]]; then
    if grep -qiE 'watchdog|no progress|no command for|as the oldest, bound|PREADY low' <<<"$line"; then
      printf 'killed\twatchdog\t%s\n' "$(cut -c1-160 <<<"$line")"
    else
      printf 'killed\tmismatch\t%s\n' "$(cut -c1-160 <<<"$line")"
    fi
  elif [[ "$line" == PASS* ]]; then
    printf 'survived\t-\t%s\n' "$(cut -c1-160 <<<"$line")"
  else
    printf 'error\tno result\texit %s, %s\n' "$rc" "$(tail -n 1 "$log" | cut -c1-120)"
  fi
}

# EQUIVALENCE
# An equivalent row is proved in the small and the large build, and never simulated. A row whose
# note names a miter under mutants/ is proved in context by that miter with SymbiYosys. Every
# other row is proved alone, by the equivalence passes of Yosys on the mutated module.
equiv_builds="small large"

# The original and the mutated module are flattened and matched by net name. equiv_induct finds a
# difference fastest, so it runs first. equiv_simple then proves every matched net again from any
# common state of the registers, which the induction does not cover on its own. Both model
# undefined bits, so an out-of-range select that -Wno-range-oob reads as undefined bits passes only
# where the assignment cuts those bits off again.
write_equiv() {
  local dir=$1 module=$2 sources=$3 side base
  for side in gold gate; do
    base=$root
    [ "$side" = gate ] && base=$dir
    echo "read_slang -Wno-range-oob --top $module $(for f in $sources; do echo -n "$base/$f "; done)"
    echo "prep -flatten -top $module"
    echo "memory_map"
    echo "async2sync"
    echo "rename $module $side"
    echo "design -stash $side"
  done
  cat <<END
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct -icells
design -save matched
equiv_induct -undef -seq 1
equiv_status -assert
design -load matched
equiv_simple -undef
equiv_status -assert
END
}

run_equiv() {
  local dir=$1 module=$2 build=$3 work=$1/equiv/$3 sources
  sources=$(grep '\.sv$' "$root/rtl/hbc_$build.f")
  mkdir -p "$work"
  write_equiv "$dir" "$module" "$sources" >"$work/equiv.ys"
  (cd "$work" && timeout "$build_limit" yosys -q -l equiv.log equiv.ys >yosys.out 2>&1) &&
    [ "$(grep -c 'Equivalence successfully proven!' "$work/equiv.log")" -eq 2 ]
}

# The miter reads both versions of the module under the names <module>_gold and <module>_gate,
# next to the unchanged files of the build, and proves its assertions by k-induction.
write_miter() {
  local module=$1 harness=$2 sources=$3 top f
  top=$(basename "$harness" .sv)
  cat <<END
[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -Wno-range-oob --top $top $(for f in $sources; do echo -n "$(basename "$f") "; done)${module}_gold.sv ${module}_gate.sv $top.sv
prep -top $top

[files]
END
  for f in $sources; do echo "$root/$f"; done
  echo "${module}_gold.sv"
  echo "${module}_gate.sv"
  echo "$harness"
}

run_miter() {
  local dir=$1 file=$2 harness=$3 build=$4 work=$1/miter/$4 module sources side base
  module=$(basename "$file" .sv)
  sources=$(grep '\.sv$' "$root/rtl/hbc_$build.f" | grep -vxF "$file")
  mkdir -p "$work"
  for side in gold gate; do
    base=$root
    [ "$side" = gate ] && base=$dir
    sed "s/^module $module\$/module ${module}_$side/" "$base/$file" >"$work/${module}_$side.sv"
    [ "$(grep -c "^module ${module}_$side\$" "$work/${module}_$side.sv")" -eq 1 ] || return 1
  done
  write_miter "$module" "$harness" "$sources" >"$work/miter.sby"
  (cd "$work" && timeout "$build_limit" sby -f miter.sby >sby.log 2>&1) &&
    grep -q 'DONE (PASS, rc=0)' "$work/sby.log"
}

# Prints the verdict of one equivalent row.
prove_row() {
  local dir=$1 location=$2 note=$3 file=${2%%:*} harness build
  harness=$(grep -oE 'mutants/[a-z0-9_]+_miter\.sv' <<<"$note" | head -n 1)
  if [ -n "$harness" ] && [ ! -f "$root/$harness" ]; then
    printf 'error\tmiter\tno file %s\n' "$harness"
    return
  fi
  for build in $equiv_builds; do
    if [ -n "$harness" ]; then
      if ! run_miter "$dir" "$file" "$root/$harness" "$build"; then
        printf 'error\tmiter\tno proof in the %s build, see %s\n' "$build" "$dir/miter/$build/sby.log"
        return
      fi
    elif ! run_equiv "$dir" "$(basename "$file" .sv)" "$build"; then
      printf 'error\tequiv\tno proof in the %s build, see %s\n' "$build" "$dir/equiv/$build/equiv.log"
      return
    fi
  done
  if [ -n "$harness" ]; then
    printf 'equivalent\tmiter\tproved equal in context by %s, %s builds\n' "$harness" "${equiv_builds// / and }"
  else
    printf 'equivalent\tequiv\tproved equal alone, %s builds\n' "${equiv_builds// / and }"
  fi
}

# ONE JOB
# A job is a mutant id, or base-<bench>-<build> for the unmutated run of every case a bench is named
# with in the table.
job() {
  local id=$1 dir=$out/$1
  local result=$dir/result
  local bench build location old new test recorded note name seed rc
  rm -rf "$dir"
  mkdir -p "$dir"
  : >"$dir/job.log"

  if [[ "$id" == base-* ]]; then
    bench=${id#base-}
    build=${bench#*-}
    bench=${bench%-*}
    make_copy "$dir" >>"$dir/job.log" 2>&1
  else
    IFS=$'\t' read -r _ _ location old new test recorded note <<<"$(row_of "$id")"
    read -r bench name seed <<<"$test"
    build=${bench#*/}
    bench=${bench%/*}
    if ! make_copy "$dir" "$location" "$old" "$new" >>"$dir/job.log" 2>&1; then
      printf 'error\tnot applied\t%s\n' "$(tail -n 1 "$dir/job.log")" >"$result"
      return
    fi
    if [[ "$recorded" == equivalent* ]]; then
      prove_row "$dir" "$location" "$note" >"$result"
      return
    fi
  fi

  if ! build_bench "$dir" "$bench" "$build" >"$dir/build.log" 2>&1; then
    printf 'error\tbuild\tsee %s\n' "$dir/build.log" >"$result"
    return
  fi

  if [[ "$id" == base-* ]]; then
    : >"$result"
    while IFS=$'\t' read -r name seed; do
      local log=$dir/$name.${seed:-0}.log
      run_bench "$dir" "$bench" "$build" "$name" "$seed" >"$log" 2>&1
      rc=$?
      printf '%s\t%s\t%s\n' "$name" "${seed:--}" "$(judge "$log" "$rc" "$(case_pattern "$bench" "$build" "$name")")" >>"$result"
    done < <(rows | awk -F'\t' '$7 != "equivalent" {print $6}' |
      awk -v b="$bench/$build" '$1 == b {print $2 "\t" $3}' | sort -u)
    return
  fi

  run_bench "$dir" "$bench" "$build" "$name" "$seed" >"$dir/test.log" 2>&1
  rc=$?
  judge "$dir/test.log" "$rc" "$(case_pattern "$bench" "$build" "$name")" >"$result"
}

if [ "${1:-}" = "--job" ]; then
  started=$SECONDS
  job "$2"
  echo "$((SECONDS - started))" >"$out/$2/seconds"
  exit 0
fi

# RUN ALL
# The unmutated top-level builds go first and alone, with every job slot given to make, to fill the
# cache that the top-level mutants then hit.
if [ ! -f "$table" ]; then
  echo "FAIL mutants: no table at $table"
  echo "0 passed, 1 failed"
  exit 1
fi
mkdir -p "$out"
ids=$(rows | awk -F'\t' '$1 != "" {print $1}')
[ -n "${MUTANTS:-}" ] && ids=$MUTANTS
table_faults=$(check_table "$([ -z "${MUTANTS:-}" ] && echo 1)")
[ "${MUTANT_PARTIAL:-0}" = "1" ] && echo "mutants: MUTANT_PARTIAL=1, a table of fewer than 30 drawn rows is accepted"

# An equivalent row is proved and never simulated, so it needs no unmutated bench. The top-level
# mutants and the proofs take longest and start first.
bases=$(for id in $ids; do row_of "$id"; done |
  awk -F'\t' '$7 != "equivalent" {split($6, t, " "); split(t[1], b, "/"); print "base-" b[1] "-" b[2]}' | sort -u)
top_bases=$(printf '%s\n' $bases | grep '^base-top' || true)
rest=$( (for id in $bases $ids; do
  grep -qxF -- "$id" <<<"$top_bases" && continue
  case "$(row_of "$id" | cut -f6,7)" in
    top*killed | top*waived) echo "0 $id" ;;
    *equivalent) echo "1 $id" ;;
    *) echo "2 $id" ;;
  esac
done) | sort -s -k1,1n | cut -d' ' -f2)

start=$SECONDS
echo "mutants: $(wc -w <<<"$ids") mutants and $(wc -w <<<"$bases") unmutated benches, $jobs at a time"
for base in $top_bases; do
  MUTANT_MAKE_JOBS=$jobs bash "$root/mutants/run.sh" --job "$base"
done
printf '%s\n' $rest | xargs -P "$jobs" -I{} bash "$root/mutants/run.sh" --job {}

# REPORT
passed=0
failed=0
killed=0
proved=0
waived=0

while read -r fault; do
  [ -z "$fault" ] && continue
  echo "FAIL mutants table: $fault"
  failed=$((failed + 1))
done <<<"$table_faults"

for base in $bases; do
  while IFS=$'\t' read -r name seed verdict how detail; do
    if [ "$verdict" = "survived" ]; then
      echo "PASS $base $name $seed: unmutated case passes"
      passed=$((passed + 1))
    else
      echo "FAIL $base $name $seed: unmutated case $verdict ($how) $detail"
      failed=$((failed + 1))
    fi
  done <"$out/$base/result"
  if [ ! -s "$out/$base/result" ]; then
    echo "FAIL $base: $(cat "$out/$base/result" 2>/dev/null || echo 'no result')"
    failed=$((failed + 1))
  fi
done

for id in $ids; do
  IFS=$'\t' read -r _ class location _ _ test recorded _ <<<"$(row_of "$id")"
  IFS=$'\t' read -r verdict how detail <"$out/$id/result" 2>/dev/null || verdict=error how="no result" detail=""
  summary="$id $class $location [$test] $verdict ($how, $(cat "$out/$id/seconds" 2>/dev/null) s): $detail"
  case "$recorded:$verdict" in
    killed:killed)
      echo "PASS $summary"
      killed=$((killed + 1))
      passed=$((passed + 1)) ;;
    equivalent:equivalent)
      echo "PASS $summary"
      proved=$((proved + 1))
      passed=$((passed + 1)) ;;
    waived:survived)
      echo "PASS $summary, waived in the table"
      waived=$((waived + 1))
      passed=$((passed + 1)) ;;
    *)
      echo "FAIL $summary, table says $recorded"
      failed=$((failed + 1)) ;;
  esac
done

echo "mutants: $killed killed, $proved proved equivalent, $waived waived, $((SECONDS - start)) s wall with $jobs jobs"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
