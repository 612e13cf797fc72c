rtl/mrm_axil_pkg.sv
rtl/mrm_dpc_pkg.sv
rtl/mrm_dpc_reg_pkg.sv
