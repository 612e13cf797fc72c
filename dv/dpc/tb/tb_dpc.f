dv/dpc/tb/mrm_dpc_dpi_pkg.sv
dv/bench/mrm_bench_pkg.sv
dv/dpc/tb/mrm_dpc_tb_pkg.sv
dv/bench/mrm_axil_master.sv
dv/dpc/tb/mrm_dpc_drivers.sv
dv/dpc/tb/mrm_dpc_model_checker.sv
dv/dpc/tb/mrm_dpc_port_checker.sv
dv/dpc/tb/mrm_dpc_cover.sv
dv/dpc/tb/mrm_dpc_test_lib.sv
dv/dpc/tb/mrm_dpc_tests_regs.sv
dv/dpc/tb/mrm_dpc_tests_droop.sv
dv/dpc/tb/mrm_dpc_tests_cap.sv
dv/dpc/tb/mrm_dpc_tests_throttle.sv
dv/dpc/tb/mrm_dpc_tests_random.sv
dv/dpc/tb/mrm_dpc_tests_ramp.sv
dv/dpc/tb/mrm_dpc_tests_size.sv
dv/dpc/tb/mrm_dpc_tests_cover.sv
dv/dpc/tb/tb_dpc_top.sv
