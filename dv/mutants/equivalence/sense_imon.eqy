# =============================================================================
# sense_imon.eqy : IMON calibration against a copy with one mutant
# =============================================================================

# Every flop is split into an input for its state and an output for its next
# value. The one partition then compares next state and outputs for every
# state, reachable or not, in a single solver run.
[gold]
read_slang -D SYNTHESIS --top mrm_sense_imon gold/rtl/mrm_pkg.sv gold/rtl/mrm_axil_pkg.sv gold/rtl/mrm_reg_pkg.sv gold/rtl/mrm_sense_imon.sv
prep -top mrm_sense_imon
dffunmap
expose -dff -evert-dff

[gate]
read_slang -D SYNTHESIS --top mrm_sense_imon gate/rtl/mrm_pkg.sv gate/rtl/mrm_axil_pkg.sv gate/rtl/mrm_reg_pkg.sv gate/rtl/mrm_sense_imon.sv
prep -top mrm_sense_imon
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
