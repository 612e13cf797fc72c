#!/usr/bin/env bash
# =============================================================================
# run.sh : equivalence proofs of surviving mutants and their controls
# =============================================================================
# usage: dv/mutants/equivalence/run.sh [ID...]   (default: every row of proofs.tsv)
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${BUILD_DIR:-$root/build/equivalence}
limit=${PROOF_TIMEOUT:-3600}
jobs=${JOBS:-$(nproc)}
selected=("$@")

rm -rf "$build"
mkdir -p "$build"

# Rows with - in the file column take the fault from the mutant table
lookup() {
  awk -F '\t' -v id="$1" 'NR > 1 && $1 == id { print $3 "\t" $4 "\t" $7 "\t" $8 }' \
    "$root/dv/mutants/mutants.tsv"
}

# One proof: gold and gate trees, the fault in the gate, then the solver
prove() {
  local id=$1 config=$2 expect=$3 file=$4 line=$5 old=$6 new=$7
  local dir=$build/$id

  if [[ $file == - ]]; then
    IFS=$'\t' read -r file line old new < <(lookup "$id")
    if [[ -z ${file:-} ]]; then
      echo "ERROR $id not in the mutant table"
      return 1
    fi
  fi

  for side in gold gate; do
    mkdir -p "$dir/$side"
    (cd "$root" && tar cf - rtl dv/mutants/equivalence) | (cd "$dir/$side" && tar xf -)
  done
  if ! python3 "$root/dv/mutants/apply.py" "$dir/gate/$file" "$line" "$old" "$new"; then
    echo "ERROR $id $file:$line line changed"
    return 1
  fi
  if [[ $(diff "$dir/gold/$file" "$dir/gate/$file" | grep -c '^>') -ne 1 ]]; then
    echo "ERROR $id gate does not differ from gold in exactly one line"
    return 1
  fi

  (cd "$dir" && timeout "$limit" eqy -f -j "$(nproc)" -d work "$here/$config" < /dev/null > eqy.log 2>&1)
  local rc=$?
  local verdict=error
  if [[ $rc -eq 0 && -f $dir/work/PASS ]] && grep -q 'Successfully proved designs equivalent' "$dir/eqy.log"; then
    verdict=equivalent
  elif [[ $rc -eq 2 && -f $dir/work/FAIL ]]; then
    verdict=different
  fi

  if [[ $verdict == "$expect" ]]; then
    printf 'OK    %-4s %-18s %s\n' "$id" "$config" "$verdict"
    return 0
  fi
  printf 'BAD   %-4s %-18s %s, expected %s (rc=%s, see %s)\n' "$id" "$config" "$verdict" "$expect" \
    "$rc" "$dir/eqy.log"
  return 1
}

# Proofs run in parallel, the compensator first because its proofs are the
# longest. Each row goes through as seven NUL-separated fields.
export -f prove lookup
export build here root limit
awk -F '\t' 'NR > 1 { print ($2 == "comp_reinit.eqy" ? 0 : 1) "\t" NR "\t" $0 }' "$here/proofs.tsv" |
  sort -t $'\t' -k1,1n -k2,2n | cut -f 3- |
  while IFS=$'\t' read -r id config expect file line old new; do
    if [[ ${#selected[@]} -eq 0 || " ${selected[*]} " == *" $id "* ]]; then
      printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$config" "$expect" "$file" "$line" "$old" "$new"
    fi
  done | xargs -0 -n 7 -P "$jobs" bash -c 'prove "$@"' _ | tee "$build/results.txt"

total=$(grep -c '' "$build/results.txt")
failed=$(grep -vc '^OK ' "$build/results.txt")
if [[ $total -eq 0 ]]; then
  echo "no proof selected"
  exit 1
fi
echo "$((total - failed)) passed, $failed failed"
[[ $failed -eq 0 ]]
