#!/usr/bin/env bash
# ============================================================================
# synth.sh : gatesyn synthesis and timing summary
# ============================================================================
set -uo pipefail

if [ $# -ne 4 ]; then
  echo "usage: synth.sh TOP FLIST SDC OUT" >&2
  exit 2
fi
top=$1
flist=$2
sdc=$3
out=$4
here=$(cd "$(dirname "$0")" && pwd)

for name in SYN_LIBS SYN_TECH_LEF SYN_CELL_LEF SYN_DONT_USE SYN_TIE_HI SYN_TIE_LO SYN_THREADS; do
  if [ -z "${!name:-}" ]; then
    echo "synth: FAIL, $name is not set" >&2
    exit 1
  fi
done
for file in $SYN_LIBS "$SYN_TECH_LEF" "$SYN_CELL_LEF" "$flist" "$sdc"; do
  if [ ! -f "$file" ]; then
    echo "synth: FAIL, $file is missing" >&2
    exit 1
  fi
done

rm -rf "$out"
mkdir -p "$out/reports"
log=$out/synth.log

# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
TMPDIR=/tmp gatesyn "$here/synth.tcl" "$top" "$flist" "$sdc" "$out" >"$log" 2>&1
status=$?
if [ "$status" -ne 0 ]; then
  tail -n 20 "$log" >&2
  echo "synth: FAIL, synthesis exit $status, log $log" >&2
  exit 1
fi

# ----------------------------------------------------------------------------
# Report sections
# ----------------------------------------------------------------------------
# Every section named below must be present and must parse. A missing or
# empty one fails the target rather than reading as zero.
awk -v dir="$out/reports" '
  /^@@ section / { name = $3; for (i = 4; i <= NF; i++) name = name "_" $i; next }
  name != "" && name != "end" { print > (dir "/" name ".rpt") }
' "$log"

fail=0
missing() {
  echo "synth: FAIL, $1" >&2
  fail=1
}

clocks=${SYN_CLOCKS:-clk tck}
sections="results cells endpoints_all clocks estimate"
for clock in $clocks; do
  sections="$sections endpoints_$clock path_$clock"
done
for section in $sections; do
  [ -s "$out/reports/$section.rpt" ] || missing "report section $section is missing"
done
[ -s "$out/$top.v" ] || missing "no netlist was written"
[ "$fail" -eq 0 ] || exit 1

field() {
  awk -v key="$1" '$0 ~ "^" key " " { print $NF; exit }' "$out/reports/results.rpt"
}
cells=$(field cells)
registers=$(field registers)
area=$(field area)

echo "synth: cells $cells"
echo "synth: registers $registers"
echo "synth: area $area"

for value in "$cells" "$registers" "$area"; do
  [[ "$value" =~ ^[0-9]+(\.[0-9]+)?$ ]] || missing "results section does not parse"
done

# Endpoint lines read "Endpoint E, slack S, from F"
endpoints() {
  sed -n 's/^Endpoint \([^,]*\), slack \([-0-9.e+]*\), from \(.*\)$/\2 \1 \3/p' "$1"
}
timing_met=1
for clock in $clocks; do
  worst=$(endpoints "$out/reports/endpoints_$clock.rpt" | head -n 1)
  slack=${worst%% *}
  if ! [[ "$slack" =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
    missing "no timed endpoint for $clock"
    continue
  fi
  echo "synth: slack $clock $slack"
  if awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
    timing_met=0
  fi
done

# ----------------------------------------------------------------------------
# Estimate with layout wires, clock tree and port buffers
# ----------------------------------------------------------------------------
# The FLOW-040 note gives the slack of the clock that is tightest for its
# period, and names every other clock that the estimate's wires miss. Its
# paths in the estimate section give that slack to the picosecond, counted
# against the aim, so the aim's unused share is added back. A clock that the
# note neither times nor names has met the estimate, but gets no figure.
note=$(grep -F '[FLOW-040]' "$log")
estimate_met=1
named_clock=""
named_slack=""
missed=""
note_re='the clock of ([0-9.]+) ns is (met with|missed by) ([0-9.]+) ns( to spare)?(, at ([A-Za-z0-9_]+))?((, [A-Za-z0-9_]+ by [0-9.]+ ns)*), by an estimate of the layout'
if [ "$(printf '%s\n' "$note" | grep -c .)" -ne 1 ]; then
  missing "the estimate note FLOW-040 is missing or repeated"
elif ! [[ "$note" =~ $note_re ]]; then
  missing "the estimate note FLOW-040 does not parse"
else
  note_period=${BASH_REMATCH[1]}
  note_slack=${BASH_REMATCH[3]}
  [ "${BASH_REMATCH[2]}" = "missed by" ] && note_slack=-$note_slack
  named_clock=${BASH_REMATCH[6]}
  missed=$(printf '%s\n' "${BASH_REMATCH[7]}" | grep -oE '[A-Za-z0-9_]+ by [0-9.]+' | sed 's/ by / -/')
  if [ -z "$named_clock" ]; then
    named_clock=$(awk -v p="$note_period" '$1 == "clock" && $3 - p < 0.01 && p - $3 < 0.01 { print $2 }' \
      "$out/reports/clocks.rpt")
  fi
  if [ "$(printf '%s\n' "$named_clock" | grep -c .)" -ne 1 ]; then
    missing "the estimate note names no single clock of ${note_period} ns"
    named_clock=""
  fi
  unused=$(sed -n 's/^Module [^:]*: period [0-9.]*, of which the aim leaves \([0-9.]*\) unused$/\1/p' \
    "$out/reports/estimate.rpt" | head -n 1)
  worst_path=$(sed -n 's/^Path from .*, slack \(-\?[0-9.]*\)$/\1/p' "$out/reports/estimate.rpt" | sort -g | head -n 1)
  if ! [[ "$unused" =~ ^[0-9.]+$ && "$worst_path" =~ ^-?[0-9.]+$ ]]; then
    missing "the estimate section does not parse"
  else
    named_slack=$(awk -v n="$note_slack" -v w="$worst_path" -v u="$unused" \
      'BEGIN { s = w + u; if (n < s) s = n; printf "%.3f", s }')
  fi
fi

for clock in $clocks; do
  if [ "$clock" = "$named_clock" ] && [ -n "$named_slack" ]; then
    figure=$named_slack
  else
    figure=$(printf '%s\n' "$missed" | awk -v c="$clock" '$1 == c { print $2; exit }')
    [ -n "$figure" ] || figure=met
  fi
  echo "synth: estimate $clock $figure"
  if [ "$figure" != met ] && awk -v s="$figure" 'BEGIN { exit !(s < 0) }'; then
    estimate_met=0
  fi
done
for clock in $(printf '%s\n' "$missed" | awk '{ print $1 }'); do
  case " $clocks " in
    *" $clock "*) ;;
    *) echo "synth: estimate $clock missed, not a reported clock" >&2; estimate_met=0 ;;
  esac
done

endpoints "$out/reports/endpoints_all.rpt" | head -n 10 | while read -r slack end start; do
  echo "synth: path slack $slack to $end from $start"
done

# Notes and warnings that change what the figures mean
sdc_warnings=$(grep -c 'SDC-002' "$log")
relaxed=$(grep -c 'FLOW-042' "$log")
echo "synth: constraint warnings $sdc_warnings"
echo "synth: clock relaxed notes $relaxed"
if [ "$sdc_warnings" -ne 0 ]; then
  grep 'SDC-002' "$log" | head -n 10 >&2
  missing "$sdc_warnings constraints failed or matched nothing"
fi

[ "$fail" -eq 0 ] || exit 1
if [ "$timing_met" -ne 1 ]; then
  echo "synth: FAIL, negative setup slack, reports in $out/reports"
  exit 1
fi

# A layout row times its routed netlist itself, so there the estimate is only
# printed.
if [ "$estimate_met" -ne 1 ] && [ "${SYN_ESTIMATE:-check}" != report ]; then
  echo "synth: FAIL, negative setup slack by the estimate, reports in $out/reports"
  exit 1
fi
echo "synth: PASS, reports in $out/reports"
