#!/usr/bin/env bash
# Gate-level run of one unit in Icarus
# Usage: dv/gate/run.sh UNIT NETLIST OUT_DIR MODEL... (GATESIM_TIMEOUT in seconds)

set -u -o pipefail

unit=$1
netlist=$2
out=$3
shift 3
models=("$@")
name=${unit#lmg_}
bench=dv/gate/tb_gate_$name.sv
generator=dv/gate/${name}_vectors.py
limit=${GATESIM_TIMEOUT:-120}

fail() {
  echo "gatesim: $unit: FAIL: $*"
  exit 1
}

# Check tools, netlist, testbench and models
for tool in iverilog vvp timeout; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done
[ "${#models[@]}" -gt 0 ] || fail "no cell models given"
for file in "$netlist" "$bench" "${models[@]}"; do
  [ -s "$file" ] || fail "missing $file"
done
mkdir -p "$out"
rm -f "$out/sim.vvp" "$out/sim.log"

# Write the vectors of the unit, if it has a generator
if [ -f "$generator" ]; then
  echo "gatesim: $unit: vectors from $generator"
  python3 "$generator" "$out" > "$out/vectors.log" 2>&1 || { cat "$out/vectors.log"; fail "vector generator"; }
fi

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

# Run with a wall-clock limit
echo "gatesim: $unit: running, limit ${limit}s"
timeout "$limit" vvp -N "$out/sim.vvp" "+vectors=$out" 2>&1 | tee "$out/sim.log"
status=${PIPESTATUS[0]}
[ "$status" -ne 124 ] || fail "time-out after ${limit}s (log $out/sim.log)"
[ "$status" -eq 0 ] || fail "vvp exit status $status (log $out/sim.log)"
grep -q "ERROR" "$out/sim.log" && fail "errors in $out/sim.log"
grep -q "^PASS tb_gate_$name\$" "$out/sim.log" || fail "no PASS line in $out/sim.log"
echo "gatesim: $unit: PASS"
