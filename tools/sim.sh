#!/usr/bin/env bash
# =============================================================================
# sim.sh : compile and run one simulation in the team simulator
# =============================================================================
# usage: tools/sim.sh TOP BUILD_DIR SEED SOURCES... [+PLUSARGS...]
# The plusarg +random_init starts every flop of mrm_top from a random value,
# and +gate_level runs the cell models of a netlist without their specify
# blocks.
set -euo pipefail

top=$1
build=$2
seed=$3
shift 3

options=()
words=()
for word in "$@"; do
  case $word in
    +random_init) options+=("--two-state=random:$seed" "--two-state-module" "mrm_top") ;;
    +gate_level) options+=("-nospecify") ;;
    *) words+=("$word") ;;
  esac
done

mkdir -p "$build"
exec poppy sim --top "$top" --seed "$seed" --cache "$build/cache" "${options[@]}" "${words[@]}"
