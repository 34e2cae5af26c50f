#!/bin/bash
# Gate-level runs of one unit's synthesized netlist
#
# Usage: tools/gls.sh UNIT NETLIST OUT
# The top-level case runs with the netlist in place of the unit's RTL, and the
# netlist alone is started from X and reset. Environment: GLS_CASE, GLS_CASE_DIR, GLS_LIST,
# GLS_MACRO_MODELS, GLS_CELL_MODELS, GLS_CHECKERS, GLS_TB_LIST, GLS_SEED,
# GLS_THREADS, and GLS_TOP=0 for the start from X alone.

set -uo pipefail
unit=$1
netlist=$2
out=$3
mkdir -p "$out"
status_file=$out/status.txt
: > "$status_file"

step() {
  echo "gls: $unit: $*"
}

fail() {
  step "$1"
  echo "FAILED $1" >> "$status_file"
  exit 1
}

# Name a simulator stop that is no result of the check: poppy's own out of
# memory error, a SIGKILL (exit 137), which is what the kernel's out-of-memory
# killer sends, or another signal. A restart note that mentions memory is no
# stop, because poppy goes on with less memory per step.
simulator_stop() {
  local log=$1 status=$2 limit
  limit=$(ulimit -v)
  [ "$limit" = unlimited ] && limit="no address-space limit" || limit="address-space limit $limit kB"
  if grep -q "^poppy: error: .*out of memory" "$log"; then
    echo "the simulator ran out of memory ($limit, exit $status)"
  elif [ "$status" -eq 137 ]; then
    echo "the simulator was killed by SIGKILL, as for lack of memory ($limit, exit 137)"
  elif [ "$status" -gt 128 ]; then
    echo "the simulator ended on signal $((status - 128)) ($limit, exit $status)"
  else
    return 1
  fi
}

[ -f "$netlist" ] || fail "no netlist $netlist"
cell_words=()
for model in $GLS_CELL_MODELS; do
  cell_words+=(-v "$model")
done

# Start the netlist alone from X and reset it
step "start from X"
python3 dv/gls/xstart_tb.py "$netlist" "$unit" "$out/tb_xstart.v" || fail "no X-start testbench"
start=$(date +%s.%N)
poppy sim --timescale 1ns/1ps --top tb_xstart --seed "$GLS_SEED" --threads "$GLS_THREADS" -nospecify "${cell_words[@]}" \
  -f "$GLS_MACRO_MODELS" "$netlist" "$out/tb_xstart.v" > "$out/xstart.log" 2>&1
xstart_status=$?
grep -h "^xstart:" "$out/xstart.log" | sed "s/^/gls: $unit: /"
echo "xstart exit $xstart_status" >> "$status_file"
if stop=$(simulator_stop "$out/xstart.log" "$xstart_status"); then
  case $stop in *memory*) echo "xstart out of memory" >> "$status_file" ;; esac
  fail "start from X stopped: $stop"
fi
grep -q "^xstart: PASS" "$out/xstart.log" && [ "$xstart_status" -eq 0 ] \
  || fail "control outputs not known after reset (exit $xstart_status)"

# Put the netlist in place of the unit's RTL in the build list, unless GLS_TOP is 0.
# Checkers bound to the unit are left out, because they read its inner signals.
if [ "${GLS_TOP:-1}" = 0 ]; then
  step "top-level case not run (GLS_TOP=0)"
  echo "top not run" >> "$status_file"
  exit 0
fi
step "top-level case with the netlist in place of the RTL"
if grep -qE "^\s+$unit\s+#" $(grep -E "\.s?v$" "$GLS_LIST"); then
  fail "not run: $unit is instantiated with parameters, which one netlist cannot take"
fi
source_file=$(grep -E "(^|/)$unit\.v$" "$GLS_LIST")
[ -n "$source_file" ] || fail "$unit.v is not in $GLS_LIST"
{
  grep -vxF "$source_file" "$GLS_LIST"
  echo "$netlist"
  cat "$GLS_MACRO_MODELS"
  for checker in $GLS_CHECKERS; do
    grep -qE "^bind $unit " "$checker" || echo "$checker"
  done
  cat "$GLS_TB_LIST"
} > "$out/top.f"

# Run the model on the case once for every unit, then run the case and time it
case_name=$(basename "$GLS_CASE" .json)
case_dir=$GLS_CASE_DIR/$case_name
if [ ! -f "$case_dir/summary.json" ]; then
  python3 dv/model/run_case.py "$GLS_CASE" "$case_dir" > "$out/model.log" 2>&1 \
    || { tail -n 5 "$out/model.log"; fail "the model did not run the case"; }
fi
start=$(date +%s)
poppy sim --timescale 1ns/1ps --top tb_top --seed "$GLS_SEED" --threads "$GLS_THREADS" -nospecify "${cell_words[@]}" \
  -f "$out/top.f" +case="$case_dir" +seed="$GLS_SEED" > "$out/top.log" 2>&1
top_status=$?
seconds=$(( $(date +%s) - start ))
last_cycle=$(grep -oE "ended in cycle [0-9]+" "$out/top.log" | tail -n 1 | awk '{print $4}')
echo "top exit $top_status seconds $seconds last_cycle ${last_cycle:-none}" >> "$status_file"
tail -n 3 "$out/top.log" | sed "s/^/gls: $unit: /"
if stop=$(simulator_stop "$out/top.log" "$top_status"); then
  case $stop in *memory*) echo "top out of memory" >> "$status_file" ;; esac
  fail "$case_name stopped: $stop"
fi
[ "$top_status" -eq 0 ] || fail "$case_name failed with the netlist in place (exit $top_status)"
step "$case_name passed in $seconds s, ${last_cycle:-an unknown number of} cycles"
echo "COMPLETED" >> "$status_file"
