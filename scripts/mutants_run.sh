#!/usr/bin/env bash
# Apply each drawn fault to a copy of the tree and run its test
#
# Set MUTANTS to a space-separated list of ids to run a subset.
set -u -o pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 2
table=dv/mutants/mutants.tsv
work=${BUILD_DIR:-build}/mutants
jobs=${JOBS:-4}

if [ ! -f "$table" ]; then
  echo "ERROR: $table is missing; run make mutants-draw first"
  exit 2
fi

# Run one fault; print its verdict
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$work/$id
  local current result
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv scripts "$copy/"
  current=$(sed -n "${line}p" "$copy/$file")
  if [ "$current" != "$old" ]; then
    echo "$id	line gone"
    return
  fi

  # Replace the line by line number, leaving every other line untouched
  awk -v n="$line" -v text="$new" 'NR == n { print text; next } { print }' \
    "$root/$file" >"$copy/$file"
  (cd "$copy" && BUILD_DIR=build JOBS=1 TESTS="$test" TEST_TIMEOUT=${TEST_TIMEOUT:-600} \
    scripts/run_tests.sh) >"$copy/run.log" 2>&1
  result=$(cat "$copy/build/test/${test%%/*}/${test#*/}.result" 2>/dev/null)
  case "$result" in
    "FAIL testbench did not build") echo "$id	no build" ;;
    PASS) echo "$id	survived" ;;
    FAIL*) echo "$id	killed (${result#FAIL })" ;;
    *) echo "$id	no result" ;;
  esac
}
export -f run_one
export root work

mkdir -p "$work"
selected=$(awk -F'\t' -v want="${MUTANTS:-}" 'NR > 1 && (want == "" || index(" " want " ", " " $1 " "))' "$table")
if [ -z "$selected" ]; then
  echo "ERROR: no mutants selected"
  exit 2
fi

echo "== running $(wc -l <<<"$selected") mutants"
while IFS=$'\t' read -r id file line old new test _; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done <<<"$selected" | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _ | tee "$work/results.tsv"

# Record each verdict in the status column
awk -F'\t' -v OFS='\t' 'NR == FNR { status[$1] = $2; next }
  FNR > 1 && ($1 in status) { $7 = status[$1] } { print }' "$work/results.tsv" "$table" >"$work/table.tsv"
cp "$work/table.tsv" "$table"

killed=$(grep -c "	killed" "$work/results.tsv")
survived=$(grep -c "	survived" "$work/results.tsv")
other=$(grep -vc "	killed\|	survived" "$work/results.tsv")
echo "$killed killed, $survived survived, $other not run (no build, line gone or no result)"
[ "$survived" -eq 0 ] && [ "$other" -eq 0 ]
