#!/usr/bin/env bash
# Draw one-line RTL faults into dv/mutants/mutants.tsv
#
# Rows already in the table are kept; only units without rows are drawn, so a
# later draw adds rows and never moves earlier ones.
set -u -o pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 2
table=dv/mutants/mutants.tsv
per_unit=3

# Unit, its source files, and the test that should catch a fault in it
units=(
  "inport|rtl/router/bn_inport*.sv|router/router_stream"
  "route|rtl/router/bn_route.sv|route/route_balanced"
  "cost|rtl/router/bn_cost*.sv|router/router_balanced_cost"
  "alloc|rtl/router/bn_alloc*.sv|alloc/alloc_random"
  "xbar_out|rtl/router/bn_xbar_out*.sv|router/router_stream"
  "vlink|rtl/vlink/bn_vlink*.sv|vlink/load_full"
  "ni_init|rtl/ni/bn_ni_init*.sv|ni_init/ni_init_mix"
  "ni_tgt|rtl/ni/bn_ni_tgt*.sv|ni_tgt/ni_tgt_random_1"
  "pwr|rtl/pwr/bn_pwr*.sv|pwr/pwr_sleep_wake"
  "csr|rtl/csr/bn_csr*.sv|regs/regs_access"
)

# Fixed operator list, tried in this order on each drawn line
operators=(
  "==@!="
  "!=@=="
  "&&@||"
  "||@&&"
  " + 1'b1@ - 1'b1"
  " - 1'b1@ + 1'b1"
  " < @ <= "
  " > @ >= "
  " & @ | "
  " | @ & "
  "1'b1@1'b0"
  "1'b0@1'b1"
  " + @ - "
)

# Deterministic byte stream for shuf
random_source() {
  openssl enc -aes-256-ctr -pass pass:"bn-mutants-$1" -nosalt -pbkdf2 </dev/zero 2>/dev/null
}

# Lines a fault can go on: statements inside logic, not declarations or comments
candidates() {
  local kind=$1
  shift
  awk -v kind="$kind" '
    {
      match($0, /^ */)
      indent = RLENGTH
      line = $0
    }
    /^[[:space:]]*(\/\/|$)/ { next }
    inside && indent <= block_indent { inside = 0 }
    /^[[:space:]]*always_(ff|comb)/ { inside = 1; block_indent = indent; next }
    {
      assign = line ~ /^[[:space:]]*assign /
      if (!(inside || assign)) next
      if (line ~ /rst_n|^[[:space:]]*(logic|int|for |begin|end|default|else[[:space:]]*begin|unique|case)/) next
      control = line ~ /(if \(|\?|==|!=|&&|\|\|)/
      if (kind == "control" && !control) next
      if (kind == "data" && control) next
      print FILENAME "\t" FNR "\t" line
    }' "$@"
}

# Pick the first operator that applies and write the faulted line
mutate() {
  local text=$1 op old new
  for op in "${operators[@]}"; do
    old=${op%%@*}
    new=${op#*@}
    if [[ "$text" == *"$old"* ]]; then
      printf '%s' "${text/"$old"/"$new"}"
      return 0
    fi
  done
  if [[ "$text" =~ if\ \((.*)\)\ begin ]]; then
    printf '%s' "${text/"if (${BASH_REMATCH[1]})"/"if (!(${BASH_REMATCH[1]}))"}"
    return 0
  fi
  return 1
}

mkdir -p "$(dirname "$table")"
if [ ! -f "$table" ]; then
  printf 'id\tfile\tline\told\tnew\ttest\tstatus\tci\treason\n' >"$table"
fi
next_id=$(awk -F'\t' 'NR > 1 { n = substr($1, 2) + 0; if (n > m) m = n } END { print m + 1 }' "$table")
index=0

for entry in "${units[@]}"; do
  IFS='|' read -r unit pattern test <<<"$entry"
  index=$((index + 1))
  # shellcheck disable=SC2086
  files=$(ls $pattern 2>/dev/null)
  if [ -z "$files" ]; then
    echo "skip   $unit: no RTL yet"
    continue
  fi
  if ! grep -q "^${test#*/} " "dv/unit/${test%%/*}/tests.txt" 2>/dev/null \
      && ! grep -rq "^${test#*/} " dv/top/*/tests.txt 2>/dev/null; then
    echo "skip   $unit: test $test not written yet"
    continue
  fi
  # Count the unit's rows still in the table; a unit that lost rows to rewritten lines is topped up
  # shellcheck disable=SC2086
  have=$(awk -F'\t' 'NR == FNR { unit[$0] = 1; next } FNR > 1 && ($2 in unit)' \
    <(printf '%s\n' $files) "$table" | wc -l)
  if [ "$have" -ge "$per_unit" ]; then
    echo "keep   $unit: already drawn"
    continue
  fi
  need=$((per_unit - have))
  seed=$unit
  [ "$have" -gt 0 ] && seed=$unit-topup

  # Alternate units between two control lines and one, so half of all faults are control
  control_count=$(( index % 2 == 1 ? 2 : 1 ))
  [ "$control_count" -gt "$need" ] && control_count=$need
  drawn=0
  for kind in control data; do
    if [ "$kind" = control ]; then
      want=$control_count
    else
      want=$((need - control_count))
    fi
    # shellcheck disable=SC2086
    while IFS=$'\t' read -r file line text; do
      [ "$want" -eq 0 ] && break
      awk -F'\t' -v f="$file" -v l="$line" '$2 == f && $3 == l { found = 1 } END { exit !found }' \
        "$table" && continue
      new=$(mutate "$text") || continue
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\tdrawn\tno\t\n' "$next_id" "$file" "$line" "$text" "$new" "$test" >>"$table"
      echo "draw   M$(printf %02d "$next_id") $unit $kind $file:$line"
      next_id=$((next_id + 1))
      want=$((want - 1))
      drawn=$((drawn + 1))
    done < <(candidates "$kind" $files | shuf --random-source=<(random_source "$seed-$kind"))
  done
  [ "$drawn" -lt "$need" ] && echo "short  $unit: only $drawn lines could be faulted"
done

echo "table  $table: $(($(wc -l <"$table") - 1)) rows"
