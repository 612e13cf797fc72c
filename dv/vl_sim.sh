#!/usr/bin/env bash
# =============================================================================
# vl_sim.sh : compile and run one simulation in Verilator
# =============================================================================
# usage: dv/vl_sim.sh TOP BUILD_DIR SEED SOURCES... [+PLUSARGS...]
# Every run starts from random flop values, so +random_init needs nothing more.
set -euo pipefail

top=$1
build=$2
seed=$3
shift 3

sources=()
plusargs=()
for word in "$@"; do
  case $word in
    +random_init) ;;
    +*) plusargs+=("$word") ;;
    *) sources+=("$word") ;;
  esac
done

mkdir -p "$build"
verilator --binary --timing --assert -j 0 -Wno-fatal -Wno-lint -Wno-style \
  -O2 --x-assign unique --x-initial unique ${VL_EXTRA:-} \
  -CFLAGS "-O2" --Mdir "$build/obj" --top-module "$top" -o sim "${sources[@]}" \
  > "$build/compile.log" 2>&1 || { cat "$build/compile.log"; exit 2; }
exec "$build/obj/sim" +verilator+seed+"$seed" +verilator+rand+reset+2 "${plusargs[@]}"
