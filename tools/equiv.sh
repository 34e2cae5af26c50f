#!/bin/bash
# Equivalence of one module against an earlier commit
#
# Usage: tools/equiv.sh UNIT REF OUT
# Environment: EQ_CELL_LIBS, EQ_MACRO_LIBS, EQ_MACRO_NAMES, EQ_DONT_USE, EQ_SDC, EQ_LISTS,
# EQ_BOXES (modules kept as black boxes on both sides), EQ_PARAMS (name=value,..),
# EQ_THREADS, EQ_BUDGET (seconds), EQ_MODE (the mode of the job, replace by default),
# EQ_RESET (an input held at its active level, as NAME=0, to compare from reset only),
# EQ_REVERSE=1 for the other direction.
#
# gatesyn ref writes the module of commit REF as the golden design, gatesyn
# synthesizes the module of the work tree as the candidate, and eqcheck proves
# the two equal. EQ_REVERSE=1 swaps the two sides, so that a second run makes
# the proof of mode replace hold both ways. Only exit 0 of eqcheck passes.

set -uo pipefail
unit=$1
ref=$2
out=$3
root=$(pwd -P)
mkdir -p "$out"
out=$(cd "$out" && pwd -P)
sdc=$(cd "$(dirname "$EQ_SDC")" && pwd -P)/$(basename "$EQ_SDC")
threads=${EQ_THREADS:-4}
budget=${EQ_BUDGET:-1800}

step() {
  echo "equiv: $unit: $*"
}

fail() {
  step "$1"
  echo "FAILED $1" >> "$out/status.txt"
  exit 1
}

# Run a step under time and record its wall time and peak memory
timed() {
  local name=$1
  shift
  /usr/bin/time -f "$name %e s %M KB" -a -o "$out/times.txt" "$@"
}

: > "$out/times.txt"
: > "$out/status.txt"
echo "unit $unit" >> "$out/status.txt"
echo "reference $ref $(git rev-parse --short "$ref" 2>/dev/null)" >> "$out/status.txt"
golden_dir=$out/old
candidate_dir=$root
golden_name=$ref
candidate_name="the work tree"
if [ "${EQ_REVERSE:-}" = 1 ]; then
  golden_dir=$root
  candidate_dir=$out/old
  golden_name="the work tree"
  candidate_name=$ref
  echo "direction reverse" >> "$out/status.txt"
fi
if [ -n "${EQ_RESET:-}" ]; then
  echo "reset $EQ_RESET" >> "$out/status.txt"
fi

list_words=()
for list in $EQ_LISTS; do
  list_words+=(-f "$list")
done
lib_words=()
for lib in $EQ_CELL_LIBS; do
  lib_words+=(--lib "$lib")
done
macro_lib_words=()
for lib in $EQ_MACRO_LIBS; do
  macro_lib_words+=(--lib "$lib")
done
# Boxes with parameters are named by their values on both sides
box_words=()
for module in $EQ_MACRO_NAMES ${EQ_BOXES:-}; do
  box_words+=(--blackbox "$module")
done
if [ -n "${EQ_BOXES:-}" ]; then
  box_words+=(--boxes-by-parameters)
fi
dont_use_words=()
for pattern in $EQ_DONT_USE; do
  dont_use_words+=(--dont-use "$pattern")
done
param_words=()
params=${EQ_PARAMS:-}
for pair in ${params//,/ }; do
  param_words+=(-G "$pair")
done

# Take the sources of the reference commit
step "sources of $ref"
rm -rf "$out/old"
mkdir -p "$out/old"
git archive "$ref" rtl | tar -x -C "$out/old" || fail "the sources of $ref were not taken"

eq=$out/eq
rm -rf "$eq"
mkdir -p "$eq/in"

# Write the golden design from the reference sources
step "golden design of $golden_name${EQ_BOXES:+, boxes $EQ_BOXES}"
(cd "$golden_dir" && timed reference gatesyn ref --top "$unit" "${lib_words[@]}" "${box_words[@]}" \
  -o "$eq/in/ref.v" --findings "$eq/in/findings.txt" "${param_words[@]}" "${list_words[@]}") \
  > "$out/ref.log" 2>&1 || { tail -n 20 "$out/ref.log"; fail "the golden design was not written"; }
if grep -Eq "^(z|latch|stop) " "$eq/in/findings.txt"; then
  grep -E "^(z|latch|stop) " "$eq/in/findings.txt" | head
  fail "the golden design has findings that the job does not handle"
fi

# Let an x of the golden design take any value, where it has one
golden_x=free
x_findings=$(grep -cE "^(x|undriven|full_case|parallel_case) " "$eq/in/findings.txt")
if [ "$x_findings" -gt 0 ]; then
  golden_x=dont_care
  grep -E "^(x|undriven|full_case|parallel_case) " "$eq/in/findings.txt" | head -n 5 \
    | sed "s/^/equiv: $unit: golden finding: /"
fi
echo "golden x findings $x_findings" >> "$out/status.txt"

# Synthesize the candidate module with its inner stages, which guide the proof.
# No run record is kept, because constraints on ports that a submodule lacks
# (rst_n) would end the run without a verdict. The proof judges the netlist.
step "candidate netlist of $candidate_name"
(cd "$candidate_dir" && timed synthesis gatesyn --top "$unit" "${lib_words[@]}" \
  "${macro_lib_words[@]}" "${box_words[@]}" "${dont_use_words[@]}" --sdc "$sdc" \
  --same-polarity --threads "$threads" --stages "$eq/in/stages" -o "$eq/in/net.v" \
  "${param_words[@]}" "${list_words[@]}") > "$out/synth.log" 2>&1 \
  || { tail -n 20 "$out/synth.log"; fail "the candidate was not synthesized"; }
[ -s "$eq/in/net.v" ] || fail "the candidate netlist is missing"
python3 tools/stage_boxes.py "$eq/in/ref.v.boxes" "$eq/in/stages" | sed "s/^/equiv: $unit: /" \
  || fail "the stages were not given the black boxes"

# Prove the candidate equal to the golden design
step "proof, budget $budget s"
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$unit'"
  echo "verilog_design2_top: '$unit'"
  echo "liberty_files: [$(printf "'%s', " $EQ_CELL_LIBS | sed 's/, $//')]"
  echo "mode: ${EQ_MODE:-replace}"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "hints: ['in/stages']"
  echo "budget_wall_s: $budget"
  if [ -n "${EQ_RESET:-}" ]; then
    echo "reset: {${EQ_RESET%%=*}: ${EQ_RESET#*=}}"
    echo "reset_cycles: 1"
  fi
} > "$eq/job.yaml"
start=$(date +%s)
(cd "$eq" && timed equivalence eqcheck --config job.yaml) > "$eq/eqcheck.log" 2>&1
status=$?
seconds=$(( $(date +%s) - start ))
echo "equivalence exit $status $seconds s" >> "$out/status.txt"
grep -h "ladder left out\|ladder has passed" "$eq/eqcheck.log" | sort -u | cut -c1-160 | sed "s/^/equiv: $unit: /"
grep -h "Verdict" "$eq/eqcheck.log" | sed "s/^.*Verdict/equiv: $unit: verdict/" | cut -c1-160
step "eqcheck exit $status after $seconds s"
[ "$status" -eq 0 ] || fail "$candidate_name not proved equal to $golden_name (exit $status)"
echo "COMPLETED" >> "$out/status.txt"
step "$candidate_name proved equal to $golden_name"
