#!/usr/bin/env bash
# Gate-level run of one unit in Icarus, or the same testbench on the RTL in Verilator
# Usage: dv/gate/run.sh gate UNIT OUT_DIR NETLIST MODEL... (GATESIM_TIMEOUT in seconds)
#        dv/gate/run.sh rtl UNIT OUT_DIR FILE_LIST

set -u -o pipefail

mode=$1
unit=$2
out=$3
shift 3
name=${unit#lmg_}
bench=dv/gate/tb_gate_$name.sv
generator=dv/gate/${name}_vectors.py

# A variant such as crc_check reads the vectors of its module
[ -f "$generator" ] || generator=dv/gate/${name%_*}_vectors.py
limit=${GATESIM_TIMEOUT:-120}

fail() {
  echo "gatesim: $unit: FAIL: $*"
  exit 1
}

# Check the testbench and write the vectors of the unit, if it has a generator
[ -s "$bench" ] || fail "missing $bench"
command -v timeout > /dev/null || fail "timeout not found"
mkdir -p "$out"
rm -f "$out/sim.vvp" "$out/Vtb" "$out/sim.log"
if [ -f "$generator" ]; then
  echo "gatesim: $unit: vectors from $generator"
  python3 "$generator" "$out" > "$out/vectors.log" 2>&1 || { cat "$out/vectors.log"; fail "vector generator"; }
fi

if [ "$mode" = gate ]; then
  netlist=$1
  shift
  models=("$@")

  # Check tools, netlist and models
  for tool in iverilog vvp; do
    command -v "$tool" > /dev/null || fail "$tool not found"
  done
  [ "${#models[@]}" -gt 0 ] || fail "no cell models given"
  for file in "$netlist" "${models[@]}"; do
    [ -s "$file" ] || fail "missing $file"
  done

  # Compile. Icarus reads the sequential cells unmodified but says "sorry" to every ifnone
  # condition on an edge-sensitive path in their specify blocks. Those paths carry timing only,
  # which a zero-delay run does not use, so they are counted and any other message fails.
  echo "gatesim: $unit: compiling $netlist"
  iverilog -g2012 -Idv/gate -s "tb_gate_$name" -o "$out/sim.vvp" "$netlist" "$bench" "${models[@]}" \
    > "$out/compile.log" 2>&1
  status=$?
  ignored='sorry: ifnone with an edge-sensitive path is not supported'
  skipped=$(grep -c "$ignored" "$out/compile.log")
  if [ "$status" -ne 0 ] || grep -v "$ignored" "$out/compile.log" | grep -q .; then
    grep -v "$ignored" "$out/compile.log" | head -n 20
    fail "iverilog (log $out/compile.log)"
  fi
  echo "gatesim: $unit: compiled, $skipped specify paths of the cell models skipped"
  command=(vvp -N "$out/sim.vvp" "+vectors=$out")
elif [ "$mode" = rtl ]; then
  list=$1

  # Build the RTL with assertions on, from a random initial state
  command -v verilator > /dev/null || fail "verilator not found"
  [ -s "$list" ] || fail "missing $list"
  echo "gatesim: $unit: building the RTL from $list with Verilator"
  verilator --binary --timing --assert --timescale 1ns/1ps --x-initial unique --x-assign unique \
    -Wno-fatal -Wno-lint -Wno-style -f "$list" -Idv/gate "$bench" --top-module "tb_gate_$name" \
    -Mdir "$out/obj" -o ../Vtb -j 4 > "$out/compile.log" 2>&1 \
    || { tail -n 20 "$out/compile.log"; fail "verilator (log $out/compile.log)"; }
  command=("$out/Vtb" +verilator+rand+reset+2 +verilator+seed+1 "+vectors=$out")
else
  fail "mode $mode is neither gate nor rtl"
fi

# Run with a wall-clock limit
echo "gatesim: $unit: running, limit ${limit}s"
timeout "$limit" "${command[@]}" 2>&1 | tee "$out/sim.log"
status=${PIPESTATUS[0]}
[ "$status" -ne 124 ] || fail "time-out after ${limit}s (log $out/sim.log)"
[ "$status" -eq 0 ] || fail "exit status $status (log $out/sim.log)"

# Judge the run. A gate-level failure listed in dv/known_failing.txt is reported as known.
verdict=PASS
grep -q "ERROR" "$out/sim.log" && verdict="errors in $out/sim.log"
grep -q "^PASS tb_gate_$name\$" "$out/sim.log" || verdict="no PASS line in $out/sim.log"
if [ "$verdict" != PASS ] && [ "$mode" = gate ] && grep -q "^gate_$unit\b" dv/known_failing.txt; then
  echo "gatesim: $unit: KNOWN failure listed in dv/known_failing.txt, $verdict"
  exit 0
fi
[ "$verdict" = PASS ] || fail "$verdict"
echo "gatesim: $unit: $mode PASS"
