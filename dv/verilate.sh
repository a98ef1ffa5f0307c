#!/usr/bin/env bash
# Verilate a testbench, then compile it
# Usage: dv/verilate.sh JOBS [MAKE_VARIABLE=VALUE...] VERILATOR_ARGUMENTS...
# The Verilator arguments must name -Mdir and --top-module. JOBS of 0 means one per core.
#
# Verilator 5.052 writes the makefile of a hierarchical build with rules that list two targets
# for one Verilator run, so a parallel --build runs the same block's Verilator twice at once
# into one folder and can archive a half-written library. Without --build, Verilator verilates
# the blocks one after another, and only the compile is run in parallel here.
set -euo pipefail
jobs=$1
shift
[ "$jobs" != 0 ] || jobs=$(nproc)
make_vars=()
while [ $# -gt 0 ] && [[ $1 =~ ^[A-Z_]+= ]]; do
  make_vars+=("$1")
  shift
done

# Find the output folder and the model prefix
mdir=
top=
args=("$@")
for ((i = 0; i < ${#args[@]} - 1; i++)); do
  case ${args[i]} in
    -Mdir) mdir=${args[i + 1]} ;;
    --top-module) top=${args[i + 1]} ;;
  esac
done
if [ -z "$mdir" ] || [ -z "$top" ]; then
  echo "verilate: -Mdir and --top-module are required" >&2
  exit 2
fi

# Verilate, including every hierarchical block, and mark the end of the front end for CI
rm -f "$mdir/.verilated"
echo "verilate: $top into $mdir"
verilator --cc --main --exe --timing --verilate-jobs "$jobs" "$@"
touch "$mdir/.verilated"

# Compile the blocks and the model
if [ -f "$mdir/V${top}_hier.mk" ]; then
  make -C "$mdir" -f "V${top}_hier.mk" -j "$jobs" "${make_vars[@]}" hier_build
else
  make -C "$mdir" -f "V${top}.mk" -j "$jobs" "${make_vars[@]}"
fi
