# =============================================================================
# dpwm_chan.sby : DPWM phase pulse-width and overcurrent proof
# =============================================================================

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top fv_dpwm_chan mrm_pkg.sv mrm_dpwm_chan.sv fv_dpwm_chan.sv
prep -top fv_dpwm_chan

[files]
../../rtl/mrm_pkg.sv
../../rtl/mrm_dpwm_chan.sv
fv_dpwm_chan.sv
