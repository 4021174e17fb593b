#!/usr/bin/env bash
# Protocol model checks

set -u

root="$(cd "$(dirname "$0")/.." && pwd)"
model_dir="$root/dv/model/murphi"
build_dir="${MODEL_BUILD_DIR:-$root/build/model}"
time_limit="${MODEL_TIME_LIMIT:-300}"
failures=0

# Install rumur where apt can, then check the tools; a missing tool is a failure
if ! command -v rumur >/dev/null 2>&1 && command -v apt-get >/dev/null 2>&1; then
  echo "model: installing rumur"
  if [ "$(id -u)" -eq 0 ]; then
    apt-get install -y rumur >/dev/null 2>&1
  elif command -v sudo >/dev/null 2>&1; then
    sudo apt-get install -y rumur >/dev/null 2>&1
  fi
fi
for tool in rumur gcc timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "MODEL FAILED: $tool not found (install the rumur package)"
    exit 1
  fi
done

mkdir -p "$build_dir"

# Print the first error a checker reported, a safety error or a liveness miss
first_error() {
  local line
  line="$(grep -A2 'error trace for' "$1" | tail -n 1 | sed 's/^[[:space:]]*//')"
  if [ -z "$line" ]; then
    line="$(grep -m 1 -o 'liveness property .* violated' "$1")"
  fi
  echo "$line"
}

# Generate, compile and run one model; expect "clean" or a pattern of the error
run_model() {
  local name="$1" source="$2" flags="$3" expect="$4"
  local c_file="$build_dir/$name.c" binary="$build_dir/$name" log="$build_dir/$name.log"

  echo "model $name: generating"
  if ! rumur $flags --output "$c_file" "$source" >"$log" 2>&1; then
    echo "MODEL FAILED $name: rumur could not generate the checker"
    failures=$((failures + 1))
    return
  fi

  echo "model $name: compiling"
  if ! gcc -std=gnu11 -O2 -mcx16 -o "$binary" "$c_file" -lpthread >>"$log" 2>&1; then
    echo "MODEL FAILED $name: checker did not compile"
    failures=$((failures + 1))
    return
  fi

  echo "model $name: checking (limit ${time_limit}s)"
  local start=$SECONDS
  timeout "$time_limit" "$binary" >>"$log" 2>&1
  local status=$?
  local states
  states="$(grep -E '^[[:space:]]*[0-9]+ states, ' "$log" | tail -n 1)"
  states="${states#"${states%%[![:space:]]*}"}"

  if [ "$status" -eq 124 ]; then
    echo "MODEL FAILED $name: ran past ${time_limit}s"
    failures=$((failures + 1))
    return
  fi

  if [ "$expect" = "clean" ]; then
    if [ "$status" -eq 0 ] && grep -q "No error found" "$log"; then
      echo "MODEL PASSED $name: $states ($((SECONDS - start))s)"
    else
      echo "MODEL FAILED $name: $(first_error "$log")"
      echo "  trace in $log"
      failures=$((failures + 1))
    fi
  else
    if [ "$status" -ne 0 ] && first_error "$log" | grep -qE "$expect"; then
      echo "MODEL PASSED $name: fault found as expected: $(first_error "$log")"
    else
      echo "MODEL FAILED $name: expected the error \"$expect\", status $status"
      failures=$((failures + 1))
    fi
  fi
}

# Build a variant with one switch turned on
variant() {
  local source="$1" switch="$2" target="$3"
  sed "s/^  $switch: false;/  $switch: true;/" "$source" >"$target"
  if cmp -s "$source" "$target"; then
    echo "MODEL FAILED: switch $switch not found in $(basename "$source")"
    failures=$((failures + 1))
    return 1
  fi
}

order="$model_dir/bn_order.m"
id_list="$model_dir/bn_id_list.m"
pwr="$model_dir/bn_pwr.m"

# Shipped models must be free of errors
run_model bn_order "$order" "--deadlock-detection stuck" clean
run_model bn_id_list "$id_list" "" clean
# The power model ends quiet with every router off and nothing left to do, so
# stuck states are no error there; its liveness properties catch a real hang
run_model bn_pwr "$pwr" "--deadlock-detection off" clean

