rtl/mrm_axil_pkg.sv
rtl/mrm_dpc_pkg.sv
rtl/mrm_dpc_reg_pkg.sv
rtl/mrm_sync.sv
rtl/mrm_rst_sync.sv
rtl/mrm_axil_slave.sv
rtl/mrm_dpc_regfile.sv
rtl/mrm_dpc_droop.sv
rtl/mrm_dpc_tlm.sv
rtl/mrm_dpc_mult.sv
rtl/mrm_dpc_cap.sv
rtl/mrm_dpc_pattern.sv
rtl/mrm_dpc_throttle.sv
rtl/mrm_dpc_top.sv
