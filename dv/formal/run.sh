#!/usr/bin/env bash
# =============================================================================
# run.sh : run every formal proof and summarize
# =============================================================================
# usage: dv/formal/run.sh [NAME_PATTERN]
# FORMAL_ALL=1 also runs the tasks that are not on by default.
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
pattern=${1:-.}
build=${BUILD_DIR:-$root/build/formal}
limit=600
if [[ -n ${FORMAL_ALL:-} ]]; then
  limit=3600
fi
limit=${FORMAL_TIMEOUT:-$limit}

# yosys-abc hangs with a long TMPDIR
export TMPDIR=/tmp

mkdir -p "$build"
: > "$build/results.txt"

for tool in sby yosys yosys-abc yices-smt2 bitwuzla; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL missing tool: $tool"
    echo "0 passed, 1 failed"
    exit 1
  fi
done

# ---------------------------------------------------------------------------
# Start every proof file, each with its own tasks in parallel
# ---------------------------------------------------------------------------
# At most JOBS files run at once, because the limit of a proof is wall time
# and a proof that shares its core with many others can miss it.
declare -a jobs=()
declare -A workdirs=()
max_running=${JOBS:-$(nproc)}
running=0

cd "$here"
for sby_file in *.sby; do
  name=${sby_file%.sby}
  [[ $name =~ $pattern ]] || continue
  if [[ -n ${FORMAL_ALL:-} ]]; then
    tasks=$(sby --dumptasks "$sby_file" 2> /dev/null)
  else
    tasks=$(sby --dumpdefaults "$sby_file" 2> /dev/null)
  fi
  if [[ -z $tasks ]]; then
    workdirs[$name]="$build/$name"
    args=(-f -d "$build/$name" "$sby_file")
  else
    workdirs[$name]=""
    for task in $tasks; do
      workdirs[$name]+="$build/${name}_$task "
    done
    args=(-f --prefix "$build/$name" "$sby_file" $tasks)
  fi
  # Results of an earlier run must not stand in for this one
  rm -rf ${workdirs[$name]} "$build/$name.rc" "$build/$name.time"
  if [[ $running -ge $max_running ]]; then
    wait -n
    running=$((running - 1))
  fi
  (
    start=$SECONDS
    SLOT_FIRST=1 "$root/dv/with_slot.sh" timeout "$limit" sby "${args[@]}" > "$build/$name.log" 2>&1
    echo "$?" > "$build/$name.rc"
    echo "$((SECONDS - start))" > "$build/$name.time"
  ) &
  running=$((running + 1))
  jobs+=("$name")
done
wait

if [[ ${#jobs[@]} -eq 0 ]]; then
  echo "no proof matched '$pattern'"
  echo "0 passed, 1 failed"
  exit 1
fi

# ---------------------------------------------------------------------------
# One verdict per task
# ---------------------------------------------------------------------------
# A task passes only with a PASS status and at least one assertion in its
# model, so an error, an undecided proof or an empty one fails. The exit
# code of sby covers all tasks of a file, so only a time-out (124) counts.
passed=0
failed=0
for name in "${jobs[@]}"; do
  rc=$(cat "$build/$name.rc" 2> /dev/null || echo missing)
  seconds=$(cat "$build/$name.time" 2> /dev/null || echo '?')
  for dir in ${workdirs[$name]}; do
    task=$(basename "$dir")
    status=$(awk 'NR == 1 { print $1 }' "$dir/status" 2> /dev/null)
    asserts=$(grep -c 'cell \$assert' "$dir/model/design_prep.il" 2> /dev/null)
    if [[ $rc != 124 && $rc != missing && $status == PASS && ${asserts:-0} -gt 0 ]]; then
      verdict=PASS
      passed=$((passed + 1))
    else
      verdict=FAIL
      failed=$((failed + 1))
    fi
    printf '%-4s %-24s %4ss  rc=%-3s status=%-8s assertions=%s\n' "$verdict" "$task" \
      "$seconds" "$rc" "${status:-none}" "${asserts:-0}" | tee -a "$build/results.txt"
  done
done

echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
