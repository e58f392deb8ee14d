#!/usr/bin/env bash
# Usage: verilate.sh DIR TOP VERILATOR_ARGS...
# Writes the C++ of TOP to DIR/obj and compiles it to DIR/obj/VTOP. The compile is a make of
# its own started here rather than by Verilator, which would force it to one job; started from
# a recipe it shares the caller's job server, so a long build spreads over idle slots. The long
# functions of the testbench's initial block move to files of their own first, which sim.mk
# builds at -O0. Once the binary is linked, the generated C++ and its objects go: a clean run
# builds several hundred of them, which would take over ten GB, and ccache keeps the objects
# that a later build of the same sources takes again.
set -euo pipefail

dir=$1
top=$2
shift 2

verilator "$@" --top-module "$top" -Mdir "$dir/obj" -o "V$top"
python3 scripts/arrange_model.py "$dir/obj" "V$top"
make --no-print-directory -C "$dir/obj" -f "V$top.mk" -f "$PWD/scripts/sim.mk" "V$top"
find "$dir/obj" -type f ! -name "V$top" -delete
