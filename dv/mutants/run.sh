#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each mutant to a copy and run its test
# =============================================================================
# usage: dv/mutants/run.sh [UNIT...]   (default: the units listed in ci_units.txt)
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
build=${BUILD_DIR:-$root/build/mutants}
jobs=${JOBS:-$(nproc)}
units=("$@")
if [[ ${#units[@]} -eq 0 ]]; then
  mapfile -t units < <(grep -vE '^\s*(#|$)' "$root/dv/mutants/ci_units.txt" | awk '{print $1}')
fi

rm -rf "$build"
mkdir -p "$build"

# One mutant: copy the tree, apply the fault, run the row's test
run_row() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local tree=$build/$id
  mkdir -p "$tree"
  (cd "$root" && tar cf - rtl dv tools Makefile) | (cd "$tree" && tar xf -)
  if ! python3 "$root/dv/mutants/apply.py" "$tree/$file" "$line" "$old" "$new"; then
    echo "GONE  $id $unit $file:$line line changed"
    return
  fi
  (cd "$tree" && JOBS=1 BUILD_DIR="$tree/build" dv/run_tests.sh dv/tests/cases/tests.txt "^$test\$" > "$tree/run.log" 2>&1)
  local rc=$?
  # A test that did not run, or ran without a verdict line, decides nothing
  if ! grep -qE "^(PASS|FAIL) +$test " "$tree/build/results.txt" 2> /dev/null; then
    echo "ERROR $id $unit $test did not run"
  elif [[ $rc -eq 0 ]]; then
    echo "LIVE  $id $unit $test"
  elif grep -qE '^FAIL .* rc=124 ' "$tree/build/results.txt" 2> /dev/null ||
    grep -qE '(^[^ ]+:[0-9]+:[0-9:]* error:|^%Error)' "$tree/build/$test.log" 2> /dev/null; then
    echo "ERROR $id $unit $test build error or time-out, not a kill"
  else
    echo "KILL  $id $unit $test"
  fi
}
export -f run_row
export build root

awk -F '\t' 'NR > 1' "$table" | while IFS=$'\t' read -r id unit file line kind operator old new test; do
  for selected in "${units[@]}"; do
    if [[ $selected == "$unit" ]]; then
      printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" "$new" "$test"
    fi
  done
done | xargs -0 -n 7 -P "$jobs" bash -c 'run_row "$@"' _ | sort > "$build/results.txt"

# A survivor passes only if the equivalence proofs, run now with their
# controls, prove it equal to the design
live=$(awk '$1 == "LIVE" {print $2}' "$build/results.txt")
proved=""
if [[ -n $live ]] && grep -qwF -f <(echo "$live") <(awk -F '\t' 'NR > 1 {print $1}' "$root/dv/mutants/equivalence/proofs.tsv"); then
  if BUILD_DIR="$build/equivalence" "$root/dv/mutants/equivalence/run.sh" > "$build/equivalence.log" 2>&1; then
    proved=$(awk '$1 == "OK" && $NF == "equivalent" {print $2}' "$build/equivalence/results.txt")
  else
    echo "equivalence proofs failed, see $build/equivalence.log"
  fi
fi
for id in $proved; do
  sed -i "s/^LIVE  $id /EQUIV $id /" "$build/results.txt"
done

cat "$build/results.txt"
total=$(wc -l < "$build/results.txt")
killed=$(grep -cE '^(KILL|EQUIV)' "$build/results.txt")
waived=0
while read -r id _; do
  grep -q "^LIVE  $id " "$build/results.txt" && waived=$((waived + 1))
done < <(grep -vE '^\s*(#|$)' "$root/dv/mutants/waivers.txt")
if [[ $total -eq 0 ]]; then
  echo "no mutant selected"
  exit 1
fi
echo "$((killed + waived)) passed, $((total - killed - waived)) failed"
[[ $((total - killed - waived)) -eq 0 ]]
