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
. scripts/common.sh
build_root=${BUILD_DIR:-build}
run_list=$build_root/test/runs.txt
cores=$(nproc)
jobs=${JOBS:-$cores}
test_timeout=${TEST_TIMEOUT:-600}
mesh_lock=${MESH_LOCK:-/tmp/bn_mesh444.lock}
verilator_flags=(--cc --exe --main --timing --assert -Wall -Wno-fatal -j 2 rtl/lint/waivers.vlt)

# Build coverage models in a folder of their own, with line and cover-property counts.
# COVERAGE=1 counts in every selected testbench, and a list of names only in those.
[ "${COVERAGE:-}" = 1 ] && run_list=$build_root/coverage/runs.txt
counted() {
  [ "${COVERAGE:-}" = 1 ] || [[ " ${COVERAGE:-} " == *" $1 "* ]]
}
tb_dir() {
  if counted "$1"; then echo "$build_root/coverage/$1"; else echo "$build_root/test/$1"; fi
}
coverage_flags=()
coverage_checks=()
use_counters() {
  if counted "$1"; then
    coverage_flags=(--coverage-line --coverage-user)
    coverage_checks=(-f dv/coverage/cover.f)
    verilator_flags+=("${coverage_flags[@]}")
  fi
}

# Full-size testbenches take several GB each. Only one of them builds at a time per lock
# (MESH_LOCK).
full_size=" mesh noc_elab_full "
locked=" mesh noc_elab_full "

# Compile the models of these testbenches at -O0, the tile library excepted. Their runs are
# short, so -O1 would cost more in the build than it saves in the runs.
brief_runs=" noc_elab noc_elab_z4 noc_elab_full tile_rate "

# Largest builds first, so that they overlap the many small ones. The builds that take the lock
# run one after another in a lane of their own, so that none holds a build slot while it waits.
# Put noc_elab_z4 after mesh_small, whose tile library it links.
build_order=" mesh noc_elab_full mesh_small tile_rate noc_elab_z4 noc_elab noc "

# List a file list's sources with its -f includes expanded
expand_list() {
  local line
  while read -r line; do
    case "$line" in
      -f\ *) expand_list "${line#-f }" ;;
      *) echo "$line" ;;
    esac
  done <"$1"
}

# Print the CPU seconds of the finished children of this script's process. It reads the
# process's own counts, because a command substitution starts with none.
child_cpu() {
  local stat
  read -r -a stat </proc/$$/stat
  echo $(((stat[15] + stat[16]) / $(getconf CLK_TCK)))
}

