#!/usr/bin/env bash
# Structural checks with Yosys on the whole design
set -u -o pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 2
log_dir=${BUILD_DIR:-build}/elab
mkdir -p "$log_dir"
export TMPDIR=/tmp
status=0

# Run one Yosys check; pass only if the log ends with the marker
check() {
  local tag=$1 script=$2 log=$log_dir/$1.log
  echo "elab   $tag"
  yosys -q -l "$log" -p "$script; tee -o /dev/stdout log ELAB_DONE" >/dev/null 2>&1
  local rc=$?
  if [ "$rc" -ne 0 ] || ! grep -q "^ELAB_DONE" "$log" \
      || ! grep -q "Found and reported 0 problems" "$log"; then
    grep -E "ERROR|Warning|problem|latch" "$log" | head -40
    echo "elab   FAILED $tag (exit $rc, log $log)"
    status=1
  fi
}

# Latches are allowed only inside the clock gate wrapper. read_slang flattens the
# design, so the wrapper's latch is told apart by its source attribute.
latch_check="select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr %u %u a:src=*bn_clk_gate.sv* %d"
steps="proc; opt_clean; $latch_check; check -assert"

# Whole network at 2x2x2, which holds every module and every kind of link between tiles
# and tiers. The full 4x4x4 mesh takes far longer flattened and is checked with ELAB_FULL=1.
check noc_2x2x2 "read_slang -f rtl/bn_noc.f --top bn_noc -G MESH_X=2 -G MESH_Y=2 -G MESH_Z=2; \
hierarchy -check -top bn_noc; $steps"

if [ -n "${ELAB_FULL:-}" ]; then
  check noc "read_slang -f rtl/bn_noc.f --top bn_noc; hierarchy -check -top bn_noc; $steps"
fi

# Tile, the block taken through layout
check tile "read_slang -f rtl/bn_tile.f --top bn_tile; hierarchy -check -top bn_tile; $steps"

# Tile again with its hierarchy kept, as synthesis reads it. A modport member driven both
# inside a unit and by its parent is one net when flattened and two drivers only here.
check tile_hier "read_slang -f rtl/bn_tile.f --top bn_tile --keep-hierarchy; \
hierarchy -check -top bn_tile; $steps"

# Check the port rules of the units on the tile and the tier with their hierarchy kept, and
# that the tier's reset pins reach only synchronizers
# A unit with no RAM or clock gate leaves those wrapper patterns unmatched, so that warning is
# logged as a message.
echo "elab   port rules"
rules_dir=$log_dir/rules
mkdir -p "$rules_dir"
ELAB_RULES_DIR=$rules_dir yosys -q -w "did not match any module" -l "$log_dir/rules.log" \
  -c scripts/elab_rules.tcl 2>&1 | tee "$rules_dir/report.txt" \
  | sed -e '/^ELAB_RULES_DONE/d' -e 's/^/elab   /'
rc=$?
if [ "$rc" -ne 0 ] || ! grep -q "^ELAB_RULES_DONE 0 0 0$" "$rules_dir/report.txt"; then
  grep -E "ERROR" "$log_dir/rules.log" | head -20
  echo "elab   FAILED port rules (exit $rc, report $rules_dir/report.txt, log $log_dir/rules.log)"
  status=1
fi

[ "$status" -eq 0 ] && echo "elab   clean"
exit "$status"
