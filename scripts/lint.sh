#!/usr/bin/env bash
# Lint every shipped build with Verilator and slang
set -u -o pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 2
log_dir=${BUILD_DIR:-build}/lint
mkdir -p "$log_dir"
status=0

# Verilator takes minutes per tier at full size, so it lints the tier and network at
# 2x2x2, which still holds every edge and neighbor case; slang checks the full size.
declare -A small=([bn_tile]="" [bn_tier]="-GMESH_X=2 -GMESH_Y=2" [bn_noc]="-GMESH_X=2 -GMESH_Y=2 -GMESH_Z=2")

for top in bn_tile bn_tier bn_noc; do
  # Run Verilator with every warning on
  echo "lint   verilator $top ${small[$top]}"
  # shellcheck disable=SC2086
  if ! verilator --lint-only -Wall rtl/lint/waivers.vlt -f "rtl/$top.f" --top-module "$top" ${small[$top]} \
      >"$log_dir/$top.verilator.log" 2>&1; then
    cat "$log_dir/$top.verilator.log"
    echo "lint   FAILED verilator $top"
    status=1
  fi

  # Run slang with warnings as errors
  echo "lint   slang $top"
  if ! slang -Werror -f "rtl/$top.f" --top "$top" \
      >"$log_dir/$top.slang.log" 2>&1 || ! grep -q "^Build succeeded" "$log_dir/$top.slang.log"; then
    cat "$log_dir/$top.slang.log"
    echo "lint   FAILED slang $top"
    status=1
  fi
done

# Lint the flat layout wrappers on the tier list. A wrapper uses one unit, so the parameters
# that the tier packages hold for the other units are waived for these builds only.
printf '%s\n' '`verilator_config' \
  'lint_off -rule UNUSEDPARAM -file "*rtl/top/bn_top_pkg.sv"' \
  'lint_off -rule UNUSEDPARAM -file "*rtl/ni/bn_ni_tgt_pkg.sv"' >"$log_dir/flat.vlt"
for wrapper in syn/flat/*_flat.sv; do
  top=$(basename "$wrapper" .sv)
  echo "lint   verilator $top"
  if ! verilator --lint-only -Wall rtl/lint/waivers.vlt "$log_dir/flat.vlt" -f rtl/bn_tier.f "$wrapper" \
      --top-module "$top" >"$log_dir/$top.verilator.log" 2>&1; then
    cat "$log_dir/$top.verilator.log"
    echo "lint   FAILED verilator $top"
    status=1
  fi

  echo "lint   slang $top"
  if ! slang -Werror -f rtl/bn_tier.f "$wrapper" --top "$top" \
      >"$log_dir/$top.slang.log" 2>&1 || ! grep -q "^Build succeeded" "$log_dir/$top.slang.log"; then
    cat "$log_dir/$top.slang.log"
    echo "lint   FAILED slang $top"
    status=1
  fi
done

# Compare the register header with the register block
echo "lint   register header"
if ! scripts/regs_check.sh; then
  echo "lint   FAILED register header"
  status=1
fi

[ "$status" -eq 0 ] && echo "lint   clean"
exit "$status"
