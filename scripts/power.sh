#!/usr/bin/env bash
# OpenSTA power of one tile from the VCD of the enable-count load run
set -u -o pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 2
build=$(realpath -m "${BUILD_DIR:-build}")
work=$build/power
tile_dir=$build/synth/bn_tile
netlist=$tile_dir/results/asap7/bn_tile/base/1_2_yosys.v
vcd=$build/enable_count/tile.vcd
scope=${VCD_SCOPE:-tb_mesh_small/u_mesh/g_tier[1]/u_tier/g_tile[0]/u_tile}
export FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
export TMPDIR=/tmp
mkdir -p "$work"

fail() {
  echo "power FAILED: $1"
  exit 1
}

# Synthesize the tile alone when make synth has not left a netlist
if [ ! -f "$netlist" ]; then
  echo "synth  no tile netlist yet, synthesizing bn_tile (log $tile_dir/flow.log)"
  mkdir -p "$tile_dir"
  make -C "$tile_dir" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    WORK_HOME="$tile_dir" BN_TOP=bn_tile synth >"$tile_dir/flow.log" 2>&1 \
    || fail "synthesis (see $tile_dir/flow.log)"
  [ -f "$netlist" ] || fail "synthesis left no netlist"
fi

# Take the VCD from make enable-count, running it if needed
if [ ! -f "$vcd" ]; then
  echo "power  no VCD yet, running scripts/enable_count.sh"
  scripts/enable_count.sh
  [ -f "$vcd" ] || fail "the load run wrote no VCD"
fi

# Report power at the slow corner with the activity of tier 1, tile 0
echo "sta    power of bn_tile from $vcd, scope $scope (log $work/power.log)"
NETLIST=$netlist VCD=$vcd SDC=$root/syn/bn_tile.sdc SCOPE=$scope \
  sta -no_init -exit scripts/power.tcl >"$work/power.log" 2>&1
grep -q "^BN_POWER_DONE" "$work/power.log" || fail "OpenSTA did not finish (see $work/power.log)"
grep -E "^(Group|Sequential|Combinational|Clock|Macro|Pad|Total|Annotated|Unannotated|-)" \
  "$work/power.log" | tee "$work/summary.txt"
grep -q "^Total" "$work/summary.txt" || fail "no total power in the report"

# A VCD whose scope matched nothing gives the default activity only, which is not a measurement
annotated=$(awk '/^BN_ANNOTATED/ { print $2 }' "$work/power.log")
[ -n "$annotated" ] && [ "$annotated" -gt 0 ] \
  || fail "no pin of the netlist took its activity from the VCD (scope $scope)"
echo "power  $annotated pins annotated from the VCD"
echo "power done, summary in $work/summary.txt (reported, not a target)"
