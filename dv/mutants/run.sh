#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each mutant to a copy and run its test
# =============================================================================
# usage: dv/mutants/run.sh [UNIT...]   (default: the units listed in ci_units.txt)
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
build=${BUILD_DIR:-$root/build/mutants}
units=("$@")
if [[ ${#units[@]} -eq 0 ]]; then
  mapfile -t units < <(grep -vE '^\s*(#|$)' "$root/dv/mutants/ci_units.txt" | awk '{print $1}')
fi

mkdir -p "$build"
: > "$build/results.txt"

run_row() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local tree=$build/$id
  rm -rf "$tree"
  mkdir -p "$tree"
  (cd "$root" && tar cf - rtl dv tools Makefile) | (cd "$tree" && tar xf -)
  # The row's text is looked for at its line first, then as a unique line of the file
  local target
  target=$(python3 - "$tree/$file" "$line" "$old" <<'PY'
import sys
path, line, old = sys.argv[1], int(sys.argv[2]), sys.argv[3]
text = [l.strip() for l in open(path).read().split("\n")]
if line <= len(text) and text[line - 1] == old:
    print(line)
elif text.count(old) == 1:
    print(text.index(old) + 1)
PY
)
  if [[ -z $target ]]; then
    echo "GONE $id $unit $file:$line line changed" >> "$build/results.txt"
    return
  fi
  python3 - "$tree/$file" "$target" "$new" <<'PY'
import sys
path, line, new = sys.argv[1], int(sys.argv[2]), sys.argv[3]
text = open(path).read().split("\n")
indent = text[line - 1][:len(text[line - 1]) - len(text[line - 1].lstrip())]
text[line - 1] = indent + new
open(path, "w").write("\n".join(text))
PY  if (cd "$tree" && JOBS=1 BUILD_DIR="$tree/build" dv/run_tests.sh dv/tests/cases/tests.txt "^$test\$" > "$tree/run.log" 2>&1); then
    echo "LIVE $id $unit $test" >> "$build/results.txt"
  elif grep -qE '^FAIL .* rc=124 ' "$tree/build/results.txt" 2> /dev/null ||
    grep -qE '(^[^ ]+:[0-9]+:[0-9:]* error:|^%Error)' "$tree/build/$test.log" 2> /dev/null; then
    echo "ERROR $id $unit $test (build error or time-out, not a kill)" >> "$build/results.txt"
  else
    echo "KILL $id $unit $test" >> "$build/results.txt"
  fi
}

while IFS=$'\t' read -r id unit file line kind operator old new test; do
  [[ $id == id ]] && continue
  for selected in "${units[@]}"; do
    if [[ $selected == "$unit" ]]; then
      run_row "$id" "$unit" "$file" "$line" "$old" "$new" "$test"
    fi
  done
done < "$table"

sort "$build/results.txt"
killed=$(grep -c '^KILL' "$build/results.txt")
others=$(grep -vc '^KILL' "$build/results.txt")
waived=$(grep -vE '^\s*(#|$)' "$root/dv/mutants/waivers.txt" 2> /dev/null | awk '{print $1}' | while read -r id; do grep -q "^LIVE $id " "$build/results.txt" && echo "$id"; done | wc -l)
echo "$((killed + waived)) passed, $((others - waived)) failed"
[[ $((others - waived)) -eq 0 ]]
