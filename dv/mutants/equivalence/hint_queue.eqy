# =============================================================================
# hint_queue.eqy : hint table against a copy with one mutant
# =============================================================================

# Every flop is split into an input for its state and an output for its next
# value. The one partition then compares next state and outputs for every
# state, reachable or not, in a single solver run.
[gold]
read_slang -D SYNTHESIS --top mrm_hint_queue gold/rtl/mrm_pkg.sv gold/rtl/mrm_hint_queue.sv
prep -top mrm_hint_queue
dffunmap
expose -dff -evert-dff

[gate]
read_slang -D SYNTHESIS --top mrm_hint_queue gate/rtl/mrm_pkg.sv gate/rtl/mrm_hint_queue.sv
prep -top mrm_hint_queue
dffunmap
expose -dff -evert-dff

# Only ports are matched, the split flops included
[match *]
nodefault
gold-match i_*
gold-match o_*
gold-match *\.[cdq]

[partition *]
merge *

# A counterexample is replayed with the yosys simulator, because the SMT
# replay takes minutes on a table this wide.
[strategy pdr]
use sby
engine abc pdr
option vcd_sim on