# Run the message model again with two resets and two epoch values, one
# transaction per initiator, so that an epoch is reused within a run
two_resets="$build_dir/bn_order_two_resets.m"
sed -e 's/^  NUM_EPOCH: 1;/  NUM_EPOCH: 2;/' -e 's/^  MAX_RESETS: 1;/  MAX_RESETS: 2;/' \
  -e 's/^  BUDGET: 2;/  BUDGET: 1;/' "$order" >"$two_resets"
if [ "$(diff "$order" "$two_resets" | grep -c '^>')" -ne 3 ]; then
  echo "MODEL FAILED bn_order_two_resets: constants not found in bn_order.m"
  failures=$((failures + 1))
else
  run_model bn_order_two_resets "$two_resets" "--deadlock-detection stuck" clean
fi

# Each earlier rule must still be caught, so the checks keep their teeth
if variant "$order" EARLY_SLVERR "$build_dir/bn_order_early_slverr.m"; then
  run_model bn_order_early_slverr "$build_dir/bn_order_early_slverr.m" \
    "--deadlock-detection stuck" "write performed after its response"
fi
if variant "$order" LOCAL_RECOVERY "$build_dir/bn_order_local_recovery.m"; then
  run_model bn_order_local_recovery "$build_dir/bn_order_local_recovery.m" \
    "--deadlock-detection stuck" "write (from before a reset )?performed after"
fi
if variant "$order" KEEP_SLICE "$build_dir/bn_order_keep_slice.m"; then
  run_model bn_order_keep_slice "$build_dir/bn_order_keep_slice.m" \
    "--deadlock-detection stuck" "slice answer with no request context"
fi
if variant "$id_list" NO_BYPASS "$build_dir/bn_id_list_no_bypass.m"; then
  run_model bn_id_list_no_bypass "$build_dir/bn_id_list_no_bypass.m" "" \
    "every live slot is on its list exactly once"
fi
if variant "$id_list" NO_PICK_STALL "$build_dir/bn_id_list_no_pick_stall.m"; then
  run_model bn_id_list_no_pick_stall "$build_dir/bn_id_list_no_pick_stall.m" "" \
    "released slot is not a complete slot of its ID"
fi

# Each rule of the power handshake must still be caught when it is undone
pwr_variant() {
  local switch="$1" expect="$2" source="${3:-$pwr}"
  local name
  name="bn_pwr_$(echo "$switch" | tr '[:upper:]' '[:lower:]')"
  if variant "$source" "$switch" "$build_dir/$name.m"; then
    run_model "$name" "$build_dir/$name.m" "--deadlock-detection off" "$expect"
  fi
}

# The cost sideband is off in the clean run to keep it within the time limit
pwr_cost="$build_dir/bn_pwr_cost.m"
sed 's/^  COST: false;/  COST: true;/' "$pwr" >"$pwr_cost"
if cmp -s "$pwr" "$pwr_cost"; then
  echo "MODEL FAILED: COST switch not found in bn_pwr.m"
  failures=$((failures + 1))
fi

pwr_variant EARLY_WITHDRAW "into a router that is isolated"
pwr_variant HOLD_NEEDS_CREDITS "all traffic is delivered|into a router that is isolated" "$pwr_cost"
pwr_variant HOLD_IGNORES_CREDIT "into a router that is isolated|credits not home"
pwr_variant EARLY_UP "without a credit|exceeds depth|credits conserved"
pwr_variant NI_NO_HOLD "flit sent into a router that is isolated"
pwr_variant EARLY_HOLD "flit sent into a router that is isolated"
pwr_variant HOLD_IGNORES_COST "cost entry sent into a router that is isolated" "$pwr_cost"
pwr_variant STALE_HOLD "into a router that is isolated"
pwr_variant KEEP_CREDITS "exceeds depth|credits conserved"
pwr_variant GATED_MISSES_DOWN "exceeds depth|credits conserved"
pwr_variant LEND_TO_SLEEPER "credit sent into a router that is isolated|credits not home"
pwr_variant WAIT_ALL_LINKS "all traffic is delivered|every waking router"
pwr_variant WAKE_PULSE "all traffic is delivered"
pwr_variant GATE_NEEDS_WAKE "flit lost in a clock-gated router"

if [ "$failures" -ne 0 ]; then
  echo "MODELS FAILED: $failures"
  exit 1
fi
echo "MODELS PASSED"
