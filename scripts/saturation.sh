#!/usr/bin/env bash
# Saturation sweeps on the mesh testbenches
#
# Runs every line of dv/top/*/tests_sat.txt (the 4x4x4 mesh and the 2x2x4 mesh_small);
# TESTS=mesh or TESTS=mesh_small picks one of them, as for make test.
set -u -o pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 2
test_dir=${BUILD_DIR:-build}/test
mkdir -p "$test_dir"
stamp=$test_dir/saturation.stamp
touch "$stamp"

# Run one sweep per pattern, each in five modes, through the test runner
TEST_LISTS=tests_sat.txt TEST_TIMEOUT=${TEST_TIMEOUT:-14400} scripts/run_tests.sh
status=$?

# Gather the rows of the runs just made into three tables per testbench: saturation by
# routing and selection, the router monitors, and link use per plane and axis
echo "== saturation tables (flits/cycle/node, latency in cycles)"
for list in dv/top/*/tests_sat.txt; do
  name=$(basename "$(dirname "$list")")
  logs=()
  for test in $(awk '!/^#/ && NF {print $1}' "$list"); do
    log=$test_dir/$name/$test.log
    [ "$log" -nt "$stamp" ] || continue
    if ! grep -q "^sat | pattern" "$log" || ! grep -q "^satmon | pattern" "$log" \
      || ! grep -q "^satlink | pattern" "$log"; then
      echo "$name/$test: no complete table in $log"
      status=1
      continue
    fi
    logs+=("$log")
  done
  [ "${#logs[@]}" -eq 0 ] && continue
  for table in sat satmon satlink; do
    echo "-- $name"
    grep -h -m1 "^$table | pattern" "${logs[0]}"
    grep -h "^$table | " "${logs[@]}" | grep -v "^$table | pattern"
  done
  grep -h "^sat LOSS\|^sat gain" "${logs[@]}"
done
exit "$status"
