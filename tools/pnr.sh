#!/usr/bin/env bash
# ============================================================================
# pnr.sh : gatesyn, laypnr and eqcheck run of one unit
# ============================================================================
set -uo pipefail

if [ $# -ne 8 ]; then
  echo "usage: pnr.sh UNIT TOP 'PARAMS' 'CLOCKS' 'ASYNC_PORTS' 'DEFINES' SDC OUT" >&2
  exit 2
fi
unit=$1
top=$2
params=$3
clocks=$4
export PNR_ASYNC_PORTS=$5
defines=$6
out=$(mkdir -p "$8" && cd "$8" && pwd)
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/.." && pwd)
config=$root/syn/pnr/config.mk
sdc=$root/$7
cores=${NUM_CORES:-4}
start=$(date +%s)

fail=0
missing() {
  echo "pnr $unit: FAIL, $1" >&2
  fail=1
}

for tool in gatesyn laypnr eqcheck yosys klayout; do
  command -v $tool >/dev/null 2>&1 || { echo "pnr $unit: FAIL, $tool is not installed" >&2; exit 1; }
done
if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "pnr $unit: FAIL, FLOW_HOME does not hold the OpenROAD flow" >&2
  exit 1
fi

# ----------------------------------------------------------------------------
# Synthesis, with the equivalence reference and stage hints
# ----------------------------------------------------------------------------
# PNR_FROM=check reuses the synthesis and layout of an earlier run and only
# repeats the checks.
cd "$root"
if [ "${PNR_FROM:-synth}" != check ]; then
  rm -rf "$out"
  mkdir -p "$out/eq/ref"
  PNR_UNIT=$unit SYN_PARAMS=$params SYN_DEFINES=$defines SYN_CLOCKS=$clocks SYN_THREADS=$cores SYN_ESTIMATE=report \
    SYN_REFERENCE=$out/eq/ref/ref.v SYN_STAGES=$out/eq/stages \
    "$here/synth.sh" "$top" rtl/sm_top.f "$sdc" "$out/synth" >"$out/synth.txt" 2>&1
  status=$?
  sed "s/^synth:/pnr $unit: synth/" "$out/synth.txt"
  if [ $status -ne 0 ]; then
    echo "fail" >"$out/status"
    echo "pnr $unit: FAIL, synthesis" >&2
    exit 1
  fi
  synth_end=$(date +%s)
  echo "synth $((synth_end - start))" >"$out/times.txt"

  # ----------------------------------------------------------------------------
  # Layout
  # ----------------------------------------------------------------------------
  # One make call runs every stage; the netlist enters in place of synthesis.
  flow_log=$out/flow.log
  make -C "$out" -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$config" PNR_UNIT="$unit" \
    SYNTH_NETLIST_FILES="$out/synth/$top.v" \
    WORK_HOME="$out/flow" FLOW_VARIANT=base \
    OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$cores" \
    finish >"$flow_log" 2>&1
  status=$?
  layout_end=$(date +%s)
  if [ $status -ne 0 ]; then
    tail -n 30 "$flow_log" >&2
    echo "fail" >"$out/status"
    echo "pnr $unit: FAIL, layout flow exit $status, log $flow_log" >&2
    exit 1
  fi
  echo "layout $((layout_end - synth_end))" >>"$out/times.txt"
fi
if [ ! -f "$out/times.txt" ]; then
  echo "pnr $unit: FAIL, no earlier run in $out" >&2
  exit 1
fi
synth_time=$(awk '$1 == "synth" { print $2 }' "$out/times.txt")
layout_time=$(awk '$1 == "layout" { print $2 }' "$out/times.txt")
echo "pnr $unit: synthesis $synth_time s, layout $layout_time s"
check_start=$(date +%s)

# ----------------------------------------------------------------------------
# Timing at both corners and wiring
# ----------------------------------------------------------------------------
results=$out/flow/results/ihp-sg13g2/$unit/base
logs=$out/flow/logs/ihp-sg13g2/$unit/base
lib_dir=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib
check_log=$out/check.log
RESULTS_DIR=$results CLOCKS=$clocks \
  SLOW_LIB_FILES=$lib_dir/sg13g2_stdcell_slow_1p08V_125C.lib \
  FAST_LIB_FILES=$lib_dir/sg13g2_stdcell_fast_1p32V_m40C.lib \
  laypnr -exit "$here/pnr_check.tcl" >"$check_log" 2>&1
status=$?
if [ $status -ne 0 ] || ! grep -q '^@@ end' "$check_log"; then
  tail -n 20 "$check_log" >&2
  missing "timing check exit $status, log $check_log"
fi

figures=$out/figures.txt
: >"$figures"
metric() {
  python3 -c 'import json, sys; print(json.load(open(sys.argv[1])).get(sys.argv[2], "missing"))' "$1" "$2"
}
cells=$(metric "$logs/6_report.json" finish__design__instance__count__stdcell)
area=$(metric "$logs/6_report.json" finish__design__instance__area__stdcell)
drc=$(metric "$logs/5_2_route.json" detailedroute__route__drc_errors)
wiring=$(sed -n 's/^@@ wiring \([0-9]*\)$/\1/p' "$check_log")
for value in "$cells" "$area" "$drc" "$wiring"; do
  [[ "$value" =~ ^[0-9]+(\.[0-9]+)?$ ]] || missing "a layout figure does not parse: '$value'"
done
echo "cells $cells" >>"$figures"
echo "area $area" >>"$figures"
echo "drc $drc" >>"$figures"
echo "wiring $wiring" >>"$figures"
[ "$drc" = 0 ] || missing "$drc router DRC violations"
[ "$wiring" = 0 ] || missing "$wiring wiring faults"

for corner in slow fast; do
  for clock in $clocks; do
    for check in setup hold; do
      line=$(grep "^@@ slack $corner $clock $check " "$check_log")
      slack=$(echo "$line" | awk '{ print $6 }')
      if ! [[ "$slack" =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
        missing "no $check slack for $clock at the $corner corner"
        continue
      fi
      echo "slack $corner $clock $check $slack" >>"$figures"
      if awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
        missing "negative $check slack $slack on $clock at the $corner corner: $(echo "$line" | cut -d' ' -f7-)"
      fi
    done
  done
done
if grep -q '^@@ untimed' "$check_log"; then
  grep '^@@ untimed' "$check_log" | head -n 10 >&2
  missing "ports without a timed path"
fi
# Unused inputs, tied outputs and the asynchronous reset pins are counted,
# not listed one by one
for kind in "unused input" "constant output" "asynchronous input"; do
  count=$(grep -c "^@@ $kind " "$check_log")
  echo "$kind $count" | tr ' ' '_' | sed 's/_\([0-9]*\)$/ \1/' >>"$figures"
  if [ "$count" -gt 0 ]; then
    echo "pnr $unit: $count ports are ${kind}s, such as $(grep "^@@ $kind " "$check_log" | head -n 1 | awk '{ print $4 }')"
  fi
done
check_end=$(date +%s)

# ----------------------------------------------------------------------------
# Equivalence of the routed netlist with the RTL
# ----------------------------------------------------------------------------
# The checker refuses inputs in its working folder and paths through links,
# so the routed netlist is copied one folder down.
mkdir -p "$out/eq/net"
cp "$results/6_final.v" "$out/eq/net/$top.v"
control_rule=""
if [ "$(echo $clocks | wc -w)" -gt 1 ]; then
  control_rule="control_rule: off"
fi
clock_list=$(echo $clocks | sed "s/\([a-z_]*\)/'\1'/g; s/ /, /g")
# A row built with macros is the four-slot block, whose slot fields still
# name 16 slots. A register read of an absent slot is an unknown value in the
# RTL, so those unknowns are taken as don't-cares there.
golden_x=free
if [ -n "$defines" ]; then
  golden_x=dont_care
fi
cat >"$out/eq/job.yaml" <<JOB
input_paths:
  - ['ref/ref.v', 'ref/ref.v.boxes']
  - ['net/$top.v', 'ref/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: ['$lib_dir/sg13g2_stdcell_slow_1p08V_125C.lib']
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: [$clock_list]
$control_rule
hints: ['stages']
budget_wall_s: 3600
threads: $cores
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB
(cd "$out/eq" && eqcheck --config job.yaml >run.log 2>&1)
status=$?
verdict=$(grep -o 'Verdict: .*' "$out/eq/run.log" | tail -n 1)
echo "equivalence $status $verdict" >>"$figures"
if [ $status -ne 0 ]; then
  tail -n 10 "$out/eq/run.log" >&2
  missing "equivalence exit $status, log $out/eq/run.log"
fi
end=$(date +%s)

echo "time synth $synth_time" >>"$figures"
echo "time layout $layout_time" >>"$figures"
echo "time check $((check_end - check_start))" >>"$figures"
echo "time equivalence $((end - check_end))" >>"$figures"
sed "s/^/pnr $unit: /" "$figures"

if [ "$fail" -ne 0 ]; then
  echo "fail" >"$out/status"
  echo "pnr $unit: FAIL"
  exit 1
fi
echo "pass" >"$out/status"
echo "pnr $unit: PASS"
