#!/usr/bin/env bash
# Synthesize the tile for ASAP7, time it, and size the whole mesh
set -u -o pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
work=$(realpath -m "${BUILD_DIR:-$root/build}")/synth
flow=${FLOW_HOME:-/opt/orfs/flow}
export TMPDIR=/tmp
mkdir -p "$work"
cd "$work" || exit 2

if [ ! -f "$flow/Makefile" ]; then
  echo "ERROR: OpenROAD flow not found at $flow (set FLOW_HOME)"
  exit 1
fi

# Run the flow's synthesis step on the tile
echo "synth  bn_tile with the OpenROAD flow (log $work/synth.log)"
if ! make -f "$flow/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" synth \
    >"$work/synth.log" 2>&1; then
  tail -30 "$work/synth.log"
  echo "synth  FAILED"
  exit 1
fi
netlist=$work/results/asap7/bn_tile/base/1_synth.v
[ -f "$netlist" ] || netlist=$work/results/asap7/bn_tile/base/1_2_yosys.v
if [ ! -f "$netlist" ]; then
  echo "synth  FAILED: no netlist"
  exit 1
fi

# Time the netlist at the slow corner on data pins only
echo "sta    ten worst paths (log $work/sta.log)"
FLOW_HOME=$flow NETLIST=$netlist SDC=$root/syn/bn_tile.sdc \
  sta -no_init -exit "$root/syn/sta.tcl" >"$work/sta.log" 2>&1
grep -q "^BN_STA_DONE" "$work/sta.log" || { tail -20 "$work/sta.log"; echo "sta    FAILED"; exit 1; }

# Size the mesh as glue logic plus one tile per node
echo "yosys  mesh glue with the tile as a black box (log $work/mesh.log)"
(cd "$root" && yosys -q -l "$work/mesh.log" -p "read_slang -D SYNTHESIS -f rtl/bn_noc.f --top bn_noc \
  --ignore-assertions --blackboxed-module bn_tile; hierarchy -top bn_noc; synth -flatten -top bn_noc; \
  tee -o $work/mesh_stat.txt stat" >/dev/null 2>&1) || { echo "yosys  FAILED"; exit 1; }

# Summarize cells, flops and slack
stat=$work/reports/asap7/bn_tile/base/synth_stat.txt
tile_cells=$(awk '$NF == "cells" { print $1; exit }' "$stat")
tile_flops=$(awk '/DFF/ && !seen[$NF]++ { n += $1 } END { print n + 0 }' "$stat")
tile_macros=$(awk '/fakeregfile|fakeram/ && !seen[$NF]++ { n += $1 } END { print n + 0 }' "$stat")
glue_cells=$(awk '$NF == "cells" { print $1; exit }' "$work/mesh_stat.txt")
{
  echo "tile cells       $tile_cells"
  echo "tile flops       $tile_flops"
  echo "tile macros      $tile_macros"
  echo "mesh glue cells  $glue_cells (includes the 64 tile instances)"
  echo "mesh cells       $((glue_cells - 64 + 64 * tile_cells))"
  grep -E "^(wns|tns)" "$work/sta.log"
} | tee "$work/summary.txt"
