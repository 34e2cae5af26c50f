#!/bin/bash
# Layout of one unit
#
# Usage: tools/pnr.sh UNIT PARAMS OUT
# Environment: PNR_CELL_LIBS, PNR_MACRO_LIBS, PNR_MACRO_NAMES, PNR_MACRO_LEFS, PNR_DONT_USE, PNR_SDC,
# PNR_LISTS, PNR_CONFIG, PNR_FLOW_HOME, PNR_CORES, PNR_UTILIZATION, PNR_EQ_BUDGET,
# PNR_EQ_RESET (NAME=0) with PNR_EQ_FROM_RESET (the units checked from that reset), and
# PNR_STOP=synthesis to stop after synthesis, PNR_FROM=equivalence to check an earlier
# layout again. A unit named in PNR_OWN is laid out as its own cells alone, with the
# modules of PNR_BOXES as black boxes whose pins become ports of the layout.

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
    "${dont_use_words[@]}" "${box_words[@]}" --sdc "$PNR_SDC" --same-polarity --threads "$PNR_CORES" \
    --stages "$out/syn/stages" -o "$out/syn/netlist.v" "${param_words[@]}" "${list_words[@]}" \
    > "$out/syn/synth.log" 2>&1 || { tail -n 20 "$out/syn/synth.log"; fail "synthesis did not complete"; }
  grep -h "FLOW-040" "$out/syn/synth.log" | sed "s/^/pnr: $unit: /"
  if [ "${PNR_STOP:-}" = synthesis ]; then
    echo "COMPLETED synthesis" >> "$out/status.txt"
    exit 0
  fi
  if [ -n "$boxes" ]; then
    split_boxes
  fi

  # Size the die from the cell area and the port count
  step "floorplan"
  area_words=$(python3 syn/layout/floorplan.py "$layout_netlist" "$design" \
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
  cp "$layout_netlist" "$results/1_2_yosys.v"
  cp "$PNR_SDC" "$results/1_2_yosys.sdc"
  (cd "$flow" && timed layout make -f "$PNR_FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/$PNR_CONFIG" WORK_HOME="$flow" FLOW_HOME="$PNR_FLOW_HOME" \
    DESIGN_NAME="$design" DESIGN_NICKNAME="$tag" \
    SYNTH_NETLIST_FILES="$results/1_2_yosys.v" OPENROAD_EXE="$(command -v laypnr)" \
    NUM_CORES="$PNR_CORES" PRE_FLOORPLAN_TCL="$root/tools/pnr_align.tcl" \
    PRE_LAYOUT_CHECKS_TCL="$root/tools/pnr_checks.tcl" "${area[@]}" \
    -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" \
    "$logs/6_report.log" "$results/6_final.v") > "$out/flow.log" 2>&1 \
    || { tail -n 20 "$out/flow.log"; fail "place and route did not complete"; }

}

# Take the black boxes out of the netlist and keep the own cells for the layout
split_boxes() {
  step "own cells apart from the black boxes"
  gatesyn json $(printf -- "--lib %s " $PNR_CELL_LIBS) --top "$unit" -o "$out/syn/netlist.json" \
    "$out/syn/netlist.v" > "$out/syn/json.log" 2>&1 \
    || { tail -n 20 "$out/syn/json.log"; fail "the netlist was not read"; }
  python3 syn/layout/own_logic.py "$out/syn/netlist.json" "$unit" --boxes "$boxes" \
    --module "$design" --own "$layout_netlist" --wrapper "$out/syn/wrapper.v" \
    || fail "the own cells were not split from the black boxes"
}

boxes=
design=$unit
layout_netlist=$out/syn/netlist.v
if [[ " ${PNR_OWN:-} " == *" $unit "* ]]; then
  boxes=${PNR_BOXES:?names no module for the own cells of $unit}
  design=${unit}_own
  layout_netlist=$out/syn/own.v
fi
box_words=()
for module in $boxes; do
  box_words+=(--blackbox "$module")
done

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
  $(printf -- "--blackbox %s " $PNR_MACRO_NAMES) "${box_words[@]}" -o "$eq/in/ref.v" \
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
# Put the black boxes back around the routed own cells
cat "$results/6_final.v" ${boxes:+"$out/syn/wrapper.v"} > "$eq/in/net.v"
cp -r "$out/syn/stages" "$eq/in/stages"
# Give the stage netlists the black boxes that they instantiate
python3 tools/stage_boxes.py "$eq/in/ref.v.boxes" "$eq/in/stages" | sed "s/^/pnr: $unit: /" \
  || fail "the stages were not given the black boxes"
# The own cells sit in the instance u_own of the routed side, and the reset synchronizer among
# them drives the clears of the other own registers, which eqcheck's control rule accepts only
# for registers paired with the golden's. Give the golden's own registers the routed names and
# pair every register by name.
if [ -n "$boxes" ]; then
  python3 - "$eq/in/ref.v" "$eq/in/stages/ladder.txt" <<'EOF' || fail "the own registers of the reference were not renamed"
import re
import sys

ref, ladder = sys.argv[1:3]
names = set()
for line in open(ladder):
    fields = line.rstrip("\n").split("\t")
    if line.startswith("#") or fields[0] == "stage" or len(fields) < 3:
        continue
    names.add(re.sub(r"\[\d+\]$", "", fields[0]))
text = open(ref).read()
for name in sorted(names, key=len, reverse=True):
    routed = "\\u_own." + name + " "
    if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", name):
        pattern = r"(?<![\w$\\.])" + re.escape(name) + r"(?![\w$])"
    else:
        pattern = re.escape("\\" + name + " ")
    text, count = re.subn(pattern, lambda match: routed, text)
    if count == 0:
        sys.exit(f"pnr: register {name} is not named in the reference")
    print(f"pnr: reference register {name} renamed {routed.strip()} ({count} places)")
open(ref, "w").write(text)
EOF
fi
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
  if [ -n "$boxes" ]; then
    echo "registers: paired"
    echo "polarity: either"
    echo "controls: plain"
  fi
  if [[ " ${PNR_EQ_FROM_RESET:-} " == *" $unit "* ]]; then
    echo "equivalence from reset $PNR_EQ_RESET" >> "$out/status.txt"
    echo "reset: {${PNR_EQ_RESET%%=*}: ${PNR_EQ_RESET#*=}}"
    echo "reset_cycles: 1"
  fi
  echo "budget_wall_s: $PNR_EQ_BUDGET"
} > "$eq/job.yaml"
(cd "$eq" && timed equivalence eqcheck --config job.yaml) > "$eq/eqcheck.log" 2>&1
eq_status=$?
echo "equivalence exit $eq_status" >> "$out/status.txt"
grep -h "ladder left out\|ladder has passed" "$eq/eqcheck.log" | sort -u | cut -c1-160 | sed "s/^/pnr: $unit: /"
grep -h "Verdict" "$eq/eqcheck.log" | sed "s/^.*Verdict/pnr: $unit: verdict/" | cut -c1-160
[ "$eq_status" -eq 0 ] || fail "the routed netlist was not proved equal to the RTL (exit $eq_status)"
echo "COMPLETED" >> "$out/status.txt"
step "done"
