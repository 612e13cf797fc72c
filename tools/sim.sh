#!/usr/bin/env bash
# =============================================================================
# sim.sh : compile and run one simulation in the team simulator
# =============================================================================
# usage: tools/sim.sh TOP BUILD_DIR SEED SOURCES... [+PLUSARGS...]
set -euo pipefail

top=$1
build=$2
seed=$3
shift 3

mkdir -p "$build"
exec poppy sim --top "$top" --seed "$seed" --cache "$build/cache" "$@"
