#!/usr/bin/env bash
# Place and route the tile unit by unit with the stock OpenROAD flow
set -u -o pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
work=$(realpath -m "${BUILD_DIR:-$root/build}")/pnr
flow=${FLOW_HOME:-/opt/orfs/flow}
max_cells=${PNR_MAX_CELLS:-60000}
retime=${PNR_RETIME:-0}
export TMPDIR=/tmp

# Keep the detailed router's threads, and so its memory, within a shared machine
export NUM_CORES=${NUM_CORES:-3}
mkdir -p "$work"

if [ ! -f "$flow/Makefile" ]; then
  echo "ERROR: OpenROAD flow not found at $flow (set FLOW_HOME)"
  exit 1
fi
if [ ! -x /usr/bin/time ]; then
  echo "ERROR: /usr/bin/time not found, which measures each unit's run time and memory"
  exit 1
fi

# Take the units from units.txt, or the names in UNITS
known=$(awk '!/^#/ && NF { print $1 }' "$root/syn/units.txt")
units=${UNITS:-$known}

# Run one flow goal on one unit, under the command in timer if it is set
timer=()
run_flow() {
  local unit=$1 goal=$2 log=$3
  shift 3
  "${timer[@]}" make -C "$work/$unit" -f "$flow/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    WORK_HOME="$work/$unit" BN_TOP="$unit" "$@" "$goal" >>"$log" 2>&1
}

# Record one unit's result line, under the constraint files that timed it
summary=$work/summary.txt
budget_sums=$(cd "$root/syn" && md5sum bn_tile.sdc budgets.tsv loads.tsv | awk '{ printf "%s %s  ", $2, substr($1, 1, 12) }')
echo "pnr    timed under $budget_sums"
echo "# timed under $budget_sums" >"$summary"
printf '%-16s %7s %6s %5s %-6s %4s %8s %8s %10s %8s %8s %7s %6s  %s\n' unit cells macros util routed drc \
  setup_wc setup_bc tns_wc hold_wc hold_bc minutes gb result >>"$summary"
status=0
record() {
  printf '%-16s %7s %6s %5s %-6s %4s %8s %8s %10s %8s %8s %7s %6s  %s\n' "$@" >>"$summary"
  case "${14}" in
    pass) ;;
    *) status=1 ;;
  esac
}

# Reject names that units.txt does not hold
list=$work/units.txt
: >"$list"
for unit in $units; do
  if ! grep -qx "$unit" <<<"$known"; then
    echo "pnr    FAILED $unit: not a unit of syn/units.txt"
    record "$unit" - - - - - - - - - - - - "fail: unknown unit"
    units=$(tr ' ' '\n' <<<"$units" | grep -vx "$unit")
  fi
done

# Synthesize every unit and count its cells, macros, area and port bits
for unit in $units; do
  dir=$work/$unit
  mkdir -p "$dir"
  stat=$dir/reports/asap7/$unit/base/synth_stat.txt
  netlist=$dir/results/asap7/$unit/base/1_2_yosys.v
  if [ "$retime" = 1 ]; then
    echo "synth  $unit kept from the last run (PNR_RETIME=1)"
  else
    # Start from an empty work folder, because the flow reruns a step only when its input files
    # change and would otherwise keep a floorplan or placement made under older settings
    rm -rf "$dir/results" "$dir/logs" "$dir/reports" "$dir/objects"
    echo "synth  $unit (log $dir/synth.log)"
    : >"$dir/synth.log"
    if ! run_flow "$unit" synth "$dir/synth.log"; then
      grep -m3 "ERROR" "$dir/synth.log"
      rm -f "$stat"
    fi
  fi
  if [ ! -f "$stat" ] || [ ! -f "$netlist" ]; then
    echo "synth  FAILED $unit"
    printf '%-16s %8s %6s %10s %6s\n' "$unit" failed 0 0 0 >>"$list"
    continue
  fi
  cells=$(awk '/^=== / { n = 0 } $NF ~ /_ASAP7_|^fake/ && $1 ~ /^[0-9]+$/ { n += $1 } END { print n + 0 }' "$stat")
  macros=$(awk '/^=== / { n = 0 } $NF ~ /^fake/ && $1 ~ /^[0-9]+$/ { n += $1 } END { print n + 0 }' "$stat")
  area=$(awk '/Chip area/ { print $NF; exit }' "$stat")
  ports=$(awk '/^ *(input|output) / {
      if (match($0, /\[[0-9]+:[0-9]+\]/)) {
        split(substr($0, RSTART + 1, RLENGTH - 2), range, ":")
        n += range[1] - range[2] + 1
      } else n += 1
    } /^endmodule/ { exit } END { print n + 0 }' "$netlist")
  printf '%-16s %8s %6s %10s %6s\n' "$unit" "$cells" "$macros" "$area" "$ports" >>"$list"
