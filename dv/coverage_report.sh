#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/.."

data=build/coverage/data
out=build/coverage
waivers=dv/coverage_waivers.txt
plan=doc/test_plan.rst
floor=90

fail() {
  echo "FAIL coverage: $*"
  exit 1
}

command -v verilator_coverage >/dev/null || fail "verilator_coverage is not installed"
mapfile -t inputs < <(find "$data" -name '*.dat' -size +0 2>/dev/null | sort)
[ "${#inputs[@]}" -gt 0 ] || fail "no coverage data in $data (run make test with COVERAGE=1)"
mkdir -p "$out"
rm -f "$out"/*.dat "$out"/*.txt

# MERGE
# Points are merged by source location. The instance path and the parameter suffix of the module
# name are dropped first, so a line counts as covered when any instance in any bench ran it.
for input in "${inputs[@]}"; do
  perl -pe "s/(\x01page\x02v_\w+\/\w+?)__\w+/\${1}/; s/(\x01page\x02v_\w+\/(\w+).*\x01h\x02)[^']*/\${1}\${2}/" "$input"
done | awk 'NR == 1 || !/^#/' >"$out/flat.dat"
verilator_coverage --write "$out/merged.dat" "$out/flat.dat" || fail "verilator_coverage could not merge the data"

# EXCLUSIONS
# Each waiver line is a file under rtl/, a line number and the reason.
excluded=0
cp "$out/merged.dat" "$out/kept.dat"
while read -r file line _; do
  [[ -z "$file" || "$file" == \#* ]] && continue
  [ -f "$file" ] || fail "waived file $file does not exist"
  before=$(wc -l <"$out/kept.dat")
  grep -av -e $'\x01f\x02'"$PWD/$file"$'\x01l\x02'"$line"$'\x01' "$out/kept.dat" >"$out/tmp.dat"
  mv "$out/tmp.dat" "$out/kept.dat"
  [ "$(wc -l <"$out/kept.dat")" -lt "$before" ] || fail "waiver $file:$line matches no coverage point"
  excluded=$((excluded + before - $(wc -l <"$out/kept.dat")))
done < <(grep -v '^\s*$' "$waivers" 2>/dev/null)

# SHIPPED RTL
{
  head -n 1 "$out/kept.dat"
  grep -a -e $'\x01f\x02'"$PWD/rtl/" "$out/kept.dat" | grep -av -e $'\x01f\x02'"$PWD/rtl/chk/" \
    | grep -a -e $'\x01t\x02line\x01' -e $'\x01t\x02branch\x01'
} >"$out/rtl.dat"
[ "$(wc -l <"$out/rtl.dat")" -gt 1 ] || fail "no line or branch point of rtl/ in the data"
verilator_coverage --report hier "$out/rtl.dat" >"$out/rtl_report.txt" 2>&1 || fail "verilator_coverage report failed"
verilator_coverage --report summary "$out/rtl.dat" >>"$out/rtl_report.txt" 2>&1 || fail "verilator_coverage report failed"

# Per design unit, which is one file each, then the total.
awk -v floor="$floor" '
  /^Design Unit Coverage Summary/ { units = 1; next }
  /^Hierarchy Coverage Summary/ { units = 0; total = 0; next }
  /^Coverage Summary/ { units = 0; total = 1; next }
  units && /^  [a-z]/ { unit = $1; order[++n] = unit; next }
  (units || total) && /^ +(line|branch) +:/ {
    split($0, part, /[()\/]/)
    kind = $1
    hit = part[2] + 0
    all = part[3] + 0
    if (units) { h[unit, kind] = hit; a[unit, kind] = all }
    else { th[kind] = hit; ta[kind] = all }
  }
  function pct(hit, all) { return all ? 100.0 * hit / all : 100.0 }
  END {
    if (!n || !ta["line"]) { print "FAIL coverage: report has no design units or no total"; exit 2 }
    printf "%-24s %16s %16s\n", "unit", "lines", "branches"
    for (i = 1; i <= n; i++) {
      u = order[i]
      printf "%-24s %6d/%-5d %5.1f%% %6d/%-5d %5.1f%%\n", u, h[u, "line"], a[u, "line"], pct(h[u, "line"], a[u, "line"]),
             h[u, "branch"], a[u, "branch"], pct(h[u, "branch"], a[u, "branch"])
    }
    lp = pct(th["line"], ta["line"])
    bp = pct(th["branch"], ta["branch"])
    printf "%-24s %6d/%-5d %5.1f%% %6d/%-5d %5.1f%%\n", "total", th["line"], ta["line"], lp, th["branch"], ta["branch"], bp
    if (lp < floor) { printf "FAIL coverage: lines %.1f%% below %d%%\n", lp, floor; bad = 1 }
    if (bp < floor) { printf "FAIL coverage: branches %.1f%% below %d%%\n", bp, floor; bad = 1 }
    exit bad
  }' "$out/rtl_report.txt" | tee "$out/summary.txt"
figures_rc=${PIPESTATUS[0]}
echo "points excluded by $waivers: $excluded"

# COVER POINTS
# Counts are summed over instances, and every point named in the test plan must be hit.
grep -a -e $'\x01t\x02user\x01' "$out/merged.dat" \
  | perl -ne "print \"\$1 \$2\n\" if /\x01o\x02(\w+)[\x01'].* (\d+)\s*\$/" \
  | awk '{ hits[$1] += $2 } END { for (name in hits) print name, hits[name] }' | sort >"$out/cover_points.txt"
# The names are taken from the first column of the table under the Cover points heading.
mapfile -t planned < <(awk '/^Cover points$/ { on = 1 } /^Results$/ { on = 0 }
  on && /^   \* - / { first = 1 } on && /^     - / { first = 0 } on && first' "$plan" 2>/dev/null \
  | grep -oE '``[a-z][a-z0-9_]*``' | tr -d '`' | sort -u)
[ "${#planned[@]}" -gt 0 ] || fail "no cover point listed in $plan"
points_failed=0
printf '%-34s %10s\n' "cover point" "hits"
for name in "${planned[@]}"; do
  hits=$(awk -v name="$name" '$1 == name { print $2 }' "$out/cover_points.txt")
  if [ -z "$hits" ]; then
    printf '%-34s %10s  FAIL not in the data\n' "$name" "-"
    points_failed=$((points_failed + 1))
  elif [ "$hits" -eq 0 ]; then
    printf '%-34s %10d  FAIL never hit\n' "$name" 0
    points_failed=$((points_failed + 1))
  else
    printf '%-34s %10d\n' "$name" "$hits"
  fi
done
declare -A listed
for name in "${planned[@]}"; do listed[$name]=1; done
while read -r name _; do
  [ -n "${listed[$name]:-}" ] || echo "note: $name is in the data but not in $plan"
done <"$out/cover_points.txt"
echo "cover points: $((${#planned[@]} - points_failed)) hit, $points_failed not hit"

[ "$figures_rc" -eq 0 ] && [ "$points_failed" -eq 0 ]