# Build bn_tile once as a library with its bound checkers, and write a file list that
# uses the library's wrapper in its place. The wrapper gets the tile's parameters, which
# Verilator leaves out, and stops the run if the tier passes other values.
build_tile_lib() {
  local dir=$1 work=$2 params lib
  params=$(grep -o '^-GMESH_[XYZ]=[0-9]*' "$dir/tile.f" | tr '\n' ' ')

  # Share the library among the testbenches of one run that list the same tile sources. The
  # full-size builds already hold the mesh lock, and the library's own lock covers the others.
  lib=$(dirname "$work")/tile_$(expand_list "$dir/tile.f" | md5sum | cut -c1-12)
  exec 8>"$lib.lock"
  flock 8
  if [ -n "${BN_RUN_ID:-}" ] && [ "$(cat "$lib/run_id" 2>/dev/null)" = "$BN_RUN_ID" ]; then
    echo "reused the tile library in $lib"
  else
    rm -rf "$lib"
    verilator --cc --lib-create bn_tile --timing --assert -Wall -Wno-fatal -j 2 rtl/lint/waivers.vlt "${coverage_flags[@]}" \
      -f "$dir/tile.f" "${coverage_checks[@]}" --top-module bn_tile -Mdir "$lib" || return 1
    echo "verilated the tile library after $((SECONDS - start)) s"

    # Keep the library's models after their final blocks in coverage builds. The coverage file is
    # written after final, and reads the counters that the delete would have freed.
    if [ "${#coverage_flags[@]}" -gt 0 ]; then
      sed -i 's/^\( *\)delete handlep__V;$/\1(void)handlep__V;/' "$lib/bn_tile.cpp"
    fi
    make -C "$lib" -f Vbn_tile.mk -j "$compile_jobs" OPT_FAST=-O1 OPT_SLOW=-O0 || return 1
    echo "${BN_RUN_ID:-}" >"$lib/run_id"
    echo "built the tile library after $((SECONDS - start)) s"
  fi
  flock -u 8

  # Add the parameters and their check to the wrapper
  local x y z
  read -r x y z < <(sed 's/-GMESH_[XYZ]=//g' <<<"$params")
  awk -v x="$x" -v y="$y" -v z="$z" '
    /^module bn_tile \(/ && !done {
      print "module bn_tile #("
      print "    parameter int unsigned MESH_X = " x ","
      print "    parameter int unsigned MESH_Y = " y ","
      print "    parameter int unsigned MESH_Z = " z ","
      print "    parameter logic [31:0] MAP_BASE = 32'"'"'h80000000"
      print ") ("
      done = 1
      next
    }
    /^endmodule/ {
      print "    initial begin"
      print "        if (MESH_X != " x " || MESH_Y != " y " || MESH_Z != " z ")"
      print "            $fatal(1, \"bn_tile library built for " x "x" y "x" z "\");"
      print "    end"
    }
    { print }' "$lib/bn_tile.sv" >"$work/bn_tile_lib.sv"

  # Drop the binds into bn_tile, which live inside the library
  awk '/^bind bn_tile / { skip = 1 } !skip { print } skip && /^\);/ { skip = 0 }' \
    rtl/chk/bn_binds.sv >"$work/bn_binds_top.sv"

  # Swap the tile and its binds for the wrapper, the filtered binds and the library
  expand_list "$dir/tb.f" | sed -e "s#^rtl/top/bn_tile.sv\$#$work/bn_tile_lib.sv#" \
    -e "s#^rtl/chk/bn_binds.sv\$#$work/bn_binds_top.sv#" >"$work/tb_lib.f"
  echo "$(cd "$lib" && pwd)/libbn_tile.a" >>"$work/tb_lib.f"

  # Stop if tb.f no longer reaches either file, because the tile would then be built twice
  local swapped
  for swapped in "$work/bn_tile_lib.sv" "$work/bn_binds_top.sv"; do
    if ! grep -qxF "$swapped" "$work/tb_lib.f"; then
      echo "ERROR: $dir/tb.f does not list the file that $swapped replaces"
      return 1
    fi
  done
  echo "wrote $work/tb_lib.f from $dir/tb.f"
}

# List the objects of the generated makefile's classes in one or more lists
classes() {
  awk -v lists="^$2 \\+=" '$0 ~ lists { list = 1; next } list && /^  / { print $1 ".o"; next }
    { list = 0 }' "$1"/*_classes.mk | sort | tr '\n' ' '
}

# Compile the Verilator runtime objects once per set of compile commands, and copy them into
# every build that compiles them with the same commands. RUNTIME_CACHE names the folder.
share_runtime() {
  local obj=$1 makefile=$2 objects key cache object
  objects=$(classes "$obj" 'VM_GLOBAL_(FAST|SLOW)')
  key=$({
    verilator --version
    c++ --version
    make -C "$obj" -f "$makefile" -n -B OPT_FAST=-O1 OPT_SLOW=-O0 $objects | grep -v '^make'
  } | md5sum | cut -c1-12)
  cache=${RUNTIME_CACHE:-$build_root/runtime}/$key
  mkdir -p "$cache"
  exec 6>"$cache.lock"
  flock 6
  if [ ! -f "$cache/done" ]; then
    make -C "$obj" -f "$makefile" OPT_FAST=-O1 OPT_SLOW=-O0 $objects || return 1
    for object in $objects; do
      cp "$obj/$object" "$cache/" || return 1
    done
    touch "$cache/done"
  fi
  for object in $objects; do
    cp "$cache/$object" "$obj/" || return 1
  done
  echo "took the runtime objects from $cache"
  flock -u 6
}

# Verilate one testbench and compile it with the project's optimization levels
build_one() {
  local dir=$1 name work top obj log start status waited compile_jobs=2 groups=2 list tb_objs tb_rules headers fast=-O1
  name=$(basename "$dir")
  [[ "$brief_runs" == *" $name "* ]] && fast=-O0
  work=$(tb_dir "$name")
  top=tb_$name
  obj=$work/obj
  log=$work/build.log
  use_counters "$name"
  mkdir -p "$work"
  rm -f "$work/sim"

  # Split the generated C++ of the top-level builds into more compile units than jobs.
  # Each unit reads the whole model header once, so one file per unit costs more.
  case "$dir" in
    dv/top/*) compile_jobs=3 groups=6 ;;
  esac
  if [[ "$full_size" == *" $name "* ]]; then
    compile_jobs=${FULL_JOBS:-4}
    groups=16
  fi
  [ "$compile_jobs" -gt "$cores" ] && compile_jobs=$cores
  echo "build  $name"
  start=$SECONDS
  (
    # Build below the priority of the runs and proofs, whose time limits are in wall time. The
    # locked builds are the longest chain, so they run above the other builds.
    if [[ "$locked" == *" $name "* ]]; then
      renice -n 5 -p "$BASHPID" >/dev/null
      echo "wait for $mesh_lock"
      flock 9
      echo "took the mesh lock after $((SECONDS - start)) s"
    else
      renice -n 10 -p "$BASHPID" >/dev/null
    fi
    list=$dir/tb.f
    if [ -f "$dir/tile.f" ]; then
      build_tile_lib "$dir" "$work" || exit 1
      list=$work/tb_lib.f
    fi
    # Add the plan's cover points where the build has the package they use
    checks=()
    expand_list "$list" | grep -qx rtl/bn_pkg.sv && checks=("${coverage_checks[@]}")
    verilator "${verilator_flags[@]}" --output-groups "$groups" -f "$list" "${checks[@]}" --top-module "$top" \
      -Mdir "$obj" -o ../sim \
      || exit 1
    echo "verilated after $((SECONDS - start)) s"

    # Compile the testbench's own modules at -O0. Verilator inlines their scenario tasks into
    # one coroutine of over 100,000 lines, which takes ten times longer at -O1. These units
    # read the plain header, because the precompiled one is valid only at its own -O level.
    tb_objs=$(cd "$obj" && {
      grep -l "^#include \"V${top}_tb_" "V${top}"_vm_classes_[0-9]*.cpp
      ls "V${top}"_tb_*.cpp | grep -v Slow
    } 2>/dev/null | sed 's/\.cpp$/.o/' | sort -u | tr '\n' ' ')
    tb_rules=()
    if [ -n "$tb_objs" ]; then
      tb_rules=(--eval="$tb_objs: override OPT_FAST := -O0"
        --eval="$tb_objs: override VK_PCH_I_FAST := -include V${top}__pch.h")
    fi
    # Build the precompiled headers first, because a target-specific -O0 would otherwise also
    # reach a header that make builds as a prerequisite of a testbench unit. Where every fast
    # unit, support units such as the DPI glue included, is a testbench unit, which reads the
    # plain header, no unit reads the fast one, and an
    # empty file stands in for it only because make lists it as a prerequisite.
    headers=("V${top}__pch.h.slow.gch")
    if [ -z "$(comm -23 <(classes "$obj" 'VM_(CLASSES|SUPPORT)_FAST' | xargs -n1) <(xargs -n1 <<<"$tb_objs" | sort))" ]; then
      : >"$obj/V${top}__pch.h.fast.gch"
    else
      headers+=("V${top}__pch.h.fast.gch")
    fi
    make -C "$obj" -f "V$top.mk" OPT_FAST="$fast" OPT_SLOW=-O0 "${headers[@]}" || exit 1
    share_runtime "$obj" "V$top.mk" || exit 1
    make -C "$obj" -f "V$top.mk" -j "$compile_jobs" OPT_FAST="$fast" OPT_SLOW=-O0 "${tb_rules[@]}"
  ) 9>>"$mesh_lock" >"$log" 2>&1
  status=$?
  waited=$(sed -n 's/^took the mesh lock after \([0-9]*\) s$/, \1 s of it waiting for the lock/p' "$log")
  if [ "$status" -eq 0 ] && [ -x "$work/sim" ]; then
    echo "built  $name in $((SECONDS - start)) s$waited, $(child_cpu) s of CPU"
  else
    rm -f "$work/sim"
    echo "build FAILED $name after $((SECONDS - start)) s, exit $status (see $log)"
  fi
}

# Run one tests.txt line and record the verdict
run_one() {
  local name=$1 test=$2
  shift 2
  local work
  work=$(tb_dir "$name")
  local out=$work/$test
  local sim=$work/sim verdict status start=$SECONDS
  rm -f "$out.log" "$out.result"
  if counted "$name"; then
    rm -f "$out.dat"
    set -- "$@" "+verilator+coverage+file+$test.dat"
  fi
  if [ ! -x "$sim" ]; then
    echo "FAIL testbench did not build" >"$out.result"
  else
    (cd "$work" && BN_ROOT="$root" timeout "$test_timeout" ./sim "$@") >"$out.log" 2>&1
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
  echo "$(cut -c1-4 "$out.result") $name/$test in $((SECONDS - start)) s, $(child_cpu) s of CPU"
}

# Build one testbench, reporting on stderr, then pass its lines of the run list on to the runs.
# Each line is written alone, so that lines of testbenches built at once never interleave.
build_and_list() {
  build_one "$1" >&2
  awk -v tb="$(basename "$1")" '$1 == tb { print; fflush() }' "$run_list"
}

case "${1:-}" in
  --build) build_and_list "$2"; exit 0 ;;
  --run) set -f; set -- $2; run_one "$@"; exit 0 ;;
esac

# Stop at once if a tool is missing
for tool in verilator ${OBJCACHE:-}; do
  if ! command -v "$tool" >/dev/null; then
    echo "ERROR: $tool is not on PATH; the tests cannot run without it"
    echo "0 passed, 1 failed"
    exit 1
  fi
done

# Select testbenches and tests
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
read_known || exit 2

# Build the locked testbenches one at a time and the others JOBS at a time, largest first, and
# run JOBS tests at a time, each as soon as its testbench is built. Clear old verdicts first, so
# that a run cut short by a failed or killed build fails.
mkdir -p "$(dirname "$run_list")"
printf '%s\n' "${runs[@]}" >"$run_list"
for run in "${runs[@]}"; do
  read -r name test _ <<<"$run"
  rm -f "$(tb_dir "$name")/$test.result"
done
ordered=()
for name in $build_order; do
  dir=${seen[$name]:-}
  [ -n "$dir" ] && [[ " ${dirs[*]} " == *" $dir "* ]] && ordered+=("$dir")
done
for dir in "${dirs[@]}"; do
  [[ " ${ordered[*]} " == *" $dir "* ]] || ordered+=("$dir")
done
lane=()
others=()
for dir in "${ordered[@]}"; do
  if [[ "$locked" == *" $(basename "$dir") "* ]]; then lane+=("$dir"); else others+=("$dir"); fi
done
export BN_RUN_ID="$$.$(date +%s)"
echo "== building ${#ordered[@]} testbenches and running ${#runs[@]} tests, $jobs at a time"
{
  printf '%s\n' "${lane[@]}" | xargs -r -I{} "$0" --build {} &
  printf '%s\n' "${others[@]}" | xargs -r -P "$jobs" -I{} "$0" --build {}
  wait
} | xargs -d '\n' -r -P "$jobs" -I{} "$0" --run {}

# Summarize
pass=0
fail=0
known_fail=0
echo "== results"
for run in "${runs[@]}"; do
  read -r name test _ <<<"$run"
  result=$(cat "$(tb_dir "$name")/$test.result" 2>/dev/null || echo "FAIL no result recorded")
  key=$name/$test
  if [ "$result" = PASS ]; then
    pass=$((pass + 1))
    [ -n "${known[$key]:-}" ] && echo "PASS   $key (listed as known failing; remove it from $known_file)"
  elif [ -n "${known[$key]:-}" ]; then
    known_fail=$((known_fail + 1))
    echo "KNOWN  $key: ${result#FAIL } [known failing: ${known[$key]}]"
  else
    fail=$((fail + 1))
    echo "FAILED $key: ${result#FAIL } (log $(tb_dir "$name")/$test.log)"
  fi
done
echo "$known_fail known failing"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
