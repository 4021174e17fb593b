#!/usr/bin/env bash
# Line, branch and cover-point coverage
set -u -o pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 2
. scripts/common.sh
build_dir=${BUILD_DIR:-build}/coverage
report_dir=$build_dir/report
status=0

# Stop at once if a tool is missing
for tool in verilator verilator_coverage python3; do
  if ! command -v "$tool" >/dev/null; then
    echo "ERROR: $tool is not on PATH; coverage cannot run without it"
    exit 1
  fi
done

# Take every unit testbench and the 2x2x4 mesh
testbenches=$(find dv/unit -name tests.txt -printf '%h\n' | xargs -n1 basename | sort | tr '\n' ' ')
testbenches="mesh_small $testbenches"
start=$SECONDS
echo "== coverage builds of $testbenches"

# Build and run them with coverage on. With --with-tests the same run is also make test, and
# the other testbenches are built without counters.
test_status=0
if [ "${1:-}" = --with-tests ]; then
  COVERAGE="$testbenches" scripts/run_tests.sh
  test_status=$?
  run_list=${BUILD_DIR:-build}/test/runs.txt
else
  if ! COVERAGE=1 TESTS="$testbenches" scripts/run_tests.sh; then
    echo "coverage FAILED: a coverage run failed (see above)"
    status=1
  fi
  run_list=$build_dir/runs.txt
fi

# Require a coverage file from every run, except from runs known to fail
read_known || exit 1
data_files=()
while read -r name test _; do
  [[ " $testbenches " == *" $name "* ]] || continue
  dat=$build_dir/$name/$test.dat
  if [ -s "$dat" ]; then
    data_files+=("$dat")
  elif [ -n "${known[$name/$test]:-}" ]; then
    echo "KNOWN  no coverage file from $name/$test [known failing: ${known[$name/$test]}]"
  else
    echo "coverage FAILED: no coverage file from $name/$test ($dat)"
    status=1
  fi
done <"$run_list"
if [ "${#data_files[@]}" -eq 0 ]; then
  echo "coverage FAILED: no coverage file was written"
  exit 1
fi

# Merge the runs
echo "== merging ${#data_files[@]} coverage files after $((SECONDS - start)) s"
mkdir -p "$report_dir"
if ! verilator_coverage --write "$build_dir/merged.dat" "${data_files[@]}" >"$report_dir/merge.log" 2>&1; then
  cat "$report_dir/merge.log"
  echo "coverage FAILED: verilator_coverage could not merge the runs"
  exit 1
fi

# Annotate the product RTL for review of the misses
rm -rf "$report_dir/annotated"
verilator_coverage --annotate "$report_dir/annotated" --annotate-min 1 "$build_dir/merged.dat" \
  >"$report_dir/annotate.log" 2>&1 || echo "WARNING: annotation failed (see $report_dir/annotate.log)"

# Summarize and judge
echo "== summary (uncovered points in $report_dir/uncovered.txt)"
if ! python3 scripts/coverage_report.py "$build_dir/merged.dat" dv/coverage/exclusions.txt \
    dv/coverage/cover_points.txt "$known_file" "$build_dir" "$report_dir"; then
  status=1
fi

if [ "$status" -eq 0 ]; then
  echo "coverage PASSED after $((SECONDS - start)) s"
else
  echo "coverage FAILED after $((SECONDS - start)) s"
fi
[ "$test_status" -eq 0 ] && exit "$status"
echo "test FAILED (see the results above)"
exit 1
