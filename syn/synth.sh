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

# Write and check the link split of the tile and tier ports
# The timing before the budgets reads this table, so a change of the split takes effect in the
# same run rather than from the committed syn/budgets.tsv.
tops_table=$work/tops.tsv
if ! "$root/syn/budgets.py" --tops "$tops_table"; then
  echo "budgets FAILED: link split"
  exit 1
fi

# Run the flow's synthesis step on one top in its own folder, up to the given goal
run_flow() {
  local name=$1 top=$2 goal=$3 dir=$work/$1
  shift 3
  mkdir -p "$dir"
  echo "synth  $name ($top) with the OpenROAD flow, goal $(basename "$goal") (log $dir/flow.log)"
  if ! make -C "$dir" -f "$flow/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$dir" \
      BN_TOP="$top" "$@" "$goal" >>"$dir/flow.log" 2>&1; then
    tail -30 "$dir/flow.log"
    echo "synth  FAILED $name"
    exit 1
  fi
  if [ "$goal" = synth ] && { [ ! -f "$dir/results/asap7/$top/base/1_2_yosys.v" ] \
      || [ ! -f "$dir/reports/asap7/$top/base/synth_stat.txt" ]; }; then
    echo "synth  FAILED $name: no netlist or statistics"
    exit 1
  elif [ "$goal" != synth ] && [ ! -f "$goal" ]; then
    echo "synth  FAILED $name: no $goal"
    exit 1
  fi
}

# List the modules that the front end made for the instances of the given units
# The slang front end names each instance's module after its path, as bn_alloc$bn_tile.u_router.u_alloc.
unit_modules() {
  grep -oE "^module \\\\($2)\\\$[^ ]*" "$1" | sed 's/^module \\//' | tr '\n' ' '
}

# Time one netlist at a corner with budgets.tcl, writing pin arrival and required times (max)
# or the clock-to-output of each hold path start (min)
pin_timing() {
  local top=$1 netlist=$2 kind=$3 corner=$4 out=$5
  shift 5
  echo "sta    $top unit pins, $kind at $corner (log $out.log)"
  env "$@" FLOW_HOME="$flow" TOP="$top" DESIGN_NICKNAME="$top" NETLIST="$netlist" KIND="$kind" \
    CORNER="$corner" SDC="$root/syn/bn_tile.sdc" BN_BUDGETS="$tops_table" OUT="$out" \
    sta -no_init -exit "$root/syn/budgets.tcl" >"$out.log" 2>&1
  if ! grep -q "^BN_BUDGETS_DONE" "$out.log"; then
    tail -20 "$out.log"
    echo "sta    FAILED $top unit pins ($kind)"
    exit 1
  fi
}

# Count cells, flops, clock gates and macros in a statistics report, from its last module section on
count_cells() {
  awk -v kind="$2" '
    /^=== / { n = 0 }
    $NF ~ /_ASAP7_|^fake/ && $1 ~ /^[0-9]+$/ {
      if (kind == "all" || (kind == "flop" && $NF ~ /^(DFF|SDF|ASYNC_DFF)/) \
          || (kind == "gate" && $NF ~ /^ICG/) || (kind == "macro" && $NF ~ /^fake/)) n += $1
    }
    END { print n + 0 }' "$1"
}

# Read the tile once, then synthesize it flat and again with its units kept as modules
tile_dir=$work/bn_tile
units_dir=$work/bn_tile_units
tile_rtlil=$tile_dir/results/asap7/bn_tile/base/1_1_yosys_canonicalize.rtlil
run_flow bn_tile bn_tile "$tile_rtlil"
if ! "$root/syn/budgets.py" --ports "$tile_rtlil"; then
  echo "budgets FAILED: layout tops"
  exit 1
fi
tile_units=$(unit_modules "$tile_rtlil" "bn_pwr|bn_route|bn_alloc|bn_vlink|bn_cost|bn_xbar_out|bn_inport|bn_ni_tgt|bn_ni_init")
echo "synth  keeping $(echo "$tile_units" | wc -w) unit instances in bn_tile_units"
run_flow bn_tile bn_tile synth &
flat_job=$!
SYNTH_KEEP_MODULES=$tile_units run_flow bn_tile_units bn_tile synth &
units_job=$!
wait $flat_job || exit 1
wait $units_job || exit 1

