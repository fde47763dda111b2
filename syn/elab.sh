#!/usr/bin/env bash
# Reads one build into Yosys and fails on latches, loops, undriven or multiply driven nets.
set -euo pipefail
build="$1"
out="$2"
mkdir -p "$out"
files=$(grep -v '^\s*$' "rtl/hbc_${build}.f" | tr '\n' ' ')
log="$out/elab.log"

yosys -q -l "$log" -p "
  read_slang --top hbc_top $files
  hierarchy -check -top hbc_top
  proc
  flatten
  opt_clean
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  check -assert -noinit
" || { echo "elab $build: FAILED (see $log)"; exit 1; }

echo "elab $build: no latch, loop, undriven or multiply driven net"
