#!/usr/bin/env bash
# Place and route the tile unit by unit with the stock OpenROAD flow
set -u -o pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
work=$(realpath -m "${BUILD_DIR:-$root/build}")/pnr
flow=${FLOW_HOME:-/opt/orfs/flow}
max_cells=${PNR_MAX_CELLS:-35000}
export TMPDIR=/tmp
mkdir -p "$work"

if [ ! -f "$flow/Makefile" ]; then
  echo "ERROR: OpenROAD flow not found at $flow (set FLOW_HOME)"
  exit 1
fi

# Take the units from units.txt, or the names in UNITS
units=${UNITS:-$(awk '!/^#/ && NF { print $1 }' "$root/syn/units.txt")}

# Run one flow goal on one unit
run_flow() {
  local unit=$1 goal=$2 log=$3
  shift 3
  make -C "$work/$unit" -f "$flow/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    WORK_HOME="$work/$unit" BN_TOP="$unit" "$@" "$goal" >>"$log" 2>&1
}

# Synthesize every unit and count its cells, area and port bits
list=$work/units.txt
: >"$list"
for unit in $units; do
  dir=$work/$unit
  mkdir -p "$dir"
  echo "synth  $unit (log $dir/synth.log)"
  : >"$dir/synth.log"
  stat=$dir/reports/asap7/$unit/base/synth_stat.txt
  netlist=$dir/results/asap7/$unit/base/1_2_yosys.v
  if ! run_flow "$unit" synth "$dir/synth.log" || [ ! -f "$stat" ]; then
    grep -m3 "ERROR" "$dir/synth.log"
    echo "synth  FAILED $unit"
    printf '%-16s %8s %10s %6s\n' "$unit" failed 0 0 >>"$list"
    continue
  fi
  cells=$(awk '/^=== / { n = 0 } $NF ~ /_ASAP7_|^fake/ && $1 ~ /^[0-9]+$/ { n += $1 } END { print n + 0 }' "$stat")
  area=$(awk '/Chip area/ { print $NF; exit }' "$stat")
  ports=$(awk '/^ *(input|output) / {
      if (match($0, /\[[0-9]+:[0-9]+\]/)) {
        split(substr($0, RSTART + 1, RLENGTH - 2), range, ":")
        n += range[1] - range[2] + 1
      } else n += 1
    } /^ *\);/ { exit } END { print n + 0 }' "$netlist")
  printf '%-16s %8s %10s %6s\n' "$unit" "$cells" "$area" "$ports" >>"$list"
done
sort -k2,2n -o "$list" "$list"
echo "units  by cell count (unit, cells, area in um2, port bits)"
cat "$list"

# Lay out each unit from the smallest up
# A unit with many ports gets a lower utilization, so that its pins fit on the die edge at
# 0.12 um each (two tracks of M4 or M5 and some margin).
summary=$work/summary.txt
printf '%-16s %8s %-8s %6s %9s %9s %11s %9s %9s %9s\n' unit cells routed drc setup_wc wns_wc tns_wc setup_bc \
  hold_wc hold_bc >"$summary"
status=0
while read -r unit cells area ports; do
  dir=$work/$unit
  if [ "$cells" = failed ]; then
    printf '%-16s %8s %-8s\n' "$unit" - "no netlist" >>"$summary"
    status=1
    continue
  fi
  if [ "$cells" -gt "$max_cells" ]; then
    echo "pnr    SKIPPED $unit: $cells cells is over PNR_MAX_CELLS ($max_cells)"
    printf '%-16s %8s %-8s\n' "$unit" "$cells" skipped >>"$summary"
    status=1
    continue
  fi
  utilization=$(awk -v area="$area" -v ports="$ports" 'BEGIN {
      side = ports * 0.12 / 4 + 4
      u = 100 * area / (side * side)
      if (u > 40) u = 40
      if (u < 5) u = 5
      printf "%d", u
    }')
  echo "pnr    $unit at $utilization % utilization (log $dir/flow.log)"
  : >"$dir/flow.log"
  report_log=$dir/logs/asap7/$unit/base/6_report.log
  if ! run_flow "$unit" "$report_log" "$dir/flow.log" CORE_UTILIZATION="$utilization"; then
    grep -m3 "ERROR" "$dir/flow.log"
    echo "pnr    FAILED $unit"
    printf '%-16s %8s %-8s\n' "$unit" "$cells" failed >>"$summary"
    status=1
    continue
  fi

  # Time the routed unit at each corner from the extracted parasitics
  : >"$dir/signoff.log"
  if ! run_flow "$unit" run "$dir/signoff.log" RUN_SCRIPT="$root/syn/signoff.tcl" RUN_LOG_NAME_STEM=signoff \
      || ! grep -q "^BN_SIGNOFF_DONE" "$dir/signoff.log"; then
    tail -5 "$dir/signoff.log"
    echo "pnr    FAILED $unit: no sign-off timing"
    printf '%-16s %8s %-8s\n' "$unit" "$cells" "no timing" >>"$summary"
    status=1
    continue
  fi
  value() { awk -v key="$1" '$1 == key { print $2 }' "$dir/signoff.log"; }
  routed=$( [ "$(value unrouted_nets)" = 0 ] && echo yes || echo "no ($(value unrouted_nets))")
  drc=$(grep -o '"detailedroute__route__drc_errors": *[0-9]*' "$dir/logs/asap7/$unit/base/5_2_route.json" \
    | grep -o '[0-9]*$')
  printf '%-16s %8s %-8s %6s %9s %9s %11s %9s %9s %9s\n' "$unit" "$cells" "$routed" "${drc:-none}" \
    "$(value setup_wc)" "$(value wns_wc)" "$(value tns_wc)" "$(value setup_bc)" "$(value hold_wc)" \
    "$(value hold_bc)" >>"$summary"
  if [ "$routed" != yes ] || [ "${drc:-none}" != 0 ] || [ "$(value met)" != yes ]; then
    status=1
  fi
  echo "pnr    done $unit"
done <"$list"

echo "pnr    results (worst setup and hold slack, WNS and TNS of setup, in ps at each corner)"
cat "$summary"
if [ $status -ne 0 ]; then
  echo "pnr    FAILED: a unit was skipped, did not finish, or missed routing, DRC or timing"
  exit 1
fi
echo "pnr    every unit routed, clean and met"
