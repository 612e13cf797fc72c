# =============================================================================
# dpc_regfile.sby : refused writes and threshold order at block size
# =============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top fv_dpc_regfile mrm_axil_pkg.sv mrm_dpc_pkg.sv mrm_dpc_reg_pkg.sv mrm_dpc_regfile.sv fv_dpc_regfile.sv
prep -top fv_dpc_regfile

[files]
../../rtl/mrm_axil_pkg.sv
../../rtl/mrm_dpc_pkg.sv
../../rtl/mrm_dpc_reg_pkg.sv
../../rtl/mrm_dpc_regfile.sv
fv_dpc_regfile.sv
