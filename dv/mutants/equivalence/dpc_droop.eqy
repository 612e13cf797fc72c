# =============================================================================
# dpc_droop.eqy : droop severity against a copy with one mutant
# =============================================================================

# Every flop is split into an input for its state and an output for its next
# value, so the one partition compares next state and outputs for every state.
[gold]
read_slang -D SYNTHESIS --top mrm_dpc_droop gold/rtl/mrm_axil_pkg.sv gold/rtl/mrm_dpc_pkg.sv gold/rtl/mrm_dpc_reg_pkg.sv gold/rtl/mrm_dpc_droop.sv
prep -top mrm_dpc_droop
dffunmap
expose -dff -evert-dff

[gate]
read_slang -D SYNTHESIS --top mrm_dpc_droop gate/rtl/mrm_axil_pkg.sv gate/rtl/mrm_dpc_pkg.sv gate/rtl/mrm_dpc_reg_pkg.sv gate/rtl/mrm_dpc_droop.sv
prep -top mrm_dpc_droop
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

[strategy pdr]
use sby
engine abc pdr
option vcd_sim on
