#!/usr/bin/env bash
# =============================================================================
# run.sh : gate-level tests of a netlist in the simulator
# =============================================================================
# usage: dv/gls/run.sh [--dpc] NETLIST [NAME_PATTERN]
# Without --dpc the netlist is the regulator's, with it the DPC's.
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
block=regulator
if [[ ${1:-} == --dpc ]]; then
  block=dpc
  shift
fi
[[ $# -ge 1 ]] || { echo "usage: dv/gls/run.sh [--dpc] NETLIST [NAME_PATTERN]"; exit 1; }
netlist=$(realpath "$1")
pattern=${2:-.}
build=${BUILD_DIR:-$root/build/gls}
cells=${CELL_MODELS:-$FLOW_HOME/platforms/asap7/verilog/stdcell}
list=$root/dv/tests/cases/tests.txt

[[ -f $netlist ]] || { echo "no netlist: $netlist"; exit 1; }
compgen -G "$cells/*RVT*.v" > /dev/null || { echo "no cell models in $cells"; exit 1; }
mkdir -p "$build"

# Tests, testbench sources and reset bench of each block
if [[ $block == dpc ]]; then
  tests=(dpc_droop_latency dpc_regs dpc_icc dpc_random_1)
  top=tb_dpc
  bench=-f,dv/gls/tb_dpc_gate.f,-f,dv/dpc/tb/tb_dpc.f,dv/dpc/model/dpc_ref.c,dv/dpc/model/dpc_plant.c
  reset_line="gls_dpc_reset_x tb_gls_dpc_reset"
  reset_list=dv/gls/dpc_reset.f
else
  tests=(top_loop_fixed_1 top_static_acc_1)
  top=tb
  bench=-f,dv/gls/tb_gate.f,dv/model/mrm_dpi.c
  reset_line="gls_reset_x tb_gls_reset"
  reset_list=dv/gls/reset.f
fi

# Cell models of the kit, with the physical-only cells as empty modules
models=$(printf '%s\n' "$cells"/*RVT*.v "$cells"/empty.v | paste -sd, -)
netlist_sources=$netlist,$models

# Top-level tests with the seed and plusargs of the RTL test list
: > "$build/tests.txt"
for test in "${tests[@]}"; do
  seed=
  read -r _ _ _ seed plusargs < <(awk -v name="$test" '$1 == name' "$list") || true
  [[ -n $seed ]] || { echo "$test is not in $list"; exit 1; }
  echo "gls_${test#top_} $top -DGATE_LEVEL,$netlist_sources,$bench" \
    "$seed $plusargs +gate_level" >> "$build/tests.txt"
done
echo "$reset_line $netlist_sources,-f,$reset_list 1 +gate_level" >> "$build/tests.txt"

JOBS=${JOBS:-2} BUILD_DIR=$build "$root/dv/run_tests.sh" "$build/tests.txt" "$pattern"
