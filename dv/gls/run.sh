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

# The loop test takes its seed and plusargs from the RTL test list
read -r _ _ _ loop_seed loop_args < <(awk '$1 == "top_loop_fixed_1"' "$list")
[[ -n ${loop_seed:-} ]] || { echo "top_loop_fixed_1 is not in $list"; exit 1; }

cat > "$build/tests.txt" << LIST
gls_loop_fixed_1 tb -DGATE_LEVEL,$netlist_sources,-f,dv/gls/tb_gate.f,dv/model/mrm_dpi.c $loop_seed $loop_args +gate_level
gls_reset_x tb_gls_reset $netlist_sources,-f,dv/gls/reset.f 1 +gate_level
LIST

JOBS=${JOBS:-2} BUILD_DIR=$build "$root/dv/run_tests.sh" "$build/tests.txt" "$pattern"
