#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run the test list in parallel and summarize
# =============================================================================
# usage: dv/run_tests.sh [LIST] [NAME_PATTERN]
# SIM selects the simulator wrapper (default: the team simulator).
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
list=${1:-$root/dv/tests/cases/tests.txt}
pattern=${2:-.}
known=$root/dv/tests/cases/known_issues.txt
times=$root/dv/tests/cases/times.txt
build=${BUILD_DIR:-$root/build/test}
jobs=${JOBS:-$(nproc)}
sim=${SIM_RUN:-$root/tools/sim.sh}

mkdir -p "$build"
cd "$root"

# One job per list line: name top sources seed plusargs
run_one() {
  local name=$1 top=$2 sources=$3 seed=$4
  shift 4
  local log=$build/$name.log
  local args=()
  IFS=',' read -r -a args <<< "$sources"
  local start=$SECONDS
  local rc
  if [[ $top == c-program ]]; then
    mkdir -p "$build/$name"
    gcc -O2 -std=c99 -Wall -Wextra -o "$build/$name/program" "${args[@]}" -lm > "$log" 2>&1 &&
      dv/with_slot.sh timeout "${TEST_TIMEOUT:-900}" "$build/$name/program" "$seed" "$@" >> "$log" 2>&1
    rc=$?
  else
    # The seed column is the only seed of a line, and the testbench reads it as +SEED
    if [[ " $* " == *" +SEED="* ]]; then
      echo "line $name gives +SEED, which comes from the seed column only" > "$log"
      rc=2
    else
      dv/with_slot.sh timeout "${TEST_TIMEOUT:-900}" "$sim" "$top" "$build/$name" "$seed" "${args[@]}" "$@" \
        "+SEED=$seed" > "$log" 2>&1
      rc=$?
    fi
  fi
  local summary
  summary=$(grep -E '^([A-Za-z_]+: )?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  local verdict=FAIL
  if [[ $rc -eq 0 && -n $summary && $summary =~ ' 0 failed' ]]; then
    verdict=PASS
  fi
  printf '%-4s %-28s %4ss  rc=%-3s %s\n' "$verdict" "$name" "$((SECONDS - start))" "$rc" "${summary:-no summary line}"
}
export -f run_one
export build sim

# The pattern is matched against the test name alone. The longest lines of the
# last whole run start first, and a line without a figure before them.
grep -vE '^\s*(#|$)' "$list" | awk -v pattern="$pattern" '$1 ~ pattern' |
  awk -v times="$times" '
    BEGIN {
      while ((getline row < times) > 0) {
        split(row, word)
        if (word[1] !~ /^#/ && word[2] ~ /^[0-9]+$/) seconds[word[1]] = word[2]
      }
    }
    { printf "%d\t%d\t%s\n", ($1 in seconds) ? seconds[$1] : 1000000, NR, $0 }' |
  sort -t $'\t' -k1,1nr -k2,2n | cut -f 3- |
  xargs -r -P "$jobs" -L 1 bash -c 'run_one "$@"' _ | tee "$build/results.txt"

pass=$(grep -c '^PASS' "$build/results.txt")
fail=0
known_fail=0
while read -r verdict name _; do
  [[ $verdict == FAIL ]] || continue
  if [[ -f $known ]] && grep -qE "^$name(\s|$)" "$known"; then
    known_fail=$((known_fail + 1))
    echo "known issue, not counted: $name"
  else
    fail=$((fail + 1))
  fi
done < "$build/results.txt"

total=$(wc -l < "$build/results.txt")
if [[ $total -eq 0 ]]; then
  echo "no test matched '$pattern' in $list"
  exit 1
fi
echo "$pass passed, $fail failed"
[[ $fail -eq 0 ]]
