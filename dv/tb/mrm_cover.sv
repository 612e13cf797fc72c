// =============================================================================
// mrm_cover.sv : test-plan cover points bound into mrm_top
// =============================================================================

module mrm_cover
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
(
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    input logic                                      rst_n,
    input cfg_t                                      cfg,
    // Bus
    input logic                                      i_axil_awvalid,
    input logic                                      i_axil_wvalid,
    input logic                                      i_axil_arvalid,
    input logic                                      o_axil_arready,
    input logic                                      o_axil_bvalid,
    input logic                                      i_axil_bready,
    input logic         [         1:0]               o_axil_bresp,
    input logic                                      o_axil_rvalid,
    input logic                                      i_axil_rready,
    input logic         [         1:0]               o_axil_rresp,
    input logic                                      time_load,
    input logic                                      o_irq,
    // Sense
    input logic         [     NPH-1:0]               i_imon_valid,
    input logic                                      cal_valid,
    input logic         [PH_IDX_W-1:0]               cal_phase,
    input logic         [     NPH-1:0]               zc,
    // Compensator
    input logic                                      duty_valid,
    input loop_state_e                               loop_state,
    input logic                                      fast,
    input logic                                      ss_skip,
    input logic                                      e_valid,
    input droop_t                                    droop,
    input logic         [        15:0]               drop_count,
    input logic                                      coef_commit,
    input bank_t                                     coef_commit_bank,
    input bank_t                                     bank,
    input logic                                      bank_change,
    // Divider
    input logic                                      ff_valid,
    input logic                                      ff_stale,
    input logic                                      share_valid,
    input logic                                      vin_uv,
    // Phase manager
    input logic         [     NPH-1:0][         2:0] phase_state,
    input logic         [PH_CNT_W-1:0]               n_switching,
    input logic         [PH_CNT_W-1:0]               n_target,
    input logic         [     NPH-1:0]               switching,
    input logic         [     NPH-1:0][PH_IDX_W-1:0] slot,
    input trim_t        [     NPH-1:0]               trim,
    input logic         [     NPH-1:0]               prearm,
    input logic         [     NPH-1:0]               hold,
    // DPWM and protection
    input pwm_e         [     NPH-1:0]               o_pwm,
    input logic                                      wrap,
    input logic         [     NPH-1:0]               period_start,
    input logic         [     NPH-1:0]               truncated,
    input logic         [     NPH-1:0]               oc_hold,
    input logic         [     NPH-1:0]               drive_ok,
    input logic         [     NPH-1:0]               force_low,
    input rail_cause_t                               rail_cause,
    input phase_cause_t [     NPH-1:0]               phase_cause,
    input logic                                      rail_trip,
    // Hints
    input logic                                      hint_push_done,
    input hint_push_e                                hint_push_result,
    input logic                                      hint_pop,
    input logic                                      hint_event_valid,
    input hint_event_t                               hint_event,
    input logic         [HINT_IDX_W:0]               hint_live_count,
    input logic         [        15:0]               hint_drops
);

  // ---------------------------------------------------------------------------
  // Sampled history
  // ---------------------------------------------------------------------------
  logic         [NPH-1:0][         2:0] state_prev_r;
  pwm_e         [NPH-1:0]               pwm_prev_r;
  logic         [NPH-1:0]               switching_prev_r;
  logic         [NPH-1:0][PH_IDX_W-1:0] slot_prev_r;
  rail_cause_t                          rail_cause_prev_r;
  phase_cause_t [NPH-1:0]               phase_cause_prev_r;

  always_ff @(posedge i_clk) begin
    state_prev_r       <= phase_state;
    pwm_prev_r         <= o_pwm;
    switching_prev_r   <= switching;
    slot_prev_r        <= slot;
    rail_cause_prev_r  <= rail_cause;
    phase_cause_prev_r <= phase_cause;
  end

  // Phase-state moves of any phase, indexed [from][to]
  logic [7:0][7:0] moved;

  always_comb begin
    moved = '0;
    for (int p = 0; p < NPH; p++) moved[state_prev_r[p]][phase_state[p]] = 1'b1;
  end

  // Outputs and causes of any phase
  logic         skip_to_tri;
  logic         pulse_withdrawn;
  logic         fast_high;
  logic         trim_at_limit;
  logic         slot_moved;
  phase_cause_t phase_cause_rose;

  always_comb begin
    skip_to_tri      = 1'b0;
    pulse_withdrawn  = 1'b0;
    fast_high        = 1'b0;
    trim_at_limit    = 1'b0;
    slot_moved       = 1'b0;
    phase_cause_rose = '0;
    for (int p = 0; p < NPH; p++) begin
      if (switching[p] && drive_ok[p] && pwm_prev_r[p] == PWM_LOW && o_pwm[p] == PWM_TRI)
        skip_to_tri = 1'b1;
      if (pwm_prev_r[p] == PWM_HIGH && o_pwm[p] == PWM_TRI) pulse_withdrawn = 1'b1;
      if (fast && o_pwm[p] == PWM_HIGH) fast_high = 1'b1;
      if (switching[p] && cfg.bal_lim != '0 &&
          (trim[p] == trim_t'(cfg.bal_lim) || trim[p] == -trim_t'(cfg.bal_lim)))
        trim_at_limit = 1'b1;
      if (switching[p] && switching_prev_r[p] && slot[p] != slot_prev_r[p]) slot_moved = 1'b1;
      phase_cause_rose |= phase_cause[p] & ~phase_cause_prev_r[p];
    end
  end

  // ---------------------------------------------------------------------------
  // Registers and bus
  // ---------------------------------------------------------------------------
  c_bus_reset_traffic :
  cover property (@(posedge i_clk) !i_rst_n && (i_axil_awvalid || i_axil_wvalid || i_axil_arvalid));
  c_bus_first_cycle :
  cover property (@(posedge i_clk) rst_n && $past(!rst_n) && i_axil_arvalid && o_axil_arready);
  c_time_load :
  cover property (@(posedge i_clk) disable iff (!rst_n) time_load);
  c_irq :
  cover property (@(posedge i_clk) disable iff (!rst_n) $rose(o_irq));

  covergroup cg_bus @(posedge i_clk);
    cp_bresp: coverpoint o_axil_bresp iff (rst_n && o_axil_bvalid && i_axil_bready) {
      bins okay = {RESP_OKAY}; bins slverr = {RESP_SLVERR}; bins decerr = {RESP_DECERR};
    }
    cp_rresp: coverpoint o_axil_rresp iff (rst_n && o_axil_rvalid && i_axil_rready) {
      bins okay = {RESP_OKAY}; bins decerr = {RESP_DECERR};
    }
  endgroup

  // ---------------------------------------------------------------------------
  // Sense front end
  // ---------------------------------------------------------------------------
  c_imon_all :
  cover property (@(posedge i_clk) disable iff (!rst_n) i_imon_valid == '1);
  c_zero_cross :
  cover property (@(posedge i_clk) disable iff (!rst_n) zc != '0);

  covergroup cg_cal @(posedge i_clk);
    cp_phase: coverpoint cal_phase iff (rst_n && cal_valid);
  endgroup

  // ---------------------------------------------------------------------------
  // Compensator
  // ---------------------------------------------------------------------------
  c_loop_soft_start : cover property (@(posedge i_clk) disable iff (!rst_n)
      $rose(loop_state == LOOP_SS));
  c_loop_closed : cover property (@(posedge i_clk) disable iff (!rst_n)
      $rose(loop_state == LOOP_CLOSED));
  c_loop_stop_closed : cover property (@(posedge i_clk) disable iff (!rst_n)
      $past(loop_state) == LOOP_CLOSED && loop_state == LOOP_OFF);
  c_ss_skip : cover property (@(posedge i_clk) disable iff (!rst_n) duty_valid && ss_skip);
  c_sample_drop : cover property (@(posedge i_clk) disable iff (!rst_n)
      drop_count != $past(drop_count) && drop_count != '0);
  c_droop : cover property (@(posedge i_clk) disable iff (!rst_n) e_valid && droop != '0);
  c_duty_clamp_high : cover property (@(posedge i_clk) disable iff (!rst_n)
      $rose(u_comp.u_law.clamp_hi_r));
  c_duty_clamp_low : cover property (@(posedge i_clk) disable iff (!rst_n)
      $rose(u_comp.u_law.clamp_lo_r));
  c_integ_freeze : cover property (@(posedge i_clk) disable iff (!rst_n)
      loop_state == LOOP_CLOSED && u_comp.u_law.freeze && !u_comp.u_law.fast_after_r);
  c_fast_entry : cover property (@(posedge i_clk) disable iff (!rst_n) $rose(fast));
  c_bank_change_closed : cover property (@(posedge i_clk) disable iff (!rst_n)
      bank_change && loop_state == LOOP_CLOSED);
  c_commit_active : cover property (@(posedge i_clk) disable iff (!rst_n)
      coef_commit && coef_commit_bank == bank && loop_state == LOOP_CLOSED);

  covergroup cg_bank @(posedge i_clk);
    cp_bank: coverpoint bank iff (rst_n && bank_change);
  endgroup

  // ---------------------------------------------------------------------------
  // Divider
  // ---------------------------------------------------------------------------
  c_ff_update : cover property (@(posedge i_clk) disable iff (!rst_n) ff_valid);
  c_ff_stale : cover property (@(posedge i_clk) disable iff (!rst_n) $rose(ff_stale));
  c_share_update : cover property (@(posedge i_clk) disable iff (!rst_n) share_valid);
  c_vin_uv_mid_divide : cover property (@(posedge i_clk) disable iff (!rst_n)
      $rose(vin_uv) && u_div.run_ff && u_div.div_busy);

  // ---------------------------------------------------------------------------
  // Phase manager
  // ---------------------------------------------------------------------------
  c_wake :
  cover property (@(posedge i_clk) disable iff (!rst_n) moved[PH_OFF][PH_WAKING]);
  c_wake_to_on :
  cover property (@(posedge i_clk) disable iff (!rst_n) moved[PH_WAKING][PH_ON]);
  c_wake_to_ramp_in :
  cover property (@(posedge i_clk) disable iff (!rst_n) moved[PH_WAKING][PH_RAMP_IN]);
  c_wake_dropped :
  cover property (@(posedge i_clk) disable iff (!rst_n) moved[PH_WAKING][PH_OFF_WAIT]);
  c_ramp_in_done :
  cover property (@(posedge i_clk) disable iff (!rst_n) moved[PH_RAMP_IN][PH_ON]);
  c_ramp_out :
  cover property (@(posedge i_clk) disable iff (!rst_n) moved[PH_ON][PH_RAMP_OUT]);
  c_turn_back :
  cover property (@(posedge i_clk) disable iff (!rst_n) moved[PH_RAMP_OUT][PH_RAMP_IN]);
  c_ramp_out_done :
  cover property (@(posedge i_clk) disable iff (!rst_n) moved[PH_RAMP_OUT][PH_OFF_WAIT]);
  c_unusable_on :
  cover property (@(posedge i_clk) disable iff (!rst_n) moved[PH_ON][PH_OFF_WAIT]);
  c_add_several :
  cover property (@(posedge i_clk) disable iff (!rst_n) cfg.auto_mode && n_target > $past(
      n_target
  ) + 4'd1);
  c_shed :
  cover property (@(posedge i_clk) disable iff (!rst_n) cfg.auto_mode && n_target + 4'd1 == $past(
      n_target
  ));
  c_prearm :
  cover property (@(posedge i_clk) disable iff (!rst_n) $rose(prearm != '0));
  c_hold :
  cover property (@(posedge i_clk) disable iff (!rst_n) $rose(hold != '0));
  c_trim_limit :
  cover property (@(posedge i_clk) disable iff (!rst_n) trim_at_limit);

  covergroup cg_count @(posedge i_clk);
    cp_switching: coverpoint n_switching iff (rst_n && wrap) {bins count[] = {[1 : NPH]};}
  endgroup

  // ---------------------------------------------------------------------------
  // DPWM
  // ---------------------------------------------------------------------------
  c_respace :
  cover property (@(posedge i_clk) disable iff (!rst_n) slot_moved);
  c_period_change :
  cover property (@(posedge i_clk) disable iff (!rst_n) cfg.period != $past(
      cfg.period
  ) && loop_state == LOOP_CLOSED);
  c_skip_tri :
  cover property (@(posedge i_clk) disable iff (!rst_n) skip_to_tri);
  c_output_skip :
  cover property (@(posedge i_clk) disable iff (!rst_n) u_dpwm.o_output_skip != '0);
  c_truncated :
  cover property (@(posedge i_clk) disable iff (!rst_n) truncated != '0);
  c_oc_skip :
  cover property (@(posedge i_clk) disable iff (!rst_n) (period_start & oc_hold) != '0);
  c_fast_override :
  cover property (@(posedge i_clk) disable iff (!rst_n) fast_high);
  c_force_low :
  cover property (@(posedge i_clk) disable iff (!rst_n) force_low != '0);
  c_pulse_withdrawn :
  cover property (@(posedge i_clk) disable iff (!rst_n) pulse_withdrawn);

  // ---------------------------------------------------------------------------
  // Protection
  // ---------------------------------------------------------------------------
  c_cause_ov :
  cover property (@(posedge i_clk) disable iff (!rst_n) rail_cause.ov && !rail_cause_prev_r.ov);
  c_cause_uv :
  cover property (@(posedge i_clk) disable iff (!rst_n) rail_cause.uv && !rail_cause_prev_r.uv);
  c_cause_vin_uv :
  cover property (@(posedge i_clk) disable iff (!rst_n)
      rail_cause.vin_uv && !rail_cause_prev_r.vin_uv);
  c_cause_no_phase :
  cover property (@(posedge i_clk) disable iff (!rst_n)
      rail_cause.no_phase && !rail_cause_prev_r.no_phase);
  c_cause_overcurrent :
  cover property (@(posedge i_clk) disable iff (!rst_n) phase_cause_rose.overcurrent);
  c_cause_stage_fault :
  cover property (@(posedge i_clk) disable iff (!rst_n) phase_cause_rose.stage_fault);
  c_cause_ready_lost :
  cover property (@(posedge i_clk) disable iff (!rst_n) phase_cause_rose.ready_lost);
  c_cause_wake_timeout :
  cover property (@(posedge i_clk) disable iff (!rst_n) phase_cause_rose.wake_timeout);
  c_cause_ready_stuck :
  cover property (@(posedge i_clk) disable iff (!rst_n) phase_cause_rose.ready_stuck);
  c_rail_trip :
  cover property (@(posedge i_clk) disable iff (!rst_n) rail_trip);

  // ---------------------------------------------------------------------------
  // Hint scheduler
  // ---------------------------------------------------------------------------
  c_hint_full :
  cover property (@(posedge i_clk) disable iff (!rst_n)
      hint_live_count == (HINT_IDX_W + 1)'(HINT_DEPTH));
  c_hint_drop :
  cover property (@(posedge i_clk) disable iff (!rst_n) hint_drops != $past(
      hint_drops
  ) && hint_drops != '0);
  c_hint_flush :
  cover property (@(posedge i_clk) disable iff (!rst_n) $fell(
      cfg.prefetch_en
  ) && hint_live_count != '0);

  covergroup cg_hint @(posedge i_clk);
    cp_push: coverpoint hint_push_result iff (rst_n && hint_push_done) {
      bins ok = {HPUSH_OK};
      bins expired = {HPUSH_EXPIRED};
      bins full = {HPUSH_FULL};
      bins tag_live = {HPUSH_TAG_LIVE};
      bins prefetch_off = {HPUSH_PREFETCH_OFF};
      bins too_far = {HPUSH_TOO_FAR};
      bins no_log = {HPUSH_NO_LOG};
    }
    cp_outcome: coverpoint hint_event.outcome iff (rst_n && hint_pop && hint_event_valid) {
      bins acted = {HEV_ACTED};
      bins acted_late = {HEV_ACTED_LATE};
      bins expired = {HEV_EXPIRED};
      bins cancelled = {HEV_CANCELLED};
      bins released = {HEV_RELEASED};
      bins cancel_miss = {HEV_CANCEL_MISS};
    }
  endgroup

  // ---------------------------------------------------------------------------
  // Run-time modes in closed loop
  // ---------------------------------------------------------------------------
  logic mode_sample;

  assign mode_sample = rst_n && wrap && loop_state == LOOP_CLOSED;

  covergroup cg_mode @(posedge i_clk);
    cp_period: coverpoint cfg.period iff (mode_sample) {
      bins f1mhz = {PERIOD_MIN};
      bins between = {[PERIOD_MIN + 1 : PERIOD_MAX - 1]};
      bins f400khz = {PERIOD_MAX};
    }
    cp_bank: coverpoint bank iff (mode_sample);
    cp_auto: coverpoint cfg.auto_mode iff (mode_sample);
    cp_skip: coverpoint cfg.skip_en iff (mode_sample);
    cp_load_line: coverpoint cfg.ll_en iff (mode_sample);
    cp_prefetch: coverpoint cfg.prefetch_en iff (mode_sample);
  endgroup

  // ---------------------------------------------------------------------------
  // Sampling
  // ---------------------------------------------------------------------------
  cg_bus   u_cg_bus = new();
  cg_cal   u_cg_cal = new();
  cg_bank  u_cg_bank = new();
  cg_count u_cg_count = new();
  cg_hint  u_cg_hint = new();
  cg_mode  u_cg_mode = new();

endmodule

bind mrm_top mrm_cover u_cover (.*);
