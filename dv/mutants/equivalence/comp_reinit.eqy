# =============================================================================
# comp_reinit.eqy : compensator against a copy with one mutant
# =============================================================================

# Every flop with a reset starts from its reset value, so the proof covers
# all input sequences that begin with a reset edge.
[gold]
read_slang -D SYNTHESIS --top eq_comp gold/rtl/mrm_pkg.sv gold/rtl/mrm_axil_pkg.sv gold/rtl/mrm_reg_pkg.sv gold/rtl/mrm_comp_coef.sv gold/rtl/mrm_comp_fast.sv gold/rtl/mrm_comp_start.sv gold/rtl/mrm_comp_law.sv gold/rtl/mrm_comp.sv gold/dv/mutants/equivalence/eq_comp.sv
prep -flatten -top eq_comp
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w
select -assert-none w:u_comp.u_law.reinit_r w:u_comp.u_start.state_r w:u_comp.step_r %u %u a:init %d

[gate]
read_slang -D SYNTHESIS --top eq_comp gate/rtl/mrm_pkg.sv gate/rtl/mrm_axil_pkg.sv gate/rtl/mrm_reg_pkg.sv gate/rtl/mrm_comp_coef.sv gate/rtl/mrm_comp_fast.sv gate/rtl/mrm_comp_start.sv gate/rtl/mrm_comp_law.sv gate/rtl/mrm_comp.sv gate/dv/mutants/equivalence/eq_comp.sv
prep -flatten -top eq_comp
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w
select -assert-none w:u_comp.u_law.reinit_r w:u_comp.u_start.state_r w:u_comp.step_r %u %u a:init %d

# Registers are cut points, except the re-initialization flag and the loop
# state and update step that decide whether it is read. These three stay
# inside one sequential partition with their reset values.
[match *]
nodefault
gold-nomatch u_comp.u_law.reinit_r
gold-nomatch u_comp.u_start.state_r
gold-nomatch u_comp.step_r
gold-match *_r

[strategy pdr]
use sby
engine abc pdr
