#!/usr/bin/env bash
# Top-level testbench with unit netlists in one port
# Usage: dv/gate/gatetop.sh OUT_DIR NETLIST_DIR LEAF... (LEAF as in the Makefile, lmg_crc/check)

set -u -o pipefail

final=$1
out=$1/new
netlists=$2
shift 2
leaves=("$@")

fail() {
  echo "gatetop: FAIL: $*"
  exit 1
}

# Port instance that each netlist replaces
declare -A instances=(
  [lmg_replay]=u_replay
  [lmg_crc]=u_crc_gen
  [lmg_crc_check]=u_crc_chk
  [lmg_fec]=u_fec_enc
  [lmg_fec_decode]=u_fec_dec
  [lmg_phy_adapt]=u_phy_adapt
  [lmg_lsm]=u_lsm
)

# Check tools and sources
for tool in perl sed yosys; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done
for file in rtl/lmg_port.sv rtl/lmg_tile.sv dv/top/tb_top.sv rtl/lmg_default.f; do
  [ -s "$file" ] || fail "missing $file"
done
[ "${#leaves[@]}" -gt 0 ] || fail "no units given"
[ -n "${GATETOP_LIBERTY:-}" ] || fail "no cell libraries given (GATETOP_LIBERTY)"
for file in ${GATETOP_LIBERTY} ${GATETOP_MACRO_LIBERTY:-}; do
  [ -s "$file" ] || fail "missing $file"
done
rm -rf "$out"
mkdir -p "$out"