# Time the flat tile and write its timing model for the tier
echo "sta    bn_tile at the slow corner (log $tile_dir/sta.log)"
FLOW_HOME=$flow TOP=bn_tile NETLIST=$tile_dir/results/asap7/bn_tile/base/1_2_yosys.v \
  SDC=$root/syn/bn_tile.sdc BN_BUDGETS=$tops_table PATHS=$tile_dir/paths.txt MODEL=$tile_dir/bn_tile_model.lib \
  sta -no_init -exit "$root/syn/sta.tcl" >"$tile_dir/sta.log" 2>&1
if ! grep -q "^BN_STA_DONE" "$tile_dir/sta.log" || [ ! -s "$tile_dir/bn_tile_model.lib" ]; then
  tail -20 "$tile_dir/sta.log"
  echo "sta    FAILED"
  exit 1
fi

# Take arrival and required times at every unit pin of the tile
units_netlist=$units_dir/results/asap7/bn_tile/base/1_2_yosys.v
pin_timing bn_tile "$units_netlist" max SS "$units_dir/pins_setup.txt" &
setup_job=$!
pin_timing bn_tile "$units_netlist" min FF "$units_dir/pins_hold.txt" &
hold_job=$!
wait $setup_job || exit 1
wait $hold_job || exit 1

# Synthesize the tier's own logic around boxed tiles, with the register block kept as a module
tier_dir=$work/bn_tier
tier_rtlil=$tier_dir/results/asap7/bn_tier/base/1_1_yosys_canonicalize.rtlil
tier_yosys=$tier_dir/results/asap7/bn_tier/base/1_2_yosys.v
run_flow bn_tier bn_tier "$tier_rtlil" SYNTH_BLACKBOXES=bn_tile
if ! "$root/syn/budgets.py" --ports "$tier_rtlil"; then
  echo "budgets FAILED: layout tops"
  exit 1
fi
SYNTH_KEEP_MODULES=$(unit_modules "$tier_rtlil" bn_csr) \
  run_flow bn_tier bn_tier "$tier_yosys" SYNTH_BLACKBOXES=bn_tile

# Drop the parameters of the boxed tiles, which OpenSTA cannot read
tier_netlist=$tier_dir/bn_tier_boxed.v
awk '/^ *bn_tile #\($/ { skip = 1; next }
  skip && /^ *\) / { sub(/^ *\) /, "  bn_tile "); skip = 0; print; next }
  !skip { print }' "$tier_yosys" >"$tier_netlist"
if [ "$(grep -cE "^ *bn_tile " "$tier_netlist")" -ne 16 ]; then
  echo "synth  FAILED bn_tier: 16 boxed tiles expected in $tier_netlist"
  exit 1
fi

# Time the tier with every tile replaced by the tile's timing model
echo "sta    bn_tier at the slow corner with tile models (log $tier_dir/sta.log)"
FLOW_HOME=$flow TOP=bn_tier DESIGN_NICKNAME=bn_tier NETLIST=$tier_netlist MODELS=$tile_dir/bn_tile_model.lib \
  SDC=$root/syn/bn_tile.sdc BN_BUDGETS=$tops_table sta -no_init -exit "$root/syn/sta.tcl" >"$tier_dir/sta.log" 2>&1
if ! grep -q "^BN_STA_DONE" "$tier_dir/sta.log"; then
  tail -20 "$tier_dir/sta.log"
  echo "sta    FAILED bn_tier"
  exit 1
fi
pin_timing bn_tier "$tier_netlist" max SS "$tier_dir/pins_setup.txt" MODELS="$tile_dir/bn_tile_model.lib" &
setup_job=$!
pin_timing bn_tier "$tier_netlist" min FF "$tier_dir/pins_hold.txt" MODELS="$tile_dir/bn_tile_model.lib" &
hold_job=$!
wait $setup_job || exit 1
wait $hold_job || exit 1

