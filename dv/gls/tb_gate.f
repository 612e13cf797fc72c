rtl/mrm_pkg.sv
rtl/mrm_axil_pkg.sv
rtl/mrm_reg_pkg.sv
dv/tb/mrm_dpi_pkg.sv
dv/bench/mrm_bench_pkg.sv
dv/tb/mrm_tb_pkg.sv
dv/bench/mrm_axil_master.sv
dv/tb/mrm_test_lib.sv
dv/tb/mrm_tests_loop.sv
dv/tb/tb_top.sv
