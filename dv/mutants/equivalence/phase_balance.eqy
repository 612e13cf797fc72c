# =============================================================================
# phase_balance.eqy : balance trims against a copy with one mutant
# =============================================================================

# Every flop is split into an input for its state and an output for its next
# value. The one partition then compares next state and outputs for every
# state, reachable or not, in a single solver run.
# The reciprocal table is read as a ROM, which the solver flow cannot take,
# so it is mapped back to logic first.
[gold]
read_slang -D SYNTHESIS --top mrm_phase_balance gold/rtl/mrm_pkg.sv gold/rtl/mrm_phase_balance.sv
prep -top mrm_phase_balance
memory_map
dffunmap
expose -dff -evert-dff

[gate]
read_slang -D SYNTHESIS --top mrm_phase_balance gate/rtl/mrm_pkg.sv gate/rtl/mrm_phase_balance.sv
prep -top mrm_phase_balance
memory_map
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
