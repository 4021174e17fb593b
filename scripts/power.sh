#!/usr/bin/env bash
# OpenSTA power of one tile from the VCD of the enable-count load run
set -u -o pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 2
build=$(realpath -m "${BUILD_DIR:-build}")
work=$build/power
netlist=$build/synth/bn_tile/results/asap7/bn_tile/base/1_2_yosys.v
vcd=$build/enable_count/tile.vcd
export FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
mkdir -p "$work"

fail() {
  echo "power FAILED: $1"
  exit 1
}

# Take the tile netlist from make synth and the VCD from make enable-count, making them if needed
if [ ! -f "$netlist" ]; then
  echo "power  no tile netlist yet, running syn/synth.sh"
  syn/synth.sh || fail "synthesis"
fi
if [ ! -f "$vcd" ]; then
  echo "power  no VCD yet, running scripts/enable_count.sh"
  scripts/enable_count.sh
  [ -f "$vcd" ] || fail "the load run wrote no VCD"
fi

# Report power at the slow corner with the activity of tier 1, tile 0
echo "sta    power of bn_tile from $vcd (log $work/power.log)"
NETLIST=$netlist VCD=$vcd SDC=$root/syn/bn_tile.sdc \
  SCOPE=${VCD_SCOPE:-tb_mesh_small/u_mesh/g_tier[1]/u_tier/g_tile[0]/u_tile} \
  sta -no_init -exit scripts/power.tcl >"$work/power.log" 2>&1
grep -q "^BN_POWER_DONE" "$work/power.log" || fail "OpenSTA did not finish (see $work/power.log)"
grep -E "^(Group|Sequential|Combinational|Clock|Macro|Pad|Total|annotated|-)" "$work/power.log" \
  | tee "$work/summary.txt"
grep -q "^Total" "$work/summary.txt" || fail "no total power in the report"
echo "power done, summary in $work/summary.txt (reported, not a target)"
