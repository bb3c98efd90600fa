#!/usr/bin/env bash
# ============================================================================
# gl_sim.sh : Poppy run of the synthesized netlist from X
# ============================================================================
set -uo pipefail

if [ $# -lt 4 ]; then
  echo "usage: gl_sim.sh NETLIST OUT TEST SEED [PLUSARGS...]" >&2
  exit 2
fi
netlist=$1
out=$2
test=$3
seed=$4
shift 4
cells=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog

for file in "$netlist" "$cells/sg13g2_stdcell.v" dv/tb/tb.f dv/gl/sm_gl_check.sv; do
  if [ ! -f "$file" ]; then
    echo "gl-sim: FAIL, $file is missing" >&2
    exit 1
  fi
done
mkdir -p "$out"

# ----------------------------------------------------------------------------
# File list
# ----------------------------------------------------------------------------
# The top-level testbench list without the RTL and the bound checkers, which
# look inside RTL modules, and with the netlist and the kit's cell models.
# GL_DEFINES names the macros of the build, such as the four-slot table.
flist=$out/gl.f
{
  for define in ${GL_DEFINES:-}; do
    echo "+define+$define"
  done
  echo "+incdir+rtl/include"
  echo "-v $cells/sg13g2_udp.v"
  echo "-v $cells/sg13g2_stdcell.v"
  echo "$netlist"
  grep -v -e '^-f rtl/' -e '^dv/checkers/' dv/tb/tb.f
  echo "dv/gl/sm_gl_check.sv"
} >"$flist"

# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
log=$out/$test.$seed.log
start=$(date +%s)
poppy sim -f "$flist" --top tb --seed "$seed" -nospecify --threads "${GL_THREADS:-1}" \
  --timescale 1ns/1ps "+TEST=$test" +QUIET "$@" >"$log" 2>&1
status=$?
echo "gl-sim: run time $(( $(date +%s) - start )) s, log $log"

grep -h '^gl check:' "$log" | head -n 10
fail=0
if [ $status -ne 0 ]; then
  tail -n 20 "$log" >&2
  echo "gl-sim: FAIL, simulator exit $status" >&2
  fail=1
fi
grep -q "^TEST $test PASSED" "$log" || { echo "gl-sim: FAIL, no pass line for $test" >&2; fail=1; }
grep -q '^gl check: 0 unknown control outputs' "$log" \
  || { echo "gl-sim: FAIL, control outputs unknown after reset or no check line" >&2; fail=1; }
[ $fail -eq 0 ] || exit 1
echo "gl-sim: PASS, $test on the netlist from X"
