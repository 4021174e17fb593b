#!/usr/bin/env bash
# Saturation sweeps
set -u -o pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 2
. scripts/common.sh
build_root=${BUILD_DIR:-build}
test_dir=$build_root/test
jobs=${JOBS:-$(nproc)}
all_modes="balanced/cost balanced/buffer conventional/cost conventional/buffer xyz"
export TEST_TIMEOUT=${TEST_TIMEOUT:-14400}

# Expand a +sat_modes value into mode names
expand_modes() {
  case "$1" in
    all) echo "$all_modes" ;;
    both) echo "balanced/cost conventional/buffer" ;;
    balanced) echo "balanced/cost" ;;
    *) tr ',' ' ' <<<"$1" ;;
  esac
}

# Check the mode override
override=""
if [ -n "${SAT_MODES:-}" ]; then
  override=$(expand_modes "$SAT_MODES")
  for mode in $override; do
    if [[ " $all_modes " != *" $mode "* ]]; then
      echo "ERROR: unknown mode $mode in SAT_MODES (known: $all_modes)"
      exit 2
    fi
  done
fi

# Expand the selected lines into runs, one per mode when SAT_SPLIT=1
runs=()
manifest=()
benches=()
for list in dv/top/*/tests_sat.txt; do
  name=$(basename "$(dirname "$list")")
  while read -r test args; do
    case "$test" in '' | '#'*) continue ;; esac
    selected "$name/$test" || continue
    seed=$(grep -o '+seed=[0-9]*' <<<"$args" | cut -d= -f2)
    patterns=$(grep -o '+sat_patterns=[^ ]*' <<<"$args" | cut -d= -f2)
    modes=$(grep -o '+sat_modes=[^ ]*' <<<"$args" | cut -d= -f2)
    [ "$patterns" = all ] && patterns=uniform,transpose,hotspot
    modes=${override:-$(expand_modes "${modes:-both}")}
    if [ -z "$seed" ] || [ -z "$patterns" ]; then
      echo "ERROR: $list line $test gives no +seed or +sat_patterns"
      exit 2
    fi
    if [ "${SAT_SPLIT:-0}" = 1 ]; then
      groups=$modes
    else
      groups=$(tr ' ' ',' <<<"$modes")
    fi
    for group in $groups; do
      run=$test
      [ "${SAT_SPLIT:-0}" = 1 ] && run=${test}_${group//\//_}
      line=$(sed -e "s#+sat_modes=[^ ]*##" -e "s#+test=[^ ]*#+test=$run#" <<<"$args")
      runs+=("$name $run $line +sat_modes=$group")
      manifest+=("$name $test $run $seed $patterns $group")
    done
    [[ " ${benches[*]} " == *" $name "* ]] || benches+=("$name")
  done <"$list"
done
if [ "${#runs[@]}" -eq 0 ]; then
  echo "ERROR: no saturation run selected by TESTS=${TESTS:-}"
  exit 2
fi

# Read the known-failing list
read_known || exit 2

# Build each testbench, or take the built one with SAT_BUILD=0, and run JOBS sweeps at a time
mkdir -p "$test_dir"
printf '%s\n' "${runs[@]}" >"$test_dir/runs.txt"
for run in "${runs[@]}"; do
  read -r name test _ <<<"$run"
  rm -f "$test_dir/$name/$test.result" "$test_dir/$name/$test.log"
done
export BN_RUN_ID="$$.$(date +%s)"
echo "== saturation: ${#runs[@]} sweeps on ${benches[*]}, $jobs at a time"
for name in "${benches[@]}"; do
  if [ "${SAT_BUILD:-1}" = 0 ] && [ -x "$test_dir/$name/sim" ]; then
    echo "took the built $test_dir/$name/sim" >&2
    awk -v tb="$name" '$1 == tb' "$test_dir/runs.txt"
  else
    scripts/run_tests.sh --build "dv/top/$name"
  fi
done | xargs -d '\n' -r -P "$jobs" -I{} scripts/run_tests.sh --run {}

# Judge every run
status=0
for entry in "${manifest[@]}"; do
  read -r name test run _ <<<"$entry"
  result=$(cat "$test_dir/$name/$run.result" 2>/dev/null || echo "FAIL no result recorded")
  [ "$result" = PASS ] && continue
  if [ -n "${known[$name/$test]:-}" ]; then
    echo "KNOWN  $name/$run: ${result#FAIL } [known failing: ${known[$name/$test]}]"
  else
    echo "FAILED $name/$run: ${result#FAIL } (log $test_dir/$name/$run.log)"
    status=1
  fi
done

# Gather the tables of each testbench. Every mode and pattern of every run must give exactly
# one row of each table, and a row that does not parse fails the target.
reset_cfg=$(awk '/#define BN_NOC_COST_CFG_RESET/ { print $3 }' include/bn_noc_regs.h | tr -d 'uU')
if [ -z "$reset_cfg" ]; then
  echo "ERROR: no COST_CFG reset value in include/bn_noc_regs.h"
  exit 2
fi
for name in "${benches[@]}"; do
  printf '%s\n' "${manifest[@]}" | awk -v tb="$name" -v dir="$test_dir/$name" \
    -v reset_cfg="$reset_cfg" -v all_modes="$all_modes" '
    function trim(text) { gsub(/^ +| +$/, "", text); return text }
    function numeric(text) { return text ~ /^>?[0-9]+(\.[0-9]+)?$/ }
    function hex(text,   value, i) {
      value = 0
      text = tolower(text)
      sub(/^0x/, "", text)
      gsub(/_/, "", text)
      for (i = 1; i <= length(text); i++) value = value * 16 + index("0123456789abcdef", substr(text, i, 1)) - 1
      return value
    }
    function bad(message) { print "ERROR: " tb " " message; errors++ }
    function mode_of(routing, selection) { return routing == "xyz" ? "xyz" : routing "/" selection }
    function value_of(text) { sub(/^>/, "", text); return text + 0 }
    function cell(table, mode, pattern,   i, text, low, high, value, count) {
      text = ""
      count = 0
      for (i = 1; i <= seed_count[pattern]; i++) {
        if (!((table, mode, pattern, seed_list[pattern, i]) in store)) continue
        value = store[table, mode, pattern, seed_list[pattern, i]]
        text = text sprintf("%-7s", value)
        if (count == 0 || value_of(value) < low) low = value_of(value)
        if (count == 0 || value_of(value) > high) high = value_of(value)
        count++
      }
      if (count > 1) text = text sprintf("spread %5.3f", high - low)
      if (count == 0 && ((mode, pattern) in asked)) text = "missing"
      return text
    }
    function table_print(table, title, format,   m, p) {
      printf "-- %s: %s\n", tb, title
      printf "%-13s %-9s", "routing", "selection"
      for (p = 1; p <= pattern_total; p++)
        printf " | %-9s seeds %-17s", pattern_order[p], seeds_text(pattern_order[p])
      printf " |\n"
      for (m = 1; m <= mode_total; m++) {
        if (!(mode_order[m] in mode_seen)) continue
        split(mode_order[m], part, "/")
        printf "%-13s %-9s", part[1], mode_order[m] == "xyz" ? "fixed" : part[2]
        for (p = 1; p <= pattern_total; p++)
          printf " | %-33s", cell(table, mode_order[m], pattern_order[p])
        printf " |\n"
      }
    }
    function seeds_text(pattern,   i, text) {
      text = ""
      for (i = 1; i <= seed_count[pattern]; i++) text = text (i > 1 ? "," : "") seed_list[pattern, i]
      return text
    }
    function note_seed(pattern, seed,   i) {
      for (i = 1; i <= seed_count[pattern]; i++) if (seed_list[pattern, i] == seed) return
      seed_list[pattern, ++seed_count[pattern]] = seed
    }
    BEGIN {
      mode_total = split(all_modes, mode_order, " ")
      split("uniform transpose hotspot", known_patterns, " ")
    }
    $1 == tb {
      test = $2; run = $3; seed = $4; patterns = $5; group = $6
      log_file = dir "/" run ".log"
      clamp = int(hex(reset_cfg) / 256) % 256
      n_patterns = split(patterns, pattern_list, ",")
      n_modes = split(group, run_modes, ",")
      delete want
      for (p = 1; p <= n_patterns; p++) {
        note_seed(pattern_list[p], seed)
        used_pattern[pattern_list[p]] = 1
        for (m = 1; m <= n_modes; m++) {
          want[run_modes[m], pattern_list[p]] = 1
          asked[run_modes[m], pattern_list[p]] = 1
          mode_seen[run_modes[m]] = 1
        }
      }
      delete got
      lines = 0
      while ((getline text < log_file) > 0) {
        lines++
        if (text ~ /^saturation: COST_CFG [0-9a-fA-F]+ /) {
          split(text, word, " ")
          clamp = int(hex(word[3]) / 256) % 256
          continue
        }
        if (text !~ /^sat(mon|link)? \|/) {
          if (text ~ /^sat / && text !~ /^sat (LOSS|gain):/) bad("unparsed line in " log_file ": " text)
          continue
        }
        n = split(text, field, "|")
        kind = trim(field[1])
        pattern = trim(field[2])
        if (pattern == "pattern") continue
        mode = mode_of(trim(field[3]), trim(field[4]))
        if (!((mode, pattern) in want)) {
          bad("row for " mode " " pattern " not asked for in " log_file)
          continue
        }
        if (kind == "sat") {
          if (n != 8) { bad("unparsed line in " log_file ": " text); continue }
          for (i = 5; i <= 7; i++) {
            field[i] = trim(field[i])
            gsub(/ /, "", field[i])
            if (!numeric(field[i])) { bad("unparsed line in " log_file ": " text); next_line = 1 }
          }
          if (next_line) { next_line = 0; continue }
          if ((kind, mode, pattern) in got) bad("two sat rows for " mode " " pattern " in " log_file)
          got[kind, mode, pattern] = 1
          store["zero", mode, pattern, seed] = field[5]
          store["sat", mode, pattern, seed] = field[6]
          store["max", mode, pattern, seed] = field[7]
        } else if (kind == "satmon") {
          if (n != 21) { bad("unparsed line in " log_file ": " text); continue }
          for (i = 6; i <= 20; i++) {
            field[i] = trim(field[i])
            if (!numeric(field[i])) { bad("unparsed line in " log_file ": " text); next_line = 1 }
          }
          if (next_line) { next_line = 0; continue }
          step = trim(field[5])
          if ((kind, mode, pattern, step) in got) bad("two satmon rows for " mode " " pattern " " step " in " log_file)
          got[kind, mode, pattern, step] = 1
          got[kind, mode, pattern] = 1
          monitor[++monitor_total] = sprintf("%-13s %-9s %-9s %4s %-5s %4.2f | %5.3f %5.3f %5.1f %3d %5.3f | %5.2f %3d %3d %5.3f | %5.1f %3d %3d %6.4f",
            trim(field[3]), trim(field[4]), pattern, seed, step, field[6], field[8], field[9],
            field[10], field[12], field[13], field[14], field[15], clamp, field[16], field[17],
            field[18], field[19], field[20])
        } else {
          planes = n - 7
          if (planes < 1) { bad("unparsed line in " log_file ": " text); continue }
          step = trim(field[5])
          row = sprintf("%-13s %-9s %-9s %4s %-5s %4.2f |", trim(field[3]), trim(field[4]),
            pattern, seed, step, trim(field[6]))
          sum_x = sum_y = sum_z = weight_z = 0
          for (i = 7; i < n; i++) {
            if (split(trim(field[i]), use, " ") != 3 || !numeric(use[1]) || !numeric(use[2]) || !numeric(use[3])) {
              bad("unparsed line in " log_file ": " text)
              next_line = 1
            }
            row = row sprintf(" %5.3f %5.3f %5.3f |", use[1], use[2], use[3])

            # Weigh z by the vertical links that leave each plane, half as many in the end planes
            weight = (i == 7 || i == n - 1) ? 1 : 2
            sum_x += use[1]
            sum_y += use[2]
            sum_z += weight * use[3]
            weight_z += weight
          }
          if (next_line) { next_line = 0; continue }
          row = row sprintf(" %5.3f %5.3f %5.3f |", sum_x / planes, sum_y / planes, sum_z / weight_z)
          if (planes > plane_total) plane_total = planes
          got[kind, mode, pattern] = 1
          links[++link_total] = row
        }
      }
      close(log_file)
      if (lines == 0) bad("no log " log_file)
      for (p = 1; p <= n_patterns; p++)
        for (m = 1; m <= n_modes; m++)
          for (k = 1; k <= 3; k++) {
            kind = k == 1 ? "sat" : k == 2 ? "satmon" : "satlink"
            if (!((kind, run_modes[m], pattern_list[p]) in got))
              bad("no " kind " row for " run_modes[m] " " pattern_list[p] " in " log_file)
          }
    }
    END {
      pattern_total = 0
      for (p = 1; p <= 3; p++) if (known_patterns[p] in used_pattern) pattern_order[++pattern_total] = known_patterns[p]
      table_print("sat", "saturation load, flits/cycle/node (> where no step reached 3 x zero-load)")
      table_print("zero", "zero-load latency, cycles")

      # Compare balanced mode with cost selection against conventional mode with buffer level
      printf "-- %s: balanced routing with cost selection against conventional routing with buffer-level selection\n", tb
      for (p = 1; p <= pattern_total; p++) {
        pattern = pattern_order[p]
        for (i = 1; i <= seed_count[pattern]; i++) {
          seed = seed_list[pattern, i]
          if (!(("sat", "balanced/cost", pattern, seed) in store) ||
              !(("sat", "conventional/buffer", pattern, seed) in store)) continue
          ours = store["sat", "balanced/cost", pattern, seed]
          theirs = store["sat", "conventional/buffer", pattern, seed]
          printf "sat %s: %s seed %s, %s against %s (%+.1f %%)\n",
            value_of(ours) < value_of(theirs) ? "LOSS" : "gain", pattern, seed, ours, theirs,
            100 * (value_of(ours) - value_of(theirs)) / value_of(theirs)
        }
      }

      printf "-- %s: router monitors at the last step below saturation and the first at or above it\n", tb
      printf "%-13s %-9s %-9s %4s %-5s %4s | %5s %5s %5s %3s %5s | %5s %3s %3s %5s | %5s %3s %3s %6s\n",
        "routing", "selection", "pattern", "seed", "step", "load", "choic", "stale", "lag", "max",
        "diffs", "c mea", "max", "clp", "@clp", "sent", "p90", "max", "at 254"
      for (i = 1; i <= monitor_total; i++) print monitor[i]
      printf "-- %s: link use, flits per directed link and cycle (x, y and z per plane)\n", tb
      printf "%-13s %-9s %-9s %4s %-5s %4s |", "routing", "selection", "pattern", "seed", "step", "load"
      for (z = 0; z < plane_total; z++) printf " %-17s |", "z=" z ": x, y, z"
      printf " %-17s |\n", "mesh: x, y, z"
      for (i = 1; i <= link_total; i++) print links[i]
      if (errors) {
        printf "ERROR: %s: %d missing or unparsed rows\n", tb, errors
        exit 1
      }
    }' || status=1
done
echo "== saturation $([ "$status" -eq 0 ] && echo passed || echo FAILED)"
exit "$status"
