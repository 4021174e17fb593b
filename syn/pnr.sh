#!/usr/bin/env bash
# Place and route one tile with the stock OpenROAD flow
set -u -o pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
work=$(realpath -m "${BUILD_DIR:-$root/build}")/pnr
flow=${FLOW_HOME:-/opt/orfs/flow}
export TMPDIR=/tmp
mkdir -p "$work"

if [ ! -f "$flow/Makefile" ]; then
  echo "ERROR: OpenROAD flow not found at $flow (set FLOW_HOME)"
  exit 1
fi

# Run every step through final reports
echo "pnr    bn_tile (log $work/flow.log)"
if ! make -C "$work" -f "$flow/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" \
    >"$work/flow.log" 2>&1; then
  tail -30 "$work/flow.log"
  echo "pnr    FAILED"
  exit 1
fi

# Show the sign-off figures
report=$work/reports/asap7/bn_tile/base/6_finish.rpt
if [ ! -f "$report" ]; then
  echo "pnr    FAILED: no final report"
  exit 1
fi
grep -iE "^(wns|tns|worst slack)|violation" "$report" | head -20
echo "pnr    done, reports in $work/reports/asap7/bn_tile/base"
