#!/usr/bin/env bash
# =============================================================================
# run.sh : line, branch and cover-point coverage of the test list
# =============================================================================
# usage: dv/coverage/run.sh [LIST]
# BUILD_DIR, JOBS and TEST_TIMEOUT work as in dv/vl_list.sh, whose builds and
# runs this step shares.
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
list=${1:-$root/dv/tests/cases/tests.txt}
build=${BUILD_DIR:-$root/build/verilator}
known=$root/dv/tests/cases/known_issues.txt
exclusions=$root/dv/coverage/exclusions.txt
plan=$root/doc/test_plan.rst
dpc_exclusions=$root/dv/coverage/exclusions_dpc.txt
dpc_plan=$root/doc/dpc_test_plan.rst
report=$build/coverage
start=$SECONDS

cd "$root"
rm -rf "$report"
mkdir -p "$report"
verdicts=$report/verdicts.txt
: > "$verdicts"

# -----------------------------------------------------------------------------
# Every line of the list
# -----------------------------------------------------------------------------
if BUILD_DIR="$build" "$root/dv/vl_list.sh" "$list" .; then
  echo "PASS test list" >> "$verdicts"
else
  echo "FAIL test list: a run failed, did not run or left no coverage data" >> "$verdicts"
fi

# -----------------------------------------------------------------------------
# Merge the passing runs
# -----------------------------------------------------------------------------
# A failing run that is a known issue is left out of the figures, because
# nothing it reached was shown to work.
data_files=()
while read -r verdict name _; do
  [[ $verdict == PASS || $verdict == FAIL ]] || continue
  grep -qE "^$name\s+c-program\s" "$list" && continue
  if [[ $verdict == FAIL ]]; then
    echo "not merged: $name failed$(grep -qE "^$name(\s|$)" "$known" && echo ', known issue')"
  elif [[ -f $build/data/$name.dat ]]; then
    data_files+=("$build/data/$name.dat")
  else
    echo "FAIL data of $name missing" >> "$verdicts"
  fi
done < "$build/results.txt"

if [[ ${#data_files[@]} -eq 0 ]]; then
  echo "FAIL merge: no data file" >> "$verdicts"
elif ! verilator_coverage --write "$report/merged.dat" "${data_files[@]}" > "$report/merge.log" 2>&1; then
  cat "$report/merge.log"
  echo "FAIL merge of ${#data_files[@]} data files" >> "$verdicts"
else
  verilator_coverage --annotate "$report/annotated" "$report/merged.dat" >> "$report/merge.log" 2>&1 ||
    echo "FAIL annotation, see $report/merge.log" >> "$verdicts"
  python3 "$root/dv/coverage/report.py" "$report/merged.dat" "$exclusions" "$plan" "$root/rtl" \
    > "$report/report.txt" 2>&1
  rc=$?
  cat "$report/report.txt"
  grep -E '^(PASS|FAIL) ' "$report/report.txt" >> "$verdicts"
  [[ $rc -eq 0 ]] || echo "FAIL report exit code $rc" >> "$verdicts"

  echo
  echo "DPC coverage"
  python3 "$root/dv/coverage/report.py" "$report/merged.dat" "$dpc_exclusions" "$dpc_plan" \
    "$root/rtl" dpc > "$report/report_dpc.txt" 2>&1
  rc=$?
  cat "$report/report_dpc.txt"
  grep -E '^(PASS|FAIL) ' "$report/report_dpc.txt" | sed 's/^\(PASS\|FAIL\) /\1 dpc /' >> "$verdicts"
  [[ $rc -eq 0 ]] || echo "FAIL dpc report exit code $rc" >> "$verdicts"
fi

# Every section of the report must have given its verdict
for section in "line total" "branch total" "cover points" "dpc line total" "dpc branch total" \
  "dpc cover points"; do
  grep -qE "^(PASS|FAIL) $section" "$verdicts" ||
    echo "FAIL $section: no figure" >> "$verdicts"
done

echo
grep '^FAIL' "$verdicts"
pass=$(grep -c '^PASS' "$verdicts")
fail=$(grep -c '^FAIL' "$verdicts")
echo "coverage step took $((SECONDS - start))s"
echo "$pass passed, $fail failed"
[[ $fail -eq 0 && $pass -gt 0 ]]
