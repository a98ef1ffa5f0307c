#!/usr/bin/env bash
# Elaborate one shipped build and fail on latches, loops, undriven or multiply driven nets
set -euo pipefail
build=$1
out=$2
mkdir -p "$out"
echo "elab: reading the $build build"
yosys -q -l "$out/elab.log" -p "
  read_slang -D SYNTHESIS -f rtl/lmg_$build.f --top lmg_tile;
  hierarchy -check -top lmg_tile;
  proc;
  flatten;
  opt_clean;
  tee -o $out/check.txt check -assert;
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr;
  tee -o $out/stat.txt stat
"
echo "elab: $build build has no latch, loop, undriven or multiply driven net"
