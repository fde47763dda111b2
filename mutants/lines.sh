#!/usr/bin/env bash
# Prints every RTL line that can carry a one-line fault, as file:line and the code of the line.
set -euo pipefail
cd "$(dirname "$0")/.."

for file in rtl/*.sv rtl/prim/*.sv; do
  LC_ALL=C awk -v file="$file" '
    {
      code = $0
      sub(/\/\/.*/, "", code)
      sub(/[ \t]+$/, "", code)
      text = code
      sub(/^[ \t]+/, "", text)
      word = text
      sub(/[^A-Za-z0-9_].*/, "", word)
    }

    # TYPES AND DECLARATIONS
    word == "typedef" { in_type = (text !~ /;$/); next }
    in_type { if (text ~ /}.*;$/) in_type = 0; next }
    word ~ /^(localparam|parameter|input|output|inout|import|module|package|function|task|genvar)$/ { next }
    word ~ /^(logic|wire|bit|byte|int|integer)$/ || word ~ /^hbc_[a-z0-9_]*_(t|e)$/ { next }

    # LINES WITH LOGIC
    text ~ /(^|[^A-Za-z0-9_])(assign|if|case|casez|for|return)([^A-Za-z0-9_]|$)/ ||
    text ~ /(^|[^=!<>])<?=([^=]|$)/ ||
    text ~ /\?/ ||
    text ~ /^\.[A-Za-z0-9_]+[ \t]*\(.*[^A-Za-z0-9_ \t].*\)/ {
      printf "%s:%d\t%s\n", file, NR, text
    }
  ' "$file"
done
