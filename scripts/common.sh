# Shared test selection and known-failing list

known_file=dv/known_failing.txt
declare -A known

# Match <testbench>/<test> against TESTS, a list of testbenches and single tests
selected() {
  local key=$1 name=${1%%/*} pattern
  [ -z "${TESTS:-}" ] && return 0
  for pattern in $TESTS; do
    [ "$pattern" = "$key" ] || [ "$pattern" = "$name" ] && return 0
  done
  return 1
}

# Read the known-failing list into known, keyed <testbench>/<test> or formal/<proof>
read_known() {
  local key reason
  [ -f "$known_file" ] || return 0
  while read -r key reason; do
    case "$key" in '' | '#'*) continue ;; esac
    if [ -z "$reason" ]; then
      echo "ERROR: $known_file entry $key has no reason"
      return 1
    fi
    known[$key]=$reason
  done <"$known_file"
}
