rtl/mrm_pkg.sv
rtl/mrm_axil_pkg.sv
rtl/mrm_reg_pkg.sv
rtl/mrm_sync.sv
rtl/mrm_rst_sync.sv
rtl/mrm_axil_slave.sv
rtl/mrm_regfile_cfg.sv
rtl/mrm_regfile.sv
rtl/mrm_timebase.sv
rtl/mrm_hint_queue.sv
rtl/mrm_hint_sched.sv
rtl/mrm_sense_imon.sv
rtl/mrm_sense_volt.sv
rtl/mrm_comp_coef.sv
rtl/mrm_comp_fast.sv
rtl/mrm_comp_start.sv
rtl/mrm_comp_law.sv
rtl/mrm_comp.sv
rtl/mrm_div_srt4.sv
rtl/mrm_div_arb.sv
rtl/mrm_phase_est.sv
rtl/mrm_phase_ctrl.sv
rtl/mrm_phase_balance.sv
rtl/mrm_phase_mgr.sv
rtl/mrm_dpwm_chan.sv
rtl/mrm_dpwm.sv
rtl/mrm_protect.sv
rtl/mrm_top.sv
