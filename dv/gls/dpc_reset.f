rtl/mrm_axil_pkg.sv
rtl/mrm_dpc_pkg.sv
rtl/mrm_dpc_reg_pkg.sv
dv/dpc/tb/mrm_dpc_tb_pkg.sv
dv/gls/tb_gls_dpc_reset.sv
