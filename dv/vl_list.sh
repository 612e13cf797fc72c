#!/usr/bin/env bash
# =============================================================================
# vl_list.sh : test list in Verilator, one build per testbench
# =============================================================================
# usage: dv/vl_list.sh [LIST] [NAME_PATTERN]
# BUILD_DIR, JOBS and TEST_TIMEOUT work as in dv/run_tests.sh. Every build
# carries line, branch and user coverage, so that make coverage reuses it.
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
list=${1:-$root/dv/tests/cases/tests.txt}
pattern=${2:-.}
known=$root/dv/tests/cases/known_issues.txt
build=${BUILD_DIR:-$root/build/verilator}
jobs=${JOBS:-$(nproc)}
start=$SECONDS

# The top-level benches are built without inlining their functions and tasks.
# With the nested test tasks inlined, one file of its model alone compiles
# for more than 15 minutes, against about one minute for the whole build
# without. Its test tasks write module variables, so IMPURE is waived.
no_inline_tops="tb tb_dpc"

cd "$root"
mkdir -p "$build/data" "$build/runs"
rm -f "$build"/data/*.dat "$build/results.txt" "$build/times.new"
: > "$build/results.txt"

# -----------------------------------------------------------------------------
# Test list: one build per distinct top and source list
# -----------------------------------------------------------------------------
declare -A build_of=()
declare -A build_top=()
declare -A build_sources=()
declare -A build_runs=()
builds=()
runs=()
while read -r name top sources seed plusargs; do
  [[ $name =~ $pattern ]] || continue
  if [[ $top == c-program ]]; then
    runs+=("$name c-program $seed $sources${plusargs:+ $plusargs}")
    continue
  fi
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

if [[ ${#builds[@]} -eq 0 && ${#runs[@]} -eq 0 ]]; then
  echo "no test matched '$pattern' in $list"
  exit 1
fi

# Largest build first, because the top-level bench is the longest step
ordered=()
while read -r _ id; do
  ordered+=("$id")
done < <(for id in "${builds[@]}"; do
  echo "$(grep -c . <<< "${build_runs[$id]}") $id"
done | sort -s -k1,1nr)

# -----------------------------------------------------------------------------
# Build and run steps
# -----------------------------------------------------------------------------
# Testbench files carry no line coverage of their own
printf '%s\n' '`verilator_config' 'coverage_off -file "dv/*"' \
  'coverage_off -file "*verilated_std.sv"' > "$build/coverage.vlt"

build_one() {
  local id=$1 top=$2 sources=$3 threads=$4
  local args=()
  local options=()
  IFS=',' read -r -a args <<< "$sources"
  [[ " $no_inline_tops " == *" $top "* ]] && options=(-Wno-IMPURE -fno-inline-funcs)
  rm -f "$build/$id/ok"
  mkdir -p "$build/$id"
  # The code that runs once (construction, initial values, coverage set-up)
  # stays unoptimized, as in Verilator's default, because it holds a third of
  # the C++ and takes longer to optimize than to run
  if verilator --binary --timing --assert -j "$threads" -Wno-fatal -Wno-lint -Wno-style \
    "${options[@]}" -O2 --x-assign unique --x-initial unique \
    --coverage-line --coverage-user -MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O2" --Mdir "$build/$id/obj" \
    --top-module "$top" -o sim "$build/coverage.vlt" "${args[@]}" \
    > "$build/$id/compile.log" 2>&1; then
    touch "$build/$id/ok"
  fi
}

# Each line's seed reaches both the simulator's random source (Verilator
# seed) and the top-level bench's own one (+SEED), unless the line gives
# +SEED itself, in which case the two must agree.
run_one() {
  local name=$1 id=$2 seed=$3
  shift 3
  local log=$build/runs/$name.log
  local data=$build/data/$name.dat
  local begin=$SECONDS
  local summary=""
  local rc=2
  if [[ $id == c-program ]]; then
    local sources=()
    IFS=',' read -r -a sources <<< "$1"
    shift
    data=""
    mkdir -p "$build/$name"
    gcc -O2 -std=c99 -Wall -Wextra -o "$build/$name/program" "${sources[@]}" -lm > "$log" 2>&1 &&
      dv/with_slot.sh timeout "${TEST_TIMEOUT:-900}" "$build/$name/program" "$seed" "$@" >> "$log" 2>&1
    rc=$?
  else
    local plusargs=()
    local word
    local seed_given=0
    for word in "$@"; do
      case $word in
        +random_init) ;;
        +SEED=*)
          seed_given=1
          [[ ${word#+SEED=} == "$seed" ]] || summary="list seed $seed differs from $word"
          plusargs+=("$word")
          ;;
        *) plusargs+=("$word") ;;
      esac
    done
    [[ $seed_given -eq 1 ]] || plusargs+=("+SEED=$seed")
    if [[ ! -f $build/$id/ok ]]; then
      summary="build failed, see $build/$id/compile.log"
    elif [[ -z $summary ]]; then
      dv/with_slot.sh timeout "${TEST_TIMEOUT:-900}" "$build/$id/obj/sim" +verilator+seed+"$seed" \
        +verilator+rand+reset+2 +verilator+coverage+file+"$data" "${plusargs[@]}" > "$log" 2>&1
      rc=$?
    fi
  fi
  if [[ -z $summary ]]; then
    summary=$(grep -E '^([A-Za-z_]+: )?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
    summary=${summary:-no summary line}
    [[ -z $data || -f $data ]] || summary="$summary, no coverage data"
  fi
  local verdict=FAIL
  if [[ $rc -eq 0 && $summary =~ ' 0 failed'$ ]]; then
    verdict=PASS
  fi
  printf '%-4s %-28s %4ss  rc=%-3s %s\n' "$verdict" "$name" "$((SECONDS - begin))" "$rc" \
    "$summary"
  echo "$name $((SECONDS - begin))" >> "$build/times.new"
}

# -----------------------------------------------------------------------------
# Scheduler, at most JOBS builds and runs at once
# -----------------------------------------------------------------------------
# Figures of this build folder's last run, else those of the committed table
declare -A last_time=()
if [[ -f $root/dv/tests/cases/times.txt ]]; then
  while read -r name _ seconds; do
    [[ $name != \#* && $seconds =~ ^[0-9]+$ ]] && last_time[$name]=$seconds
  done < "$root/dv/tests/cases/times.txt"
fi
if [[ -f $build/times.txt ]]; then
  while read -r name seconds; do
    last_time[$name]=$seconds
  done < "$build/times.txt"
fi

# Ready runs go before builds, the longest of the last run first
ready=("${runs[@]}")
pending=("${ordered[@]}")
declare -A job_build=()
running=0

next_run() {
  local best=-1 best_time=-1 k name
  for k in "${!ready[@]}"; do
    name=${ready[$k]%% *}
    if [[ ${last_time[$name]:-1000000} -gt $best_time ]]; then
      best=$k
      best_time=${last_time[$name]:-1000000}
    fi
  done
  echo "$best"
}

{
  while [[ ${#ready[@]} -gt 0 || ${#pending[@]} -gt 0 || $running -gt 0 ]]; do
    if [[ $running -lt $jobs && ${#ready[@]} -gt 0 ]]; then
      k=$(next_run)
      read -r -a line <<< "${ready[$k]}"
      unset 'ready[k]'
      ready=("${ready[@]}")
      run_one "${line[@]}" < /dev/null &
      running=$((running + 1))
    elif [[ $running -lt $jobs && ${#pending[@]} -gt 0 ]]; then
      id=${pending[0]}
      pending=("${pending[@]:1}")
      threads=2
      [[ $(grep -c . <<< "${build_runs[$id]}") -gt 4 ]] && threads=$jobs
      build_one "$id" "${build_top[$id]}" "${build_sources[$id]}" "$threads" < /dev/null &
      job_build[$!]=$id
      running=$((running + 1))
    else
      wait -n -p done_pid
      running=$((running - 1))
      if [[ -n ${job_build[$done_pid]:-} ]]; then
        id=${job_build[$done_pid]}
        echo "built $id at $((SECONDS - start))s$([[ -f $build/$id/ok ]] || echo ', FAILED')" >&2
        while read -r text; do
          [[ -n $text ]] && ready+=("$text")
        done <<< "${build_runs[$id]}"
      fi
    fi
  done
} | tee -a "$build/results.txt"
sort -k1,1 -u "$build/times.new" > "$build/times.txt" 2> /dev/null
echo "list finished in $((SECONDS - start))s"

# -----------------------------------------------------------------------------
# Summary, known issues not counted
# -----------------------------------------------------------------------------
expected=$((${#runs[@]} + $(for id in "${builds[@]}"; do printf '%s' "${build_runs[$id]}"; done |
  grep -c .)))
total=$(grep -cE '^(PASS|FAIL) ' "$build/results.txt")
pass=$(grep -c '^PASS ' "$build/results.txt")
fail=0
while read -r verdict name _; do
  [[ $verdict == FAIL ]] || continue
  if [[ -f $known ]] && grep -qE "^$name(\s|$)" "$known"; then
    echo "known issue, not counted: $name"
  else
    fail=$((fail + 1))
  fi
done < "$build/results.txt"
if [[ $total -ne $expected ]]; then
  echo "only $total of $expected runs reported"
  fail=$((fail + expected - total))
fi
echo "$pass passed, $fail failed"
[[ $fail -eq 0 ]]
