# =============================================================================
# phase_drive.sby : phase output leaves TRI only with drive allowed
# =============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top fv_phase_drive mrm_pkg.sv mrm_axil_pkg.sv mrm_reg_pkg.sv mrm_sync.sv mrm_phase_ctrl.sv mrm_protect.sv mrm_dpwm_chan.sv fv_phase_drive.sv
prep -top fv_phase_drive

[files]
../../rtl/mrm_pkg.sv
../../rtl/mrm_axil_pkg.sv
../../rtl/mrm_reg_pkg.sv
../../rtl/mrm_sync.sv
../../rtl/mrm_phase_ctrl.sv
../../rtl/mrm_protect.sv
../../rtl/mrm_dpwm_chan.sv
fv_phase_drive.sv
