# =============================================================================
# dpc_tlm.sby : telemetry launch, holding and overrun at block widths
# =============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -G NC=2 --top fv_dpc_tlm mrm_axil_pkg.sv mrm_dpc_pkg.sv mrm_dpc_reg_pkg.sv mrm_dpc_mult.sv mrm_dpc_tlm.sv mrm_dpc_cap.sv fv_dpc_tlm.sv
prep -top fv_dpc_tlm

[files]
../../rtl/mrm_axil_pkg.sv
../../rtl/mrm_dpc_pkg.sv
../../rtl/mrm_dpc_reg_pkg.sv
../../rtl/mrm_dpc_mult.sv
../../rtl/mrm_dpc_tlm.sv
../../rtl/mrm_dpc_cap.sv
fv_dpc_tlm.sv
