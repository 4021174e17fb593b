#!/usr/bin/env bash
# Testbench build and regression runner
#
# Every folder under dv/ with a tests.txt is a testbench: tb.f lists its sources,
# tb_<folder> is its top module, and each tests.txt line is one run. Set TESTS to
# a space-separated list of <tb> or <tb>/<test> to run a subset. Set TEST_LISTS to
# "tests.txt tests_full.txt" to add the runs that are too slow for every landing.
set -u -o pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 2
build_dir=${BUILD_DIR:-build}/test
jobs=${JOBS:-4}
test_timeout=${TEST_TIMEOUT:-600}
known_file=dv/known_failing.txt
mesh_lock=/tmp/bn_mesh444.lock
verilator_flags=(--cc --exe --main --timing --assert -Wall -Wno-fatal -j 2 rtl/lint/waivers.vlt)

# Full-size testbenches take several GB each, so only one builds on the machine at a time
full_size=" mesh noc_elab_full "

# Largest builds first, so that they overlap the many small ones
build_order=" mesh noc_elab_full mesh_small noc_elab noc "

# Verilate one testbench and compile it with the project's optimization levels
build_one() {
  local dir=$1 name top obj log start status compile_jobs=2 groups=2
  name=$(basename "$dir")
  top=tb_$name
  obj=$build_dir/$name/obj
  log=$build_dir/$name/build.log
  mkdir -p "$build_dir/$name"
  rm -f "$build_dir/$name/sim"

  # Split the generated C++ of the top-level builds into more compile units than jobs.
  # Each unit reads the whole model header once, so one file per unit costs more.
  case "$dir" in
    dv/top/*) compile_jobs=3 groups=6 ;;
  esac
  if [[ "$full_size" == *" $name "* ]]; then
    compile_jobs=${FULL_JOBS:-4}
    groups=16
  fi
  echo "build  $name"
  start=$SECONDS
  (
    if [[ "$full_size" == *" $name "* ]]; then
      echo "wait for $mesh_lock"
      flock 9
    fi
    verilator "${verilator_flags[@]}" --output-groups "$groups" -f "$dir/tb.f" --top-module "$top" \
      -Mdir "$obj" -o ../sim \
      && echo "verilated after $((SECONDS - start)) s" \
      && make -C "$obj" -f "V$top.mk" -j "$compile_jobs" OPT_FAST=-O1 OPT_SLOW=-O0
  ) 9>>"$mesh_lock" >"$log" 2>&1
  status=$?
  if [ "$status" -eq 0 ] && [ -x "$build_dir/$name/sim" ]; then
    echo "built  $name in $((SECONDS - start)) s"
  else
    rm -f "$build_dir/$name/sim"
    echo "build FAILED $name after $((SECONDS - start)) s, exit $status (see $log)"
  fi
}

# Run one tests.txt line and record the verdict
run_one() {
  local name=$1 test=$2
  shift 2
  local out=$build_dir/$name/$test
  local sim=$build_dir/$name/sim verdict status
  rm -f "$out.log" "$out.result"
  if [ ! -x "$sim" ]; then
    echo "FAIL testbench did not build" >"$out.result"
  else
    (cd "$build_dir/$name" && BN_ROOT="$root" timeout "$test_timeout" ./sim "$@") >"$out.log" 2>&1
    status=$?
    local passed failed
    passed=$(grep -c "^TEST PASSED $test\$" "$out.log")
    failed=$(grep -c "^TEST FAILED $test" "$out.log")
    if [ "$status" -eq 124 ]; then
      verdict="FAIL timed out after ${test_timeout}s"
    elif [ "$failed" -ne 0 ]; then
      verdict="FAIL $(grep -m1 "^TEST FAILED $test" "$out.log" | sed 's/^TEST FAILED [^ ]* *//')"
    elif [ "$passed" -ne 1 ]; then
      verdict="FAIL no single TEST PASSED line (exit $status)"
    elif [ "$status" -ne 0 ]; then
      verdict="FAIL exit status $status after TEST PASSED"
    else
      verdict="PASS"
    fi
    echo "$verdict" >"$out.result"
  fi
  echo "$(cut -c1-4 "$out.result") $name/$test"
}

