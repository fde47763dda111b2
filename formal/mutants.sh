#!/usr/bin/env bash
set -uo pipefail
out_dir=$(realpath -m "${1:-build/formal_mutants}")
[ $# -gt 0 ] && shift
only=" $* "  # mutant names to run, every one if none is given
root=$(cd "$(dirname "$0")/.." && pwd)
export TMPDIR=/tmp
mkdir -p "$out_dir"

# MUTANTS
# Each entry is a name, a file, the text that replaces the one occurrence of the original, and the
# sby file and task that must fail, separated by |.
mutants=(
  "rd_exit_open|rtl/hbc_ingress_rd.sv|(out_free && !iso_hold)|(out_free)|ingress_iso.sby|safety"
  "wr_exit_open|rtl/hbc_ingress_wr.sv|(out_free && !iso_hold)|(out_free)|ingress_iso.sby|safety"
  "rd_exit_unchecked|rtl/hbc_ingress_rd.sv|seg_fire && !spl_error && exit_owned;|seg_fire && !spl_error;|ingress_iso.sby|safety"
  "flight_without_writes|rtl/hbc_ingress.sv|FLIGHT_W'(rd_line_exit) + FLIGHT_W'(wr_line_exit)|FLIGHT_W'(rd_line_exit)|ingress_iso.sby|safety"
  "recovery_ignored|rtl/hbc_refresh.sv|ref_valid = recovered && prea_ready;|ref_valid = prea_ready;|pc_sched.sby|safety"
  "force_late|rtl/hbc_refresh.sv|signed'(CMP_W'(postpone_limit));|signed'(CMP_W'(postpone_limit) + CMP_W'(1));|pc_sched.sby|safety"
  "rcd_unpended|rtl/hbc_sched_derive.sv|(rcd > SPACE_W'(3))|(rcd > SPACE_W'(4))|pc_sched.sby|safety"
  "issued_kept|rtl/hbc_pc_sched.sv|entry_valid_q[i] <= 1'b0;|entry_valid_q[i] <= entry_valid_q[i];|pc_sched.sby|order"
  "wait_dropped|rtl/hbc_pc_sched.sv|entry_wait_q[i]  <= (enq_wait_target != '0);|entry_wait_q[i]  <= 1'b0;|pc_sched.sby|order"
  "hit_kept_on_pre|rtl/hbc_pc_sched.sv|{DEPTH{row_cmd.valid && (row_cmd.op == ROW_PRE)}} & row_bank_match|{DEPTH{1'b0}}|pc_sched.sby|internal"
)

caught=0
missed=0
for entry in "${mutants[@]}"; do
  IFS='|' read -r name file original replacement sby task <<<"$entry"
  [ -n "${only// /}" ] && [[ "$only" != *" $name "* ]] && continue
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
  sed -i 's/ --keep-going//' "$dir/formal/$sby"
  (cd "$dir/formal" && timeout 900 sby -f "$sby" -d "$dir/run" "$task" >"$dir.log" 2>&1)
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
