#!/usr/bin/env bash
# Router flop-cycles under clock enable at 5% offered load
set -u -o pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 2
work=$(realpath -m "${BUILD_DIR:-build}")/enable_count
export FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
export TMPDIR=/tmp
export WORK=$work
count_start=${COUNT_START:-1500}
count_cycles=${COUNT_CYCLES:-20000}
target_pct=15
mesh_tiles=16
mkdir -p "$work"

fail() {
  echo "enable-count FAILED: $1"
  exit 1
}

# Count the tile's flops behind each clock gate
echo "yosys  flops of bn_tile by clock gate (log $work/flops.log)"
yosys -q -l "$work/flops.log" -c scripts/enable_flops.tcl >/dev/null 2>&1
grep -q "^BN_FLOPS_DONE" "$work/flops.log" || fail "Yosys did not finish (see $work/flops.log)"
scripts/enable_flops.py "$work/tile_flops.json" >"$work/flops.txt" || fail "no flop table"
[ -s "$work/flops.txt" ] || fail "no flops found in the tile"
echo "yosys  $(wc -l <"$work/flops.txt") clock sources, table in $work/flops.txt"

# Build the 2x2x4 mesh with an enable counter on every clock gate and a VCD of one tile
# Verilate first and compile after Verilator has exited, one file at a time by default, because
# Verilator stays resident during its own build and each compile of this mesh takes about 3 GB.
if [ ! -x "$work/sim" ] || [ -n "${REBUILD:-}" ]; then
  echo "build  mesh_small with enable counters (log $work/build.log)"
  verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 --trace \
    rtl/lint/waivers.vlt -DBN_PWR_VCD -f dv/top/mesh_small/tb.f dv/common/bn_clk_gate_count.sv \
    --top-module tb_mesh_small -Mdir "$work/obj" -o ../sim >"$work/build.log" 2>&1 \
    || fail "testbench build (see $work/build.log)"
  make -C "$work/obj" -f Vtb_mesh_small.mk -j "${COMPILE_JOBS:-1}" OPT_FAST=-O1 OPT_SLOW=-O0 \
    >>"$work/build.log" 2>&1 || fail "testbench compile (see $work/build.log)"
  [ -x "$work/sim" ] || fail "the build left no $work/sim"
fi

# Run the load and collect one count per gate instance
echo "run    pwr_load, $count_cycles cycles from cycle $count_start (log $work/sim.log)"
(cd "$work" && ./sim +test=pwr_load +scenario=pwr_load +seed=41 +count_start="$count_start" \
  +count_cycles="$count_cycles" +max_cycles=$((count_start + count_cycles + 20000)) \
  +vcd="$work/tile.vcd") >"$work/sim.log" 2>&1
grep -q "^TEST PASSED pwr_load" "$work/sim.log" || fail "load run did not pass (see $work/sim.log)"
grep "^enable_count " "$work/sim.log" >"$work/enables.txt"
[ -s "$work/enables.txt" ] || fail "no enable counts in the simulation log"

# Weigh each gate's enabled cycles by its flops and compare with every router flop always clocked
awk -v cycles="$count_cycles" -v target="$target_pct" -v mesh_tiles="$mesh_tiles" '
  FNR == NR { flops[$1] = $2; router[$1] = $3; if ($1 ~ /^ungated:/) { free_all += $2; free_router += $3 }
              else { gated_all += $2; gated_router += $3 }; next }
  {
    path = $2; sub(/\.u_enable_count$/, "", path)
    tile = path; sub(/\.u_tile\..*/, "", tile); sub(/.*\.u_tile\./, "", path)
    if (!(tile in tiles)) { tiles[tile] = 1; n++ }
    seen[tile, path] = 1
    if (!(path in flops)) { unknown++; print "no flop count for gate " path; next }
    on_all += flops[path] * $3; on_router += router[path] * $3
  }
  END {
    for (g in flops) if (g !~ /^ungated:/ && flops[g] > 0) for (t in tiles) if (!((t, g) in seen)) {
      missing++; print "no enable count for gate " g " in " t }
    if (n != mesh_tiles) print "counts from " n " tiles, not the " mesh_tiles " of the mesh"
    if (on_router == 0) print "no router clock gate was ever enabled"
    if (n != mesh_tiles || on_router == 0 || gated_router + free_router == 0 || unknown || missing) {
      print "ERROR"; exit 1
    }
    all_router = (gated_router + free_router) * cycles * n
    on_router += free_router * cycles * n
    all_tile = (gated_all + free_all) * cycles * n
    on_all += free_all * cycles * n
    printf "tiles %d, cycles %d, router flops %d (%d behind gates), tile flops %d\n", n, cycles,
      gated_router + free_router, gated_router, gated_all + free_all
    printf "router flop-cycles under enable  %.0f\n", on_router
    printf "router flop-cycles ungated       %.0f\n", all_router
    printf "router ratio                     %.2f%% (target %d%% or less)\n", 100 * on_router / all_router, target
    printf "whole tile ratio                 %.2f%%\n", 100 * on_all / all_tile
    exit (100 * on_router / all_router > target) ? 3 : 0
  }' "$work/flops.txt" "$work/enables.txt" | tee "$work/summary.txt"
status=${PIPESTATUS[0]}
[ "$status" -eq 1 ] && fail "a figure could not be obtained"
[ "$status" -eq 3 ] && fail "router ratio above ${target_pct}%"
[ "$status" -ne 0 ] && fail "combining the counts (status $status)"
echo "enable-count done, summary in $work/summary.txt"
