# =============================================================================
# dpwm_next.eqy : DPWM phase against a copy with one mutant
# =============================================================================

# Every flop with a reset starts from its reset value, so the proof covers
# all input sequences that begin with a reset edge.
[gold]
read_slang -D SYNTHESIS --top mrm_dpwm_chan gold/rtl/mrm_pkg.sv gold/rtl/mrm_dpwm_chan.sv
prep -top mrm_dpwm_chan
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w
select -assert-none w:next_*_r w:dither_acc_r %u a:init %d

[gate]
read_slang -D SYNTHESIS --top mrm_dpwm_chan gate/rtl/mrm_pkg.sv gate/rtl/mrm_dpwm_chan.sv
prep -top mrm_dpwm_chan
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w
select -assert-none w:next_*_r w:dither_acc_r %u a:init %d

# Registers are cut points, except the loaded next-period values and the
# dither accumulator, which stay inside one sequential partition with their
# reset values
[match *]
nodefault
gold-nomatch next_*_r
gold-nomatch dither_acc_r
gold-match *_r

[strategy pdr]
use sby
engine abc pdr