# Build one testbench, then run its lines of the run list
build_and_run() {
  local name
  name=$(basename "$1")
  build_one "$1"
  awk -v tb="$name" '$1 == tb' "$build_dir/runs.txt" \
    | xargs -d '\n' -r -P "$jobs" -I{} "$0" --run {}
}

case "${1:-}" in
  --build) build_one "$2"; exit 0 ;;
  --testbench) build_and_run "$2"; exit 0 ;;
  --run) set -f; set -- $2; run_one "$@"; exit 0 ;;
esac

# Select testbenches and tests
selected() {
  local key=$1 name=${1%%/*} pattern
  [ -z "${TESTS:-}" ] && return 0
  for pattern in $TESTS; do
    [ "$pattern" = "$key" ] || [ "$pattern" = "$name" ] && return 0
  done
  return 1
}

test_lists=${TEST_LISTS:-tests.txt}
find_args=()
for list in $test_lists; do
  find_args+=(${find_args:+-o} -name "$list")
done
mapfile -t tb_dirs < <(find dv \( "${find_args[@]}" \) -printf '%h\n' | sort -u)
declare -A seen
dirs=()
runs=()
for dir in "${tb_dirs[@]}"; do
  name=$(basename "$dir")
  if [ -n "${seen[$name]:-}" ]; then
    echo "ERROR: testbench name $name used by $dir and ${seen[$name]}"
    exit 2
  fi
  seen[$name]=$dir
  want=0
  for list in $test_lists; do
    [ -f "$dir/$list" ] || continue
    while read -r test args; do
      case "$test" in '' | '#'*) continue ;; esac
      if selected "$name/$test"; then
        runs+=("$name $test $args")
        want=1
      fi
    done <"$dir/$list"
  done
  [ "$want" -eq 1 ] && dirs+=("$dir")
done

if [ "${#runs[@]}" -eq 0 ]; then
  echo "ERROR: no tests selected"
  echo "0 passed, 1 failed"
  exit 1
fi

# Read the known-failing list
declare -A known
if [ -f "$known_file" ]; then
  while read -r key reason; do
    case "$key" in ''|'#'*) continue ;; esac
    if [ -z "$reason" ]; then
      echo "ERROR: $known_file entry $key has no reason"
      exit 2
    fi
    known[$key]=$reason
  done <"$known_file"
fi

# Build each testbench, largest first, and run its tests as soon as it is built.
# Clear old verdicts first, so that a run cut short by a failed or killed build fails.
mkdir -p "$build_dir"
printf '%s\n' "${runs[@]}" >"$build_dir/runs.txt"
for run in "${runs[@]}"; do
  read -r name test _ <<<"$run"
  rm -f "$build_dir/$name/$test.result"
done
ordered=()
for name in $build_order; do
  dir=${seen[$name]:-}
  [ -n "$dir" ] && [[ " ${dirs[*]} " == *" $dir "* ]] && ordered+=("$dir")
done
for dir in "${dirs[@]}"; do
  [[ " ${ordered[*]} " == *" $dir "* ]] || ordered+=("$dir")
done
echo "== building ${#ordered[@]} testbenches and running ${#runs[@]} tests, $jobs at a time"
printf '%s\n' "${ordered[@]}" | xargs -P "$jobs" -I{} "$0" --testbench {}

# Summarize
pass=0
fail=0
known_fail=0
echo "== results"
for run in "${runs[@]}"; do
  read -r name test _ <<<"$run"
  result=$(cat "$build_dir/$name/$test.result" 2>/dev/null || echo "FAIL no result recorded")
  key=$name/$test
  if [ "$result" = PASS ]; then
    pass=$((pass + 1))
    [ -n "${known[$key]:-}" ] && echo "PASS   $key (listed as known failing; remove it from $known_file)"
  elif [ -n "${known[$key]:-}" ]; then
    known_fail=$((known_fail + 1))
    echo "KNOWN  $key: ${result#FAIL } [known failing: ${known[$key]}]"
  else
    fail=$((fail + 1))
    echo "FAILED $key: ${result#FAIL } (log $build_dir/$name/$test.log)"
  fi
done
echo "$known_fail known failing"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
