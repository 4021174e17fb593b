#!/usr/bin/env bash
# Gate-level tile test from X in Icarus
set -u -o pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 2
build=$(realpath -m "${BUILD_DIR:-build}")
work=$build/gate
flow=${FLOW_HOME:-/opt/orfs/flow}
netlist=${GATE_NETLIST:-$build/synth/bn_tile/results/asap7/bn_tile/base/1_2_yosys.v}
cells=$flow/platforms/asap7/verilog/stdcell
mkdir -p "$work"

if [ ! -f "$netlist" ]; then
  echo "gate   FAILED: no tile netlist at $netlist (run make synth first)"
  exit 1
fi

# Compile the netlist with the cell models and the register-file views of dv/unit/lib
# The ASAP7 register-file Verilog views do not model storage, so the project's own are used.
echo "iverilog $netlist (log $work/compile.log)"
if ! iverilog -g2012 -o "$work/gate.vvp" -s tb_gate_tile \
    rtl/bn_pkg.sv rtl/top/bn_top_pkg.sv dv/unit/lib/tb_lib_macros.sv \
    "$cells"/*RVT*.v "$cells/empty.v" "$netlist" dv/gate/tb_gate_tile.sv \
    >"$work/compile.log" 2>&1; then
  tail -20 "$work/compile.log"
  echo "gate   FAILED: compile"
  exit 1
fi

# Run from X and keep the last line
echo "vvp    tb_gate_tile (log $work/gate.log)"
vvp -n "$work/gate.vvp" 2>&1 | tee "$work/gate.log"
if ! grep -q "^TEST PASSED gate_tile" "$work/gate.log"; then
  grep -q "^TEST FAILED" "$work/gate.log" || echo "TEST FAILED gate_tile no result line"
  exit 1
fi
