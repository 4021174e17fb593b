#!/usr/bin/env bash
# Synthesize the tile and the mesh for ASAP7 and time the tile
set -u -o pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
work=$(realpath -m "${BUILD_DIR:-$root/build}")/synth
flow=${FLOW_HOME:-/opt/orfs/flow}
export TMPDIR=/tmp
mkdir -p "$work"

if [ ! -f "$flow/Makefile" ]; then
  echo "ERROR: OpenROAD flow not found at $flow (set FLOW_HOME)"
  exit 1
fi

# Run the flow's synthesis step on one top, up to the given goal
run_flow() {
  local top=$1 goal=$2 dir=$work/$1
  shift 2
  mkdir -p "$dir"
  echo "synth  $top with the OpenROAD flow (log $dir/flow.log)"
  if ! make -C "$dir" -f "$flow/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$dir" \
      BN_TOP="$top" "$@" "$goal" >"$dir/flow.log" 2>&1; then
    tail -30 "$dir/flow.log"
    echo "synth  FAILED $top"
    exit 1
  fi
  if [ ! -f "$dir/results/asap7/$top/base/1_2_yosys.v" ] \
      || [ ! -f "$dir/reports/asap7/$top/base/synth_stat.txt" ]; then
    echo "synth  FAILED $top: no netlist or statistics"
    exit 1
  fi
}

# Count cells, flops and macros in a statistics report, from its last module section on
count_cells() {
  awk -v kind="$2" '
    /^=== / { n = 0 }
    $NF ~ /_ASAP7_|^fake/ && $1 ~ /^[0-9]+$/ {
      if (kind == "all" || (kind == "flop" && $NF ~ /^(DFF|SDF|ASYNC_DFF)/) \
          || (kind == "macro" && $NF ~ /^fake/)) n += $1
    }
    END { print n + 0 }' "$1"
}

# Synthesize and time the tile
run_flow bn_tile synth
tile_dir=$work/bn_tile
echo "sta    bn_tile at the slow corner (log $tile_dir/sta.log)"
FLOW_HOME=$flow NETLIST=$tile_dir/results/asap7/bn_tile/base/1_2_yosys.v \
  SDC=$root/syn/bn_tile.sdc PATHS=$tile_dir/paths.txt \
  sta -no_init -exit "$root/syn/sta.tcl" >"$tile_dir/sta.log" 2>&1
if ! grep -q "^BN_STA_DONE" "$tile_dir/sta.log"; then
  tail -20 "$tile_dir/sta.log"
  echo "sta    FAILED"
  exit 1
fi

# Synthesize the tier and stack logic around a boxed tile
# Stop at the Yosys netlist, because OpenSTA cannot read the parameters on the boxed instances.
mesh_dir=$work/bn_noc
run_flow bn_noc "$mesh_dir/results/asap7/bn_noc/base/1_2_yosys.v" SYNTH_BLACKBOXES=bn_tile

# Check that every tile instance has the same parameters as the synthesized tile
# The slang front end also writes the tile's module-level genvars (d) on the boxed instances.
# They are not parameters, so the check skips them and the link below unsets them with the rest.
mesh_netlist=$mesh_dir/results/asap7/bn_noc/base/1_2_yosys.v
instance_parameters=$(awk '/^ *bn_tile #\(/ { inside = 1; next } inside && /^ *\)/ { inside = 0 } inside' \
  "$mesh_netlist" | sort -u)
tile_parameters=$(echo "$instance_parameters" | grep -o "^ *\.[A-Z_]*([^)]*)" | sort -u)
unset_parameters=$(echo "$instance_parameters" | grep -o "^ *\.[A-Za-z_][A-Za-z_0-9]*" | tr -d ' .' \
  | sort -u | sed 's/^/-unset /' | tr '\n' ' ')
expected_parameters=".MAP_BASE(32'b10000000000000000000000000000000)
.MESH_X(32'b00000000000000000000000000000100)
.MESH_Y(32'b00000000000000000000000000000100)
.MESH_Z(32'b00000000000000000000000000000100)"
if [ "$(echo "$tile_parameters" | tr -d ' ')" != "$expected_parameters" ]; then
  echo "$tile_parameters"
  echo "yosys  FAILED mesh: tile instances differ from the synthesized tile"
  exit 1
fi

# Put the tile netlist under the mesh and count the whole network
echo "yosys  mesh with 64 tile instances (log $mesh_dir/mesh.log)"
libs=$(ls "$flow"/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_* \
  "$flow"/platforms/asap7/lib/NLDM/fakeregfile_*.lib | sed 's/^/read_liberty -lib /; s/$/ ;/' | tr '\n' ' ')
if ! yosys -q -l "$mesh_dir/mesh.log" -p "$libs \
    read_verilog $tile_dir/results/asap7/bn_tile/base/1_2_yosys.v; \
    read_verilog $mesh_netlist; \
    setparam $unset_parameters t:bn_tile; \
    hierarchy -check -top bn_noc; tee -o $mesh_dir/mesh_stat.txt stat" \
    >/dev/null 2>&1; then
  tail -20 "$mesh_dir/mesh.log"
  echo "yosys  FAILED mesh"
  exit 1
fi
tile_instances=$(grep -cE "^ *bn_tile( |$)" "$mesh_netlist")

# Summarize
tile_stat=$tile_dir/reports/asap7/bn_tile/base/synth_stat.txt
glue_stat=$mesh_dir/reports/asap7/bn_noc/base/synth_stat.txt
{
  printf '%-28s %s\n' "tile cells" "$(count_cells "$tile_stat" all)"
  printf '%-28s %s\n' "tile flops" "$(count_cells "$tile_stat" flop)"
  printf '%-28s %s\n' "tile macros" "$(count_cells "$tile_stat" macro)"
  printf '%-28s %s\n' "tile area (um2)" "$(awk '/Chip area/ { print $NF; exit }' "$tile_stat")"
  printf '%-28s %s\n' "mesh tile instances" "$tile_instances"
  printf '%-28s %s\n' "mesh cells outside tiles" "$(count_cells "$glue_stat" all)"
  printf '%-28s %s\n' "mesh cells" "$(count_cells "$mesh_dir/mesh_stat.txt" all)"
  printf '%-28s %s\n' "mesh flops" "$(count_cells "$mesh_dir/mesh_stat.txt" flop)"
  printf '%-28s %s\n' "mesh macros" "$(count_cells "$mesh_dir/mesh_stat.txt" macro)"
  grep -E "^(worst slack|wns|tns)" "$tile_dir/sta.log"
  unchecked=$(awk '/unconstrained endpoint|no clock|combinational loop/ { n = 1; print; next }
    n && /^  / { print; next } { n = 0 }' "$tile_dir/sta.log")
  echo "${unchecked:-every endpoint constrained, no combinational loop}"
  sed -n '/^ten worst setup paths/,/^$/p' "$tile_dir/sta.log"
  sed -n '/^ten worst register to register paths/,/^$/p' "$tile_dir/sta.log"
} | tee "$work/summary.txt"
echo "synth  done, summary in $work/summary.txt"
