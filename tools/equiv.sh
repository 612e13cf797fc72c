#!/usr/bin/env bash
# =============================================================================
# equiv.sh : prove a netlist equal to the RTL with eqcheck
# =============================================================================
# usage: tools/equiv.sh TOP WORK_DIR NETLIST STAGES_DIR RTL_LIST LIBERTY...
# eqcheck refuses inputs in its working folder and paths through links, so
# the inputs are copied one folder below the real working folder. Only exit 0
# of eqcheck passes; 1 is a difference and 2 is no answer.
set -euo pipefail

top=$1
work=$2
netlist=$3
stages=$4
rtl_list=$5
shift 5
libs=("$@")

[[ -f $netlist ]] || { echo "no netlist: $netlist"; exit 1; }
[[ -d $stages ]] || { echo "no synthesis stages: $stages"; exit 1; }

rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/st"

# Reference of the RTL
lib_options=()
for lib in "${libs[@]}"; do
  lib_options+=(--lib "$lib")
done
gatesyn ref --top "$top" "${lib_options[@]}" --findings "$work/in/ref.findings" \
  -o "$work/in/ref.v" -f "$rtl_list" > "$work/ref.log" 2>&1 ||
  { cat "$work/ref.log"; exit 1; }

# Job
lib_list=$(printf "'%s', " "${libs[@]}")
cat > "$work/job.yaml" << JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['i_clk']
hints: ['in/st']
report_json: 'report.json'
log_file: 'equiv.log'
budget_wall_s: 1800
threads: 4
JOB

cd "$work"
set +e
eqcheck --config job.yaml > run.log 2>&1
status=$?
set -e
grep -E 'Verdict:' run.log || tail -n 20 run.log
echo "equivalence exit status $status"
exit $status
