dv/tb/mrm_dpi_pkg.sv
dv/bench/mrm_bench_pkg.sv
dv/tb/mrm_tb_pkg.sv
dv/bench/mrm_axil_master.sv
dv/tb/mrm_sense_checker.sv
dv/tb/mrm_dpwm_checker.sv
dv/tb/mrm_top_checker.sv
dv/tb/mrm_cover.sv
dv/tb/mrm_test_lib.sv
dv/tb/mrm_tests_regs.sv
dv/tb/mrm_tests_loop.sv
dv/tb/mrm_tests_hint.sv
dv/tb/mrm_tests_protect.sv
dv/tb/mrm_tests_edge.sv
dv/tb/mrm_tests_random.sv
dv/tb/mrm_tests_hint_rules.sv
dv/tb/mrm_tests_startup.sv
dv/tb/mrm_tests_light.sv
dv/tb/mrm_tests_stuck.sv
dv/tb/mrm_tests_restart.sv
dv/tb/tb_top.sv
