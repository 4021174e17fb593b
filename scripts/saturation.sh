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

# Run one sweep per pattern, each in both modes, through the test runner
TEST_LISTS=tests_sat.txt TEST_TIMEOUT=${TEST_TIMEOUT:-3600} scripts/run_tests.sh
status=$?

# Gather the rows of the runs just made into one table
echo "== saturation tables (flits/cycle/node, latency in cycles)"
for list in dv/top/*/tests_sat.txt; do
  name=$(basename "$(dirname "$list")")
  header=0
  for test in $(awk '!/^#/ && NF {print $1}' "$list"); do
    log=$test_dir/$name/$test.log
    [ "$log" -nt "$stamp" ] || continue
    if ! grep -q "^sat | pattern" "$log"; then
      echo "$name/$test: no table in $log"
      status=1
      continue
    fi
    if [ "$header" -eq 0 ]; then
      echo "-- $name"
      grep -m1 "^sat | pattern" "$log"
      header=1
    fi
    grep "^sat | " "$log" | grep -v "^sat | pattern"
    grep "^sat LOSS\|^sat gain" "$log"
  done
done
exit "$status"