done
sort -k2,2n -o "$list" "$list"
echo "units  by cell count (unit, cells, macros, area in um2, port bits)"
cat "$list"

# Lay out each unit from the smallest up
# A unit with many ports gets a lower utilization, so that its pins fit on the die edge at
# 0.12 um each (two tracks of M4 or M5 and some margin).
mapfile -t rows <"$list"
for row in "${rows[@]}"; do
  read -r unit cells macros area ports <<<"$row"
  dir=$work/$unit
  if [ "$cells" = failed ]; then
    record "$unit" - - - - - - - - - - - - "fail: no netlist"
    continue
  fi
  if [ "$cells" -gt "$max_cells" ]; then
    echo "pnr    SKIPPED $unit: $cells cells is over PNR_MAX_CELLS ($max_cells)"
    record "$unit" "$cells" "$macros" - - - - - - - - - - "fail: not run, over PNR_MAX_CELLS"
    continue
  fi
  utilization=$(awk -v area="$area" -v ports="$ports" 'BEGIN {
      side = ports * 0.12 / 4 + 4
      u = 100 * area / (side * side)
      if (u > 40) u = 40
      if (u < 5) u = 5
      printf "%d", u
    }')
  report_log=$dir/logs/asap7/$unit/base/6_report.log
  usage=$dir/usage.txt
  if [ "$retime" = 1 ]; then
    echo "pnr    $unit kept from the last run, timed again (PNR_RETIME=1)"
  else
    echo "pnr    $unit at $utilization % utilization with $NUM_CORES threads (log $dir/flow.log)"
    : >"$dir/flow.log"
    rm -f "$report_log" "$usage"
    timer=(/usr/bin/time -f '%e %M' -o "$usage")
    run_flow "$unit" "$report_log" "$dir/flow.log" CORE_UTILIZATION="$utilization"
    timer=()
  fi
  minutes=$(awk 'NF == 2 { printf "%.0f", $1 / 60 }' "$usage" 2>/dev/null)
  memory=$(awk 'NF == 2 { printf "%.1f", $2 / 1048576 }' "$usage" 2>/dev/null)
  if [ ! -f "$report_log" ] || [ ! -f "$dir/results/asap7/$unit/base/6_final.odb" ]; then
    grep -m3 "ERROR" "$dir/flow.log"
    echo "pnr    FAILED $unit: the flow stopped"
    record "$unit" "$cells" "$macros" "$utilization" - - - - - - - "${minutes:--}" "${memory:--}" \
      "fail: flow stopped"
    continue
  fi

  # Time the routed unit at each corner from the extracted parasitics
  : >"$dir/signoff.log"
  if ! run_flow "$unit" run "$dir/signoff.log" RUN_SCRIPT="$root/syn/signoff.tcl" RUN_LOG_NAME_STEM=signoff \
      || ! grep -q "^BN_SIGNOFF_DONE" "$dir/signoff.log"; then
    tail -5 "$dir/signoff.log"
    echo "pnr    FAILED $unit: no sign-off timing"
    record "$unit" "$cells" "$macros" "$utilization" - - - - - - - "${minutes:--}" "${memory:--}" \
      "fail: no sign-off timing"
    continue
  fi
  value() { awk -v key="$1" '$1 == key { print $2 }' "$dir/signoff.log"; }
  unrouted=$(value unrouted_nets)
  routed=$( [ "$unrouted" = 0 ] && echo yes || echo "no")
  drc=$(grep -o '"detailedroute__route__drc_errors": *[0-9]*' "$dir/logs/asap7/$unit/base/5_2_route.json" \
    | grep -o '[0-9]*$')
  result=pass
  if [ "$routed" != yes ]; then
    result="fail: ${unrouted:-?} nets unrouted"
  elif [ "${drc:-none}" != 0 ]; then
    result="fail: DRC ${drc:-count missing}"
  elif [ "$(value met)" != yes ]; then
    result="fail: timing"
  fi
  record "$unit" "$cells" "$macros" "$utilization" "$routed" "${drc:--}" "$(value setup_wc)" "$(value setup_bc)" \
    "$(value tns_wc)" "$(value hold_wc)" "$(value hold_bc)" "${minutes:--}" "${memory:--}" "$result"
  echo "pnr    done $unit: $result"
done

echo "pnr    results (worst setup and hold slack and TNS of setup in ps, run time, peak memory)"
cat "$summary"
if [ $status -ne 0 ]; then
  echo "pnr    FAILED: a unit did not run, did not finish, or missed routing, DRC or timing"
  exit 1
fi
echo "pnr    every unit routed, clean and met"
