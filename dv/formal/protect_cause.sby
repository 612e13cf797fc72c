# =============================================================================
# protect_cause.sby : protection causes latch, hold and clear
# =============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top fv_protect_cause mrm_pkg.sv mrm_axil_pkg.sv mrm_reg_pkg.sv mrm_protect.sv fv_protect_cause.sv
prep -top fv_protect_cause

[files]
../../rtl/mrm_pkg.sv
../../rtl/mrm_axil_pkg.sv
../../rtl/mrm_reg_pkg.sv
../../rtl/mrm_protect.sv
fv_protect_cause.sv