# Split the paths between units into port budgets and load every unit output with its tile fanout
# The tables are committed as syn/budgets.tsv and syn/loads.tsv, so a change shows here first.
alone_dir=$work/units_alone
if ! "$root/syn/budgets.py" "$work/budgets.tsv" "$units_dir/pins_setup.txt" "$units_dir/pins_hold.txt" \
    "$tier_dir/pins_setup.txt" "$tier_dir/pins_hold.txt" --report "$work/budgets.txt" \
    --loads "$work/loads.tsv" --kept "$alone_dir" | tee "$work/budgets.log"; then
  echo "budgets FAILED"
  exit 1
fi

# Time every unit instance of bn_tile_units alone against the new budgets and loads of its unit
# Each kept module is cut out of the tile netlist with the bn_route modules it holds.
echo "sta    every tile unit instance alone against the new budgets and loads (logs in $alone_dir)"
number=0
: >"$alone_dir/slack.txt"
while read -r module unit; do
  number=$((number + 1))
  plain=${module//\\/}
  instance=${plain#*\$}
  # Rename the unit's module, since OpenSTA cannot link a top whose name holds brackets
  awk -v name="$plain" -v prefix="bn_route\$$instance." '
    /^module / { keep = 0; found = $2; sub(/^\\/, "", found)
                 if (found == name) { keep = 1; sub(/^module [^ ]+ /, "module bn_alone ") }
                 else if (index(found, prefix) == 1) keep = 1 }
    keep { print }
    /^endmodule/ { keep = 0 }' "$units_netlist" >"$alone_dir/$number.v"
  FLOW_HOME=$flow TOP=bn_alone DESIGN_NICKNAME=$unit NETLIST=$alone_dir/$number.v \
    SDC=$root/syn/bn_tile.sdc BN_BUDGETS=$alone_dir/budgets.tsv BN_LOADS=$alone_dir/loads.tsv \
    sta -no_init -exit "$root/syn/sta.tcl" >"$alone_dir/$number.log" 2>&1
  slack=$(awk '/^worst slack/ { print $NF }' "$alone_dir/$number.log")
  tns=$(awk '/^tns/ { print $NF }' "$alone_dir/$number.log")
  reset=$(awk '/^worst reset paths/ { on = 1; next } on && $NF ~ /^-?[0-9.]+$/ { print $NF; exit }' \
    "$alone_dir/$number.log")
  if ! grep -q "^BN_STA_DONE" "$alone_dir/$number.log" || [ -z "$slack" ] || [ -z "$tns" ]; then
    tail -20 "$alone_dir/$number.log"
    echo "sta    FAILED $module alone (log $alone_dir/$number.log)"
    exit 1
  fi
  echo "$unit $slack $tns ${reset:--} $instance" >>"$alone_dir/slack.txt"
done <"$alone_dir/units.txt"
units_alone=$(sort -k1,1 -k2,2g "$alone_dir/slack.txt" | awk '!seen[$1]++ {
  printf "%-28s %10s %12s %10s  %s\n", $1, $2, $3, $4, $5 }')
if cmp -s "$work/budgets.tsv" "$root/syn/budgets.tsv"; then
  budget_state="the same as syn/budgets.tsv"
else
  budget_state="different from syn/budgets.tsv (compare $work/budgets.tsv)"
fi
if cmp -s "$work/loads.tsv" "$root/syn/loads.tsv"; then
  load_state="the same as syn/loads.tsv"
else
  load_state="different from syn/loads.tsv (compare $work/loads.tsv)"
fi

# Synthesize the tier and stack logic around a boxed tile
# Stop at the Yosys netlist, because OpenSTA cannot read the parameters on the boxed instances.
mesh_dir=$work/bn_noc
run_flow bn_noc bn_noc "$mesh_dir/results/asap7/bn_noc/base/1_2_yosys.v" SYNTH_BLACKBOXES=bn_tile

# Check that every tile instance has the same parameters as the synthesized tile
# The slang front end also writes the tile's module-level genvars (d) and localparams (ISO_UP) on
# the boxed instances. They are not parameters, so the check takes only the parameters declared in
# the tile's header, and the link below unsets every name with the rest.
mesh_netlist=$mesh_dir/results/asap7/bn_noc/base/1_2_yosys.v
declared=$(sed -n '/^module bn_tile/,/^) (/p' "$root/rtl/top/bn_tile.sv" \
  | grep -oE "^ *parameter [^=]*=" | grep -oE "[A-Za-z_][A-Za-z0-9_]* *=$" | tr -d ' =' | paste -sd '|')
if [ -z "$declared" ]; then
  echo "synth  FAILED mesh: no parameters found in the header of rtl/top/bn_tile.sv"
  exit 1
fi
instance_parameters=$(awk '/^ *bn_tile #\(/ { inside = 1; next } inside && /^ *\)/ { inside = 0 } inside' \
  "$mesh_netlist" | sort -u)
tile_parameters=$(echo "$instance_parameters" | grep -oE "^ *\.($declared)\([^)]*\)" | sort -u)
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

# List the worst paths through the reset nets from a timing log
reset_path() {
  sed -n '/^worst reset paths/,/^$/p' "$1"
}

# Summarize
tile_stat=$tile_dir/reports/asap7/bn_tile/base/synth_stat.txt
glue_stat=$mesh_dir/reports/asap7/bn_noc/base/synth_stat.txt
{
  printf '%-28s %s\n' "tile cells" "$(count_cells "$tile_stat" all)"
  printf '%-28s %s\n' "tile flops" "$(count_cells "$tile_stat" flop)"
  printf '%-28s %s\n' "tile clock gates" "$(count_cells "$tile_stat" gate)"
  printf '%-28s %s\n' "tile macros" "$(count_cells "$tile_stat" macro)"
  printf '%-28s %s\n' "tile area (um2)" "$(awk '/Chip area/ { print $NF; exit }' "$tile_stat")"
  printf '%-28s %s\n' "mesh tile instances" "$tile_instances"
  printf '%-28s %s\n' "mesh cells outside tiles" "$(count_cells "$glue_stat" all)"
  printf '%-28s %s\n' "mesh cells" "$(count_cells "$mesh_dir/mesh_stat.txt" all)"
  printf '%-28s %s\n' "mesh flops" "$(count_cells "$mesh_dir/mesh_stat.txt" flop)"
  printf '%-28s %s\n' "mesh macros" "$(count_cells "$mesh_dir/mesh_stat.txt" macro)"
  grep -E "^(worst slack|wns|tns|reset trees)" "$tile_dir/sta.log"
  reset_path "$tile_dir/sta.log"
  unchecked=$(awk '/unconstrained endpoint|no clock|combinational loop/ { n = 1; print; next }
    n && /^  / { print; next } { n = 0 }' "$tile_dir/sta.log")
  echo "${unchecked:-every endpoint constrained, no combinational loop}"
  sed -n '/^ten worst setup paths/,/^$/p' "$tile_dir/sta.log"
  sed -n '/^ten worst register to register paths/,/^$/p' "$tile_dir/sta.log"
  echo "tier logic with tile timing models"
  printf '%-28s %s\n' "tier cells outside tiles" "$(count_cells "$tier_dir/reports/asap7/bn_tier/base/synth_stat.txt" all)"
  grep -E "^(worst slack|wns|tns|reset trees|reset arrival)" "$tier_dir/sta.log"
  reset_path "$tier_dir/sta.log"
  unchecked=$(awk '/unconstrained endpoint|no clock|combinational loop/ { n = 1; print; next }
    n && /^  / { print; next } { n = 0 }' "$tier_dir/sta.log")
  echo "${unchecked:-every endpoint constrained, no combinational loop}"
  sed -n '/^ten worst setup paths/,/^$/p' "$tier_dir/sta.log"
  sed -n '/^ten worst register to register paths/,/^$/p' "$tier_dir/sta.log"
  cat "$work/budgets.log"
  echo "budget table $budget_state"
  echo "load table $load_state"
  echo "units alone against the budgets and loads: unit, worst slack, TNS and worst reset path slack (ps), worst instance"
  echo "$units_alone"
} | tee "$work/summary.txt"
echo "synth  done, summary in $work/summary.txt"
