#!/bin/bash
# Layout of one unit
#
# Usage: tools/pnr.sh UNIT PARAMS OUT
# Environment: PNR_CELL_LIBS, PNR_MACRO_LIBS, PNR_MACRO_NAMES, PNR_MACRO_LEFS, PNR_DONT_USE, PNR_SDC,
# PNR_LISTS, PNR_CONFIG, PNR_FLOW_HOME, PNR_CORES, PNR_UTILIZATION, PNR_EQ_BUDGET, and
# PNR_STOP=synthesis to stop after synthesis, PNR_FROM=equivalence to check an earlier
# layout again.

set -uo pipefail
unit=$1
params=$2
out=$3
root=$(pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd)
times=$out/times.txt
from=${PNR_FROM:-synthesis}

step() {
  echo "pnr: $unit: $*"
}

# Run a step under time and record its wall time and peak memory
timed() {
  local name=$1
  shift
  /usr/bin/time -f "$name %e s %M KB" -a -o "$times" "$@"
}

fail() {
  step "$1"
  echo "FAILED $1" >> "$out/status.txt"
  exit 1
}

# Synthesis, floorplan, place and route
run_layout() {
  # Synthesize with the inner stages kept for the equivalence check
  step "synthesis${params:+ with $params}"
  rm -rf "$out/syn"
  mkdir -p "$out/syn"
  timed synthesis gatesyn --run-record "$out/syn/run.json" --top "$unit" "${lib_words[@]}" \
    "${dont_use_words[@]}" --sdc "$PNR_SDC" --same-polarity --threads "$PNR_CORES" \
    --stages "$out/syn/stages" -o "$out/syn/netlist.v" "${param_words[@]}" "${list_words[@]}" \
    > "$out/syn/synth.log" 2>&1 || { tail -n 20 "$out/syn/synth.log"; fail "synthesis did not complete"; }
  grep -h "FLOW-040" "$out/syn/synth.log" | sed "s/^/pnr: $unit: /"
  if [ "${PNR_STOP:-}" = synthesis ]; then
    echo "COMPLETED synthesis" >> "$out/status.txt"
    exit 0
  fi

  # Size the die from the cell area and the port count
  step "floorplan"
  area_words=$(python3 syn/layout/floorplan.py "$out/syn/netlist.v" "$unit" \
    $(printf -- "--lib %s " $PNR_CELL_LIBS $PNR_MACRO_LIBS) \
    $(printf -- "--lef %s " $PNR_MACRO_LEFS) \
    --utilization "$PNR_UTILIZATION") || fail "floorplan could not be sized"
  eval "area=($area_words)"

  # Place and route from the netlist, with the stock flow's own steps after synthesis.
  # The virtual clock of the ports follows the clock tree from the floorplan on, until
  # the layout checks take it over.
  step "place and route, $PNR_CORES cores"
  rm -rf "$flow"
  mkdir -p "$results"
  cp "$out/syn/netlist.v" "$results/1_2_yosys.v"
  cp "$PNR_SDC" "$results/1_2_yosys.sdc"
  (cd "$flow" && timed layout make -f "$PNR_FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/$PNR_CONFIG" WORK_HOME="$flow" FLOW_HOME="$PNR_FLOW_HOME" \
    DESIGN_NAME="$unit" DESIGN_NICKNAME="$tag" \
    SYNTH_NETLIST_FILES="$results/1_2_yosys.v" OPENROAD_EXE="$(command -v laypnr)" \
    NUM_CORES="$PNR_CORES" PRE_FLOORPLAN_TCL="$root/tools/pnr_align.tcl" \
    PRE_LAYOUT_CHECKS_TCL="$root/tools/pnr_checks.tcl" "${area[@]}" \
    -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" \
    "$logs/6_report.log" "$results/6_final.v") > "$out/flow.log" 2>&1 \
    || { tail -n 20 "$out/flow.log"; fail "place and route did not complete"; }

}

lib_words=()
for lib in $PNR_CELL_LIBS $PNR_MACRO_LIBS; do
  lib_words+=(--lib "$lib")
done
list_words=()
for list in $PNR_LISTS; do
  list_words+=(-f "$list")
done
param_words=()
for pair in ${params//,/ }; do
  param_words+=(-G "$pair")
done
dont_use_words=()
for pattern in $PNR_DONT_USE; do
  dont_use_words+=(--dont-use "$pattern")
done

tag=$(basename "$out")
flow=$out/flow
results=$flow/results/asap7/$tag/base
logs=$flow/logs/asap7/$tag/base
if [ "$from" = equivalence ]; then
  [ -f "$results/6_final.v" ] || fail "no routed netlist to check"
  # Drop the earlier check's record, with the exit or signal line that time wrote above it
  sed -i -e '/^Command /{N;/\nequivalence /d;}' -e '/^equivalence /d' "$times"
  sed -i '/^equivalence \|^reference \|^COMPLETED\|^FAILED/d' "$out/status.txt"
else
  : > "$times"
  : > "$out/status.txt"
  run_layout
fi

# Write the reference of the unit and prove the routed netlist equal to it
step "equivalence of the routed netlist"
eq=$out/eq
rm -rf "$eq"
mkdir -p "$eq/in"
ref_params=()
for pair in ${params//,/ }; do
  ref_params+=(-G "$pair")
done
gatesyn ref --top "$unit" $(printf -- "--lib %s " $PNR_CELL_LIBS) \
  $(printf -- "--blackbox %s " $PNR_MACRO_NAMES) -o "$eq/in/ref.v" \
  --findings "$eq/in/findings.txt" "${ref_params[@]}" "${list_words[@]}" > "$eq/ref.log" 2>&1 \
  || { tail -n 20 "$eq/ref.log"; fail "the reference was not written"; }
if grep -Eq "^(z|latch|stop) " "$eq/in/findings.txt"; then
  grep -E "^(z|latch|stop) " "$eq/in/findings.txt" | head
  fail "the reference has findings that the job does not handle"
fi

# Let an x of the RTL take any value, where the RTL has one
golden_x=free
x_findings=$(grep -cE "^(x|undriven|full_case|parallel_case) " "$eq/in/findings.txt")
if [ "$x_findings" -gt 0 ]; then
  golden_x=dont_care
  grep -E "^(x|undriven|full_case|parallel_case) " "$eq/in/findings.txt" | head -n 5 \
    | sed "s/^/pnr: $unit: reference finding: /"
fi
echo "reference x findings $x_findings" >> "$out/status.txt"
cp "$results/6_final.v" "$eq/in/net.v"
cp -r "$out/syn/stages" "$eq/in/stages"
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$unit'"
  echo "verilog_design2_top: '$unit'"
  echo "liberty_files: [$(printf "'%s', " $PNR_CELL_LIBS | sed 's/, $//')]"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "hints: ['in/stages']"
  echo "budget_wall_s: $PNR_EQ_BUDGET"
} > "$eq/job.yaml"
(cd "$eq" && timed equivalence eqcheck --config job.yaml) > "$eq/eqcheck.log" 2>&1
eq_status=$?
echo "equivalence exit $eq_status" >> "$out/status.txt"
grep -h "Verdict" "$eq/eqcheck.log" | sed "s/^.*Verdict/pnr: $unit: verdict/" | cut -c1-160
[ "$eq_status" -eq 0 ] || fail "the routed netlist was not proved equal to the RTL (exit $eq_status)"
echo "COMPLETED" >> "$out/status.txt"
step "done"
