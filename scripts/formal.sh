#!/usr/bin/env bash
# SymbiYosys proofs
set -u -o pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 2
. scripts/common.sh
build_dir=${BUILD_DIR:-build}/formal
list=${FORMAL_LIST:-dv/formal/proofs.txt}
jobs=${FORMAL_JOBS:-3}
export TMPDIR=/tmp

# Require SymbiYosys, Yosys and every solver the proofs use
missing=0
for tool in sby yosys yosys-smtbmc yosys-abc yices-smt2; do
  if ! command -v "$tool" >/dev/null; then
    echo "ERROR: $tool is not on PATH; the proofs cannot run without it"
    missing=1
  fi
done
if [ "$missing" -ne 0 ]; then
  echo "0 passed, 1 failed"
  exit 1
fi

# Read the known-failing list
if ! read_known; then
  echo "0 passed, 1 failed"
  exit 1
fi

# Run one proof and record its verdict
run_one() {
  local sby=$1 task=$2 limit=$3
  local name=${sby%.sby}_$task
  local dir=$build_dir/$name
  local log=$build_dir/$name.log
  local start=$SECONDS
  echo "start  formal/$name (limit ${limit}s)"
  rm -rf "$dir"
  timeout "$limit" sby -f -d "$dir" "dv/formal/$sby" "$task" >"$log" 2>&1
  local rc=$?
  local verdict
  verdict=$(grep -o "DONE ([A-Z]*" "$log" | tail -1 | sed 's/DONE (//')
  if [ "$rc" -eq 124 ]; then
    verdict="TIMEOUT"
  elif [ -z "$verdict" ]; then
    verdict="ERROR"
  fi
  echo "$verdict $((SECONDS - start))" >"$dir.result"
  echo "done   formal/$name: $verdict after $((SECONDS - start))s"
}

mkdir -p "$build_dir"
proofs=()
while read -r sby task limit; do
  case "$sby" in ''|'#'*) continue ;; esac
  proofs+=("$sby $task $limit")
  rm -f "$build_dir/${sby%.sby}_$task.result"
done <"$list"

echo "== running ${#proofs[@]} proofs, $jobs at a time"
export -f run_one
export build_dir
printf '%s\n' "${proofs[@]}" | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _

# Summarize; anything but PASS fails
pass=0
fail=0
known_fail=0
echo "== results"
for proof in "${proofs[@]}"; do
  read -r sby task _ <<<"$proof"
  name=${sby%.sby}_$task
  key=formal/$name
  read -r verdict seconds <"$build_dir/$name.result" 2>/dev/null || verdict="ERROR"
  depth=$(grep -m1 -oE "depth [0-9]+" "$build_dir/$name/config.sby" 2>/dev/null || true)
  if grep -qx "mode prove" "$build_dir/$name/config.sby" 2>/dev/null; then
    depth="unbounded"
  fi
  if [ "$verdict" = PASS ]; then
    pass=$((pass + 1))
    echo "PASS   $key (${depth:-no depth}, ${seconds}s)"
    [ -n "${known[$key]:-}" ] && echo "       $key is listed as known failing; remove it from $known_file"
  elif [ -n "${known[$key]:-}" ]; then
    known_fail=$((known_fail + 1))
    echo "KNOWN  $key: $verdict [known failing: ${known[$key]}]"
  else
    fail=$((fail + 1))
    echo "FAILED $key: $verdict (log $build_dir/$name.log)"
    grep -E "failed assertion|Unreached cover|ERROR" "$build_dir/$name.log" | head -5
  fi
done
echo "$known_fail known failing"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
