# =============================================================================
# axil_slave.sby : bus slave proof with a register file stub
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS --top fv_axil_slave mrm_pkg.sv mrm_axil_pkg.sv mrm_reg_pkg.sv mrm_axil_slave.sv fv_axil_slave.sv
prep -top fv_axil_slave

[files]
../../rtl/mrm_pkg.sv
../../rtl/mrm_axil_pkg.sv
../../rtl/mrm_reg_pkg.sv
../../rtl/mrm_axil_slave.sv
fv_axil_slave.sv
