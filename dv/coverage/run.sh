#!/usr/bin/env bash
# =============================================================================
# run.sh : coverage of the test list in Verilator
# =============================================================================
# usage: dv/coverage/run.sh [LIST]
# BUILD_DIR, JOBS and TEST_TIMEOUT work as in dv/run_tests.sh.
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
list=${1:-$root/dv/tests/cases/tests.txt}
build=${BUILD_DIR:-$root/build/coverage}
jobs=${JOBS:-$(nproc)}
exclusions=$root/dv/coverage/exclusions.txt
plan=$root/doc/test_plan.rst
no_inline_tops=tb
start=$SECONDS

cd "$root"
rm -rf "$build/data" "$build/runs" "$build/merged.dat" "$build/annotated"
mkdir -p "$build/data" "$build/runs"
: > "$build/results.txt"

# -----------------------------------------------------------------------------
# Test list: one build per distinct top and source list
# -----------------------------------------------------------------------------
declare -A build_of=()
declare -A build_top=()
declare -A build_sources=()
declare -A build_runs=()
builds=()
while read -r name top sources seed plusargs; do
  [[ $top == c-program ]] && continue
  key="$top $sources"
  if [[ -z ${build_of[$key]:-} ]]; then
    id=$top
    [[ -n ${build_top[$id]:-} ]] && id=${top}_${#builds[@]}
    build_of[$key]=$id
    build_top[$id]=$top
    build_sources[$id]=$sources
    builds+=("$id")
  fi
  id=${build_of[$key]}
  build_runs[$id]+="$name $id $seed${plusargs:+ $plusargs}"$'\n'
done < <(grep -vE '^\s*(#|$)' "$list")

if [[ ${#builds[@]} -eq 0 ]]; then
  echo "no testbench in $list"
  echo "0 passed, 1 failed"
  exit 1
fi

# -----------------------------------------------------------------------------
# Build and run steps
# -----------------------------------------------------------------------------
# Testbench files carry no line coverage of their own. The top-level bench is
# built without inlining its functions and tasks, because inlining the nested
# test tasks grows its model twentyfold and the build past half an hour. Its
# test tasks write module variables, so IMPURE is waived. The unit benches
# keep the default, because they build quickly and the DPWM bench fails
# falsely without inlining.
printf '%s\n' '`verilator_config' 'coverage_off -file "dv/*"' \
  'coverage_off -file "*verilated_std.sv"' > "$build/coverage.vlt"

build_one() {
  local id=$1 top=$2 sources=$3 compile_jobs=$4
  local args=()
  local options=()
  IFS=',' read -r -a args <<< "$sources"
  [[ " $no_inline_tops " == *" $top "* ]] && options=(-Wno-IMPURE -fno-inline-funcs)
  rm -f "$build/$id/ok"
  mkdir -p "$build/$id"
  if verilator --binary --timing --assert -j "$compile_jobs" -Wno-fatal -Wno-lint -Wno-style \
    "${options[@]}" -O2 --x-assign unique --x-initial unique \
    --coverage-line --coverage-user -CFLAGS "-O2" --Mdir "$build/$id/obj" \
    --top-module "$top" -o sim "$build/coverage.vlt" "${args[@]}" \
    > "$build/$id/compile.log" 2>&1; then
    touch "$build/$id/ok"
  fi
}

# One job per test: name build seed plusargs
run_one() {
  local name=$1 id=$2 seed=$3
  shift 3
  local log=$build/runs/$name.log
  local data=$build/data/$name.dat
  local plusargs=()
  local word
  for word in "$@"; do
    [[ $word == +random_init ]] || plusargs+=("$word")
  done
  local begin=$SECONDS
  local rc=2
  local summary="build failed, see $build/$id/compile.log"
  if [[ -f $build/$id/ok ]]; then
    timeout "${TEST_TIMEOUT:-900}" "$build/$id/obj/sim" +verilator+seed+"$seed" \
      +verilator+rand+reset+2 +verilator+coverage+file+"$data" "${plusargs[@]}" > "$log" 2>&1
    rc=$?
    summary=$(grep -E '^([A-Za-z_]+: )?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
    summary=${summary:-no summary line}
    [[ -f $data ]] || summary="$summary, no coverage data"
  fi
  local verdict=FAIL
  if [[ $rc -eq 0 && $summary =~ ' 0 failed'$ && -f $data ]]; then
    verdict=PASS
  fi
  printf '%s run %-28s %4ss  rc=%-3s %s\n' "$verdict" "$name" "$((SECONDS - begin))" "$rc" \
    "$summary"
  echo "$name $((SECONDS - begin))" >> "$build/times.new"
}
export -f run_one
export build

# Longest runs first, from the times of the previous run
by_time() {
  if [[ -f $build/times.txt ]]; then
    awk 'NR == FNR { t[$1] = $2; next } { print ((t[$1] == "") ? 1e9 : t[$1]), $0 }' \
      "$build/times.txt" - | sort -s -k1,1nr | cut -d' ' -f2-
  else
    cat
  fi
}

# -----------------------------------------------------------------------------
# Builds in parallel, each one's runs queued as soon as it is built
# -----------------------------------------------------------------------------
rm -f "$build/times.new"
{
  declare -A build_pid=()
  for id in "${builds[@]}"; do
    count=$(grep -c . <<< "${build_runs[$id]}")
    compile_jobs=2
    [[ $count -gt 4 ]] && compile_jobs=$jobs
    build_one "$id" "${build_top[$id]}" "${build_sources[$id]}" "$compile_jobs" < /dev/null &
    build_pid[$!]=$id
  done
  for _ in "${builds[@]}"; do
    wait -n -p done_pid
    id=${build_pid[$done_pid]}
    echo "built $id in $((SECONDS - start))s$([[ -f $build/$id/ok ]] || echo ', FAILED')" >&2
    printf '%s' "${build_runs[$id]}" | by_time
  done
} | xargs -r -P "$jobs" -L 1 bash -c 'run_one "$@"' _ | tee -a "$build/results.txt"
sort -k1,1 -u "$build/times.new" > "$build/times.txt" 2> /dev/null
echo "runs finished in $((SECONDS - start))s"

# -----------------------------------------------------------------------------
# Merge and report on rtl/ only
# -----------------------------------------------------------------------------
expected=$(for id in "${builds[@]}"; do printf '%s' "${build_runs[$id]}"; done | grep -c .)
ran=$(grep -c ' run ' "$build/results.txt")
if [[ $ran -ne $expected ]]; then
  echo "FAIL run count: $ran of $expected runs reported" | tee -a "$build/results.txt"
fi

shopt -s nullglob
data_files=("$build"/data/*.dat)
if [[ ${#data_files[@]} -gt 0 ]] &&
  verilator_coverage --write "$build/merged.dat" "${data_files[@]}" > "$build/merge.log" 2>&1; then
  verilator_coverage --annotate "$build/annotated" "$build/merged.dat" >> "$build/merge.log" 2>&1
  python3 "$root/dv/coverage/report.py" "$build/merged.dat" "$exclusions" "$plan" "$root/rtl" \
    > "$build/report.txt" 2>&1
  cat "$build/report.txt"
  grep -E '^(PASS|FAIL) ' "$build/report.txt" >> "$build/results.txt"
else
  cat "$build/merge.log" 2> /dev/null
  echo "FAIL merge of ${#data_files[@]} data files" | tee -a "$build/results.txt"
fi
for total in line branch; do
  grep -qE "^(PASS|FAIL) $total total" "$build/results.txt" ||
    echo "FAIL $total total: no figure" | tee -a "$build/results.txt"
done

pass=$(grep -c '^PASS' "$build/results.txt")
fail=$(grep -c '^FAIL' "$build/results.txt")
echo "coverage step took $((SECONDS - start))s"
echo "$pass passed, $fail failed"
[[ $fail -eq 0 && $pass -gt 0 ]]