# Flatten every netlist into plain logic and flip-flops, renamed with a _gate suffix. Verilator
# 5.052 lets a flip-flop model with asynchronous set and reset see the new value of a flip-flop
# on the same clock, so the cells are expanded from the functions of their Liberty files
# instead. The macros stay as instances of the models in syn/models. Removing the pin wires of
# the cells and the unused half of each flip-flop cuts the memory of the Verilator build by
# about three times.
cp rtl/lmg_port.sv "$out/lmg_port_gate.sv"
for leaf in "${leaves[@]}"; do
  name=${leaf//\//_}
  instance=${instances[$name]:-}
  [ -n "$instance" ] || fail "no port instance for $leaf"
  netlist=$netlists/$name.v
  [ -s "$netlist" ] || fail "missing $netlist"
  echo "gatetop: flattening $netlist"
  TMPDIR=/tmp yosys -q -l "$out/${name}_yosys.log" -p "read_liberty -ignore_miss_func $GATETOP_LIBERTY" \
    ${GATETOP_MACRO_LIBERTY:+-p "read_liberty -lib $GATETOP_MACRO_LIBERTY"} \
    -p "read_verilog $netlist" -p "hierarchy -top $name" -p "flatten" -p "hierarchy -top $name" \
    -p "opt_clean -purge" -p "rename $name ${name}_gate" -p "write_verilog -noattr $out/${name}_gate.v" \
    > /dev/null \
    || fail "yosys on $netlist (log $out/${name}_yosys.log)"
  rm -f "$out/${name}_yosys.log"
  [ "$(grep -c '^module ' "$out/${name}_gate.v")" = 1 ] && grep -q "^module ${name}_gate(" "$out/${name}_gate.v" \
    || fail "$netlist is not one module named $name"
  echo "gatetop: $leaf netlist as ${name}_gate, instance $instance of port 0 in tile A"

  # Point the port instance at the netlist, without the parameters the netlist has fixed
  perl -0pi -e "s/\blmg_\w+(\s*#\(\s*\.\w+\s*\([^()]*\)\s*\))?\s+$instance \(/${name}_gate ${instance}_netlist (/" \
    "$out/lmg_port_gate.sv"
  grep -q "^  ${name}_gate ${instance}_netlist (" "$out/lmg_port_gate.sv" \
    || fail "instance $instance not found in rtl/lmg_port.sv"
done
sed -i 's/^module lmg_port$/module lmg_port_gate/' "$out/lmg_port_gate.sv"
grep -q '^module lmg_port_gate$' "$out/lmg_port_gate.sv" || fail "module lmg_port not found"

# Add stand-ins for the unit signals that the testbench probes. A netlist keeps none of its
# internal names, so the link state comes from the port's link control, and the replay
# counters that only the lsm_ and corner_ tests read are held at zero.
perl -0pi -e 's/\nendmodule/\n  lmg_lsm_probe u_lsm (.link(link));\n  lmg_replay_probe u_replay ();\n\nendmodule/' \
  "$out/lmg_port_gate.sv"
cat > "$out/lmg_probe_gate.sv" << 'EOF'
// Probe stand-ins of the netlist port

module lmg_lsm_probe
  import lmg_pkg::*;
(
  input lmg_link_ctl_t link
);
  lmg_link_e state;
  assign state = link.state;
endmodule

module lmg_replay_probe;
  logic [lmg_pkg::SeqBits-1:0] outstanding;
  logic [7:0] queue_used;
  logic gbn_start;
  logic op_exhausted;
  logic nak_op;
  logic queue_full;
  assign outstanding  = '0;
  assign queue_used   = '0;
  assign gbn_start    = 1'b0;
  assign op_exhausted = 1'b0;
  assign nak_op       = 1'b0;
  assign queue_full   = 1'b0;
endmodule
EOF
# Drop the stand-ins of units that stay on the RTL
grep -q "lmg_lsm_gate u_lsm_netlist" "$out/lmg_port_gate.sv" \
  || sed -i 's/^  lmg_lsm_probe u_lsm (.link(link));$//' "$out/lmg_port_gate.sv"
grep -q "lmg_replay_gate u_replay_netlist" "$out/lmg_port_gate.sv" \
  || sed -i 's/^  lmg_replay_probe u_replay ();$//' "$out/lmg_port_gate.sv"

# Build port 0 of the tile from the netlist port. Both branches carry the block name g_kind,
# so that the testbench reaches every port as g_port[p].g_kind.u_port.
perl -0pe 's/^module lmg_tile$/module lmg_tile_gate/m;
  s/(begin : g_port\n)(    lmg_port (#\(.*?\n    \);\n))/$1    if (p == 0) begin : g_kind\n      lmg_port_gate $3    end else begin : g_kind\n  $2    end\n/s' \
  rtl/lmg_tile.sv > "$out/lmg_tile_gate.sv"
grep -q '^module lmg_tile_gate$' "$out/lmg_tile_gate.sv" && grep -q 'lmg_port_gate #(' "$out/lmg_tile_gate.sv" \
  || fail "port loop not found in rtl/lmg_tile.sv"
echo "gatetop: tile A as lmg_tile_gate, ports 1 to 3 and tile B on the RTL"

# Instantiate the netlist tile as tile A of the testbench
perl -0pe 's/lmg_tile (#\(\n\s*\.Cfg\(TbCfg\)\n\s*\) u_tile_a \()/lmg_tile_gate $1/;
  s/u_tile_a\.g_port\[p\]\.u_port\./u_tile_a.g_port[p].g_kind.u_port./g' \
  dv/top/tb_top.sv > "$out/tb_top.sv"
grep -q 'lmg_tile_gate #(' "$out/tb_top.sv" || fail "tile A not found in dv/top/tb_top.sv"
if grep -q 'u_tile_a\.g_port\[[^]]*\]\.u_port' "$out/tb_top.sv"; then
  fail "a probe of tile A was not redirected"
fi

# Write the file list: RTL, copies, netlists, cell and macro models
{
  echo "-Wno-TIMESCALEMOD"
  cat rtl/lmg_default.f
  for model in ${GATETOP_MODELS:-}; do
    [ -s "$model" ] || fail "missing model $model"
    echo "$model"
  done
  echo "$final/gate.vlt"
} > "$out/files.f" || exit 1
{
  echo '`verilator_config'
  echo 'no_inline -module "lmg_port_gate"'
} > "$out/gate.vlt"

# Replace only the files that changed, so that an unchanged netlist does not rebuild the testbench
for file in "$out"/*; do
  cmp -s "$file" "$final/${file##*/}" || mv "$file" "$final/"
done
rm -rf "$out"
echo "gatetop: sources and file list in $final"
