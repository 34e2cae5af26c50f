#!/bin/bash
# Verilator launcher of the hierarchical build

set -euo pipefail

# Pass the verilation of the top straight through
if [ "$#" -ne 2 ] || [ "$1" != "-f" ] || ! grep -q -- "--hierarchical-child" "$2"; then
  # Touch the top's makefile first. When the sources were touched but not changed, Verilator
  # skips the top and leaves its makefile older than the new block wrapper, and the build that
  # it starts then calls this launcher again, without end.
  if [ "$#" -eq 2 ] && [ "$1" = "-f" ]; then
    directory=$(sed -n 's/^-Mdir \([^ ]*\) *$/\1/p' "$2")
    prefix=$(sed -n 's/^--prefix \([^ ]*\) *$/\1/p' "$2")
    if [ -n "$directory" ] && [ -n "$prefix" ] && [ -f "$directory/$prefix.mk" ]; then
      touch "$directory/$prefix.mk"
    fi
  fi
  exec verilator "$@"
fi

# Verilate a block without the testbench files. Verilator keeps the classes of the testbench
# package in every block's verilation, and refuses a block with --timing when they hold delays.
arguments="$2"
block="${arguments%.f}_block.f"
done_mark="${arguments%.f}_block.done"

# Verilate each block once. The generated makefile names two targets in one rule, so that
# make -j starts the same verilation twice, and the second waits here and reuses the first.
started="${arguments%.f}_block.start.$$"
touch "$started"
exec 9>"${arguments%.f}_block.lock"
flock 9
if [ -f "$done_mark" ] && [ "$done_mark" -nt "$started" ]; then
  rm -f "$started"
  echo "hier_verilator: $(basename "$arguments") already verilated"
  exit 0
fi

grep -v -E '^"?dv/tb/' "$arguments" >"$block"
removed=$(($(wc -l <"$arguments") - $(wc -l <"$block")))
test "$removed" -gt 0 || { echo "hier_verilator: no testbench file found in $arguments" >&2; exit 1; }
rm -f "$started"
echo "hier_verilator: $(basename "$arguments"), $removed testbench files left out"
rm -f "$done_mark"
verilator -f "$block"

# Keep each block's model alive after its final process. The generated wrapper deletes the
# model there, and the main program writes the coverage file afterwards, through the counters
# of the deleted model, which crashed the run.
directory=$(sed -n 's/^-Mdir \([^ ]*\) *$/\1/p' "$arguments")
library=$(sed -n 's/^ *--lib-create \([^ ]*\) *$/\1/p' "$arguments")
wrapper="$directory/$library.cpp"
kept="model kept until exit, see dv\/verilator\/hier_verilator.sh"
sed -i "s/^\( *\)delete handlep__V;\$/\1\/\/ $kept/" "$wrapper"
if grep -q 'delete handlep__V' "$wrapper" || ! grep -q 'model kept until exit' "$wrapper"; then
  echo "hier_verilator: the model delete of $wrapper was not found in its expected form" >&2
  exit 1
fi
echo "hier_verilator: $library model kept until exit"
touch "$done_mark"
