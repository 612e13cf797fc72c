#!/usr/bin/env bash
# =============================================================================
# controls.sh : run DPC proofs on copies with one-line faults
# =============================================================================
# usage: dv/formal/controls.sh [NAME_PATTERN]
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
pattern=${1:-.}
build=${BUILD_DIR:-$root/build/formal_controls}
jobs=${JOBS:-2}
limit=${FORMAL_TIMEOUT:-600}

# yosys-abc hangs with a long TMPDIR
export TMPDIR=/tmp

rm -rf "$build"
mkdir -p "$build"

# ---------------------------------------------------------------------------
# One control: copy the tree, apply the fault, prove with a deeper base case
# ---------------------------------------------------------------------------
# The helpers are left out, so a counterexample names the property that the
# fault breaks.
# A control is met when the proof ends with the expected status: FAIL for a
# counterexample from reset within the depth, UNKNOWN for a fault that only
# an induction step can reach. A PASS, an error or a time-out misses it.
run_control() {
  local index=$1 proof=$2 task=$3 depth=$4 expect=$5 file=$6 line=$7 old=$8 new=$9
  local tree=$build/${proof}_$index
  mkdir -p "$tree"
  (cd "$root" && tar cf - rtl dv/formal) | (cd "$tree" && tar xf -)
  if ! python3 "$root/dv/mutants/apply.py" "$tree/$file" "$line" "$old" "$new"; then
    printf '%-6s %-16s %s:%s line changed\n' MISSED "${proof}_$index" "$file" "$line"
    return
  fi
  if [[ $(diff "$root/$file" "$tree/$file" | grep -c '^>') -ne 1 ]]; then
    printf '%-6s %-16s fault is not one line\n' MISSED "${proof}_$index"
    return
  fi
  sed -i -e "s/^\(\([a-z0-9_]*: *\)\?depth\) .*/\1 $depth/" \
    -e 's/read_slang -D FORMAL /read_slang -D FORMAL -D FORMAL_NO_HELPER /' "$tree/dv/formal/$proof.sby"
  local args=(-f --prefix "$tree/run" "$proof.sby")
  local dir=$tree/run
  if [[ $task != - ]]; then
    args+=("$task")
    dir=$tree/run_$task
  fi
  (cd "$tree/dv/formal" && "$root/dv/with_slot.sh" timeout "$limit" sby "${args[@]}" > "$tree/sby.log" 2>&1)
  local status
  status=$(awk 'NR == 1 { print $1 }' "$dir/status" 2> /dev/null)
  local failed
  failed=$(grep -oE 'Assert failed in [^:]+: [a-z_]+' "$tree/sby.log" | awk '{print $NF}' |
    sort -u | paste -sd, -)
  local verdict=MISSED
  if [[ ${status:-none} == "$expect" ]]; then
    verdict=MET
  fi
  printf '%-6s %-16s status=%-8s expected=%-8s failed=%s\n' "$verdict" "${proof}_$index" \
    "${status:-none}" "$expect" "${failed:-none}"
}
export -f run_control
export root build limit

grep -vE '^\s*(#|$)' "$here/controls.tsv" | awk -F '\t' -v pattern="$pattern" \
  '$1 ~ pattern { printf "%d\t%s\n", NR, $0 }' |
  while IFS=$'\t' read -r index proof task depth expect file line old new; do
    printf '%s\0' "$index" "$proof" "$task" "$depth" "$expect" "$file" "$line" "$old" "$new"
  done | xargs -0 -r -n 9 -P "$jobs" bash -c 'run_control "$@"' _ | tee "$build/results.txt"

met=$(grep -c '^MET' "$build/results.txt")
missed=$(grep -vc '^MET' "$build/results.txt")
if [[ $((met + missed)) -eq 0 ]]; then
  echo "no control matched '$pattern'"
  exit 1
fi
echo "$met passed, $missed failed"
[[ $missed -eq 0 ]]
