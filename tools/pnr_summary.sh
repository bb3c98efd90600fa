#!/usr/bin/env bash
# ============================================================================
# pnr_summary.sh : table of the unit layout figures
# ============================================================================
set -uo pipefail

if [ $# -lt 2 ]; then
  echo "usage: pnr_summary.sh DIR UNIT.." >&2
  exit 2
fi
dir=$1
shift

fail=0
printf '%-11s %7s %11s %4s %9s %9s %9s %9s %6s %6s %s\n' \
  unit cells area drc setup_slow hold_slow setup_fast hold_fast eq time result
for unit in "$@"; do
  figures=$dir/$unit/figures.txt
  status=$(cat "$dir/$unit/status" 2>/dev/null || echo missing)
  if [ "$status" != pass ]; then
    fail=1
  fi
  if [ ! -f "$figures" ]; then
    printf '%-11s %s\n' "$unit" "no figures, status $status"
    continue
  fi
  # The worst slack over the unit's clocks at each corner and check
  worst() {
    awk -v c="$1" -v k="$2" '$1 == "slack" && $2 == c && $4 == k {
      if (w == "" || $5 < w) { w = $5; n = $3 }
    } END { if (w == "") print "none"; else printf "%.3f:%s\n", w, n }' "$figures"
  }
  field() { awk -v k="$1" '$1 == k { print $2; exit }' "$figures"; }
  time_total=$(awk '$1 == "time" { t += $3 } END { print t }' "$figures")
  printf '%-11s %7s %11s %4s %9s %9s %9s %9s %6s %6s %s\n' \
    "$unit" "$(field cells)" "$(field area)" "$(field drc)" \
    "$(worst slow setup)" "$(worst slow hold)" "$(worst fast setup)" "$(worst fast hold)" \
    "$(awk '$1 == "equivalence" { print ($2 == 0 ? "pass" : "exit" $2) }' "$figures")" \
    "$time_total" "$status"
done

if [ "$fail" -ne 0 ]; then
  echo "pnr: FAIL, a unit did not pass"
  exit 1
fi
echo "pnr: PASS, every one of $# units"
