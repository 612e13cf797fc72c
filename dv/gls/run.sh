#!/usr/bin/env bash
# =============================================================================
# run.sh : gate-level tests of a netlist in the simulator
# =============================================================================
# usage: dv/gls/run.sh NETLIST [NAME_PATTERN]
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
netlist=$(realpath "$1")
pattern=${2:-.}
build=${BUILD_DIR:-$root/build/gls}
cells=${CELL_MODELS:-$FLOW_HOME/platforms/asap7/verilog/stdcell}
list=$root/dv/tests/cases/tests.txt

[[ -f $netlist ]] || { echo "no netlist: $netlist"; exit 1; }
compgen -G "$cells/*RVT*.v" > /dev/null || { echo "no cell models in $cells"; exit 1; }
mkdir -p "$build"

# Cell models of the kit, with the physical-only cells as empty modules
models=$(printf '%s\n' "$cells"/*RVT*.v "$cells"/empty.v | paste -sd, -)
netlist_sources=$netlist,$models

# Top-level tests with the seed and plusargs of the RTL test list
: > "$build/tests.txt"
for test in top_loop_fixed_1 top_static_acc_1; do
  seed=
  read -r _ _ _ seed plusargs < <(awk -v name="$test" '$1 == name' "$list") || true
  [[ -n $seed ]] || { echo "$test is not in $list"; exit 1; }
  echo "gls_${test#top_} tb -DGATE_LEVEL,$netlist_sources,-f,dv/gls/tb_gate.f,dv/model/mrm_dpi.c" \
    "$seed $plusargs +gate_level" >> "$build/tests.txt"
done
echo "gls_reset_x tb_gls_reset $netlist_sources,-f,dv/gls/reset.f 1 +gate_level" >> "$build/tests.txt"

JOBS=${JOBS:-2} BUILD_DIR=$build "$root/dv/run_tests.sh" "$build/tests.txt" "$pattern"
