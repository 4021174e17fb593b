#!/usr/bin/env bash
# Mutant runner
#
# Usage: [MUTANTS="M01 M02"] [JOBS=3] scripts/mutants_run.sh [--ci] [--no-baseline]
set -u -o pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 2
table=dv/mutants/mutants.tsv
work=${BUILD_DIR:-build}/mutants
jobs=${JOBS:-3}
ci=0
no_baseline=""
for arg in "$@"; do
  case "$arg" in
    --ci) ci=1 ;;
    --no-baseline) no_baseline=1 ;;
  esac
done

if [ ! -f "$table" ]; then
  echo "ERROR: $table is missing; run make mutants-draw first"
  exit 2
fi
case "$work" in /*) ;; *) work=$root/$work ;; esac

# Find the faulted line: the recorded line if it still holds the old text, else
# the one whole line in the file that does. Print nothing if neither exists.
locate() {
  local file=$1 line=$2 old=$3 count
  [ -f "$file" ] || return 0
  if [ "$(sed -n "${line}p" "$file")" = "$old" ]; then
    echo "$line"
    return 0
  fi
  count=$(grep -cxF -- "$old" "$file")
  [ "$count" -eq 1 ] && grep -nxF -- "$old" "$file" | cut -d: -f1
  return 0
}

# Read the verdict of one test in a tree
result_of() {
  cat "$1/build/test/${2%%/*}/${2#*/}.result" 2>/dev/null || echo "FAIL no result"
}

# Read the verdict of one test without the fault. make ci passes --no-baseline, because its test
# step runs the same tests on the same tree and fails if one fails, so there only a test listed
# as known failing is taken to fail.
baseline_of() {
  if [ -z "$no_baseline" ]; then
    result_of "$work/base" "$1"
  elif grep -q "^$1 " dv/known_failing.txt; then
    echo "FAIL listed in dv/known_failing.txt"
  else
    echo PASS
  fi
}

# Apply one fault to its own copy of the snapshot, build and run; print the verdict
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 tests=$6
  local copy=$work/$id target result test kill="" other=""
  for test in $tests; do
    result=$(baseline_of "$test")
    if [ "$result" != PASS ]; then
      printf '%s\tno baseline\t%s fails without the fault: %s\n' "$id" "$test" "${result#FAIL }"
      return
    fi
  done
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r "$work/base/rtl" "$work/base/dv" "$work/base/scripts" "$copy/"
  target=$(locate "$copy/$file" "$line" "$old")
  if [ -z "$target" ]; then
    printf '%s\tline gone\t%s no longer holds the old text exactly once\n' "$id" "$file"
    return
  fi

  # Swap exactly one line, reading the texts from the environment to keep backslashes
  NEW="$new" awk -v n="$target" 'NR == n { print ENVIRON["NEW"]; next } { print }' \
    "$work/base/$file" >"$copy/$file"
  if cmp -s "$work/base/$file" "$copy/$file"; then
    printf '%s\tno build\tthe fault leaves %s unchanged\n' "$id" "$file"
    return
  fi

  # Run every listed test; any failure other than a build error or time-out is a kill
  (cd "$copy" && BUILD_DIR=build JOBS=1 TESTS="$tests" TEST_TIMEOUT=${TEST_TIMEOUT:-600} \
    scripts/run_tests.sh) >"$copy/run.log" 2>&1
  for test in $tests; do
    result=$(result_of "$copy" "$test")
    case "$result" in
      PASS) ;;
      "FAIL testbench did not build") other=${other:-"no build\tsee $copy/build/test/${test%%/*}/build.log"} ;;
      "FAIL timed out"*) other=${other:-"timed out\t$test: ${result#FAIL }"} ;;
      "FAIL no result") other=${other:-"no result\tsee $copy/run.log"} ;;
      *) kill=${kill:-"$test: ${result#FAIL }"} ;;
    esac
  done
  if [ -n "$kill" ]; then
    printf '%s\tkilled\t%s\n' "$id" "$kill"
  elif [ -n "$other" ]; then
    printf '%s\t%b\n' "$id" "$other"
  else
    printf '%s\tsurvived\t%s pass with the fault at line %s\n' "$id" "$tests" "$target"
  fi
}
export -f run_one locate result_of baseline_of
export work no_baseline

# Let the baseline and every fault build share one set of Verilator runtime objects
export RUNTIME_CACHE=$work/runtime

# Select rows
selected=$(awk -F'\t' -v want="${MUTANTS:-}" -v ci="$ci" '
  NR > 1 && (want == "" || index(" " want " ", " " $1 " ")) && (!ci || $8 == "yes")' "$table")
if [ -z "$selected" ]; then
  echo "ERROR: no mutants selected"
  echo "0 passed, 1 failed"
  exit 1
fi
tests=$(cut -f6 <<<"$selected" | tr ' ' '\n' | sort -u | tr '\n' ' ')

# Snapshot the tree once, so every fault and its baseline see the same sources
echo "== snapshot into $work/base"
mkdir -p "$work"
rm -rf "$work/base"
mkdir -p "$work/base"
cp -r rtl dv scripts "$work/base/"

# Run each test once without a fault; a fault cannot be judged against a failing test
echo "== baseline: $tests"
if [ -z "$no_baseline" ]; then
  (cd "$work/base" && BUILD_DIR=build JOBS="$jobs" TESTS="$tests" \
    TEST_TIMEOUT=${TEST_TIMEOUT:-600} scripts/run_tests.sh) >"$work/base/run.log" 2>&1
fi
for test in $tests; do
  echo "base   $test: $(baseline_of "$test")"
done

# Run the faults in parallel
echo "== running $(wc -l <<<"$selected") mutants, $jobs at a time"
while IFS=$'\t' read -r id file line old new test _; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done <<<"$selected" | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _ \
  | tee "$work/results.tsv"

# Judge each row: a kill passes, and a survivor passes only with a recorded proof or waiver
pass=0
fail=0
echo "== results"
while IFS=$'\t' read -r id _ _ _ _ test status _ reason; do
  verdict=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$work/results.tsv")
  detail=$(awk -F'\t' -v id="$id" '$1 == id { print $3 }' "$work/results.tsv")
  if [ "$verdict" = killed ]; then
    pass=$((pass + 1))
    echo "PASS   $id killed by $detail"
  elif [ "$verdict" = survived ] && [[ "$status" =~ ^(equivalent|waived)$ ]] && [ -n "$reason" ]; then
    pass=$((pass + 1))
    echo "PASS   $id survived $test, $status: $reason"
  else
    fail=$((fail + 1))
    echo "FAILED $id ${verdict:-no result}: $detail"
  fi
done <<<"$selected"

# Record each verdict in the status column, keeping recorded proofs and waivers
if [ "$ci" -eq 0 ]; then
  awk -F'\t' -v OFS='\t' 'NR == FNR { verdict[$1] = $2; next }
    FNR > 1 && ($1 in verdict) {
      keep = verdict[$1] != "killed" && ($7 == "equivalent" || $7 == "waived") && $9 != ""
      if (!keep) $7 = verdict[$1]
    }
    { print }' "$work/results.tsv" "$table" >"$work/table.tsv"
  cp "$work/table.tsv" "$table"
fi

echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
