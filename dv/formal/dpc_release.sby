# =============================================================================
# dpc_release.sby : throttle attack, hold and release at block widths
# =============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -G NC=2 --top fv_dpc_release mrm_axil_pkg.sv mrm_dpc_pkg.sv mrm_dpc_reg_pkg.sv mrm_dpc_pattern.sv mrm_dpc_throttle.sv fv_dpc_release.sv
prep -top fv_dpc_release

[files]
../../rtl/mrm_axil_pkg.sv
../../rtl/mrm_dpc_pkg.sv
../../rtl/mrm_dpc_reg_pkg.sv
../../rtl/mrm_dpc_pattern.sv
../../rtl/mrm_dpc_throttle.sv
fv_dpc_release.sv
