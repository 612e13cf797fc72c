rtl/mrm_pkg.sv
rtl/mrm_axil_pkg.sv
rtl/mrm_reg_pkg.sv
dv/bench/mrm_bench_pkg.sv
dv/tb/mrm_tb_pkg.sv
dv/gls/tb_gls_reset.sv
