// =============================================================================
// fv_phase_drive.sv : phase output leaves TRI only with drive allowed
// =============================================================================

module fv_phase_drive
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
(
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    input cfg_t                                      i_cfg,
    // Power stages
    input logic         [     NPH-1:0]               i_phase_ready,
    input logic         [     NPH-1:0]               i_phase_fault,
    // Phase manager
    input logic         [     NPH-1:0]               i_ranked,
    input logic         [     NPH-1:0][PH_IDX_W-1:0] i_rank,
    input logic         [PH_CNT_W-1:0]               i_usable_count,
    input logic         [PH_CNT_W-1:0]               i_hint_need,
    input logic         [PH_CNT_W-1:0]               i_hold_need,
    input loop_state_e                               i_loop_state,
    input logic                                      i_accept,
    input logic                                      i_ss_timeout,
    input logic                                      i_fast,
    input logic                                      i_est_valid,
    input itot_t                                     i_est,
    // Sense and register file
    input logic         [     NPH-1:0]               i_imon_valid,
    input imon_t        [     NPH-1:0]               i_imon_data,
    input logic                                      i_err_valid,
    input verr_t                                     i_err_raw,
    input logic                                      i_vinf_valid,
    input vinf_t                                     i_vinf,
    input rail_cause_t                               i_rail_cause_clr,
    input phase_cause_t [     NPH-1:0]               i_phase_cause_clr,
    // Master counter, slots and on-counts of the DPWM
    input logic         [     NPH-1:0]               i_member,
    input logic         [     NPH-1:0]               i_start_hit,
    input logic         [     NPH-1:0]               i_next_load,
    input duty_t                                     i_next_dp,
    input duty_t                                     i_next_frac,
    input period_t                                   i_next_on,
    input period_t                                   i_next_on_carry,
    input logic                                      i_next_short,
    input logic                                      i_next_short_carry,
    input logic                                      i_skip_mode,
    input logic                                      i_open_skip,
    input logic         [     NPH-1:0]               i_rule_armed,
    input logic                                      i_rail_off,
    input period_t                                   i_next_base,
    input logic         [     NPH-1:0]               i_zc
);

  // ---------------------------------------------------------------------------
  // Synchronizer, phase controller, protection and one channel per phase
  // ---------------------------------------------------------------------------
  logic [NPH-1:0] ready_sync;
  logic [NPH-1:0] fault_sync;

  mrm_sync #(
      .WIDTH(2 * NPH)
  ) u_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async({i_phase_fault, i_phase_ready}),
      .o_sync ({fault_sync, ready_sync})
  );

  logic         [     NPH-1:0]                 phase_en;
  logic         [     NPH-1:0]                 switching;
  logic         [     NPH-1:0]                 switching_nxt;
  logic         [     NPH-1:0][  PH_IDX_W-1:0] slot;
  logic         [     NPH-1:0][           2:0] state;
  logic         [     NPH-1:0][  WEIGHT_W-1:0] weight;
  logic         [     NPH-1:0][  WEIGHT_W-1:0] weight_nxt;
  logic         [     NPH-1:0][WAKE_LAT_W-1:0] wake_lat;
  logic         [PH_CNT_W-1:0]                 n_target;
  logic                                        phases_ready;
  logic         [     NPH-1:0]                 evt_wake_timeout;
  logic         [     NPH-1:0]                 evt_ready_stuck;
  logic         [     NPH-1:0]                 evt_ready_lost;
  logic         [     NPH-1:0]                 period_start;
  logic         [     NPH-1:0]                 truncated;
  rail_cause_t                                 rail_cause;
  phase_cause_t [     NPH-1:0]                 phase_cause;
  logic                                        rail_trip;
  logic         [     NPH-1:0]                 truncate;
  logic         [     NPH-1:0]                 oc_hold;
  logic         [     NPH-1:0]                 drive_ok;
  logic         [     NPH-1:0]                 force_low;
  logic         [     NPH-1:0]                 usable;
  logic                                        rail_run;
  logic                                        vin_uv;
  logic         [     NPH-1:0]                 phase_on;
  logic                                        trunc_flag;
  pwm_e         [     NPH-1:0]                 pwm;

  mrm_phase_ctrl u_ctrl (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_usable          (usable),
      .i_ranked          (i_ranked),
      .i_rank            (i_rank),
      .i_usable_count    (i_usable_count),
      .i_hint_need       (i_hint_need),
      .i_hold_need       (i_hold_need),
      .i_ready_sync      (ready_sync),
      .i_rail_run        (rail_run),
      .i_force_low       (force_low),
      .i_loop_state      (i_loop_state),
      .i_fast            (i_fast),
      .i_period_start    (period_start),
      .i_est_valid       (i_est_valid),
      .i_est             (i_est),
      .o_phase_en        (phase_en),
      .o_switching       (switching),
      .o_switching_nxt   (switching_nxt),
      .o_slot            (slot),
      .o_state           (state),
      .o_weight          (weight),
      .o_weight_nxt      (weight_nxt),
      .o_wake_lat        (wake_lat),
      .o_n_target        (n_target),
      .o_phases_ready    (phases_ready),
      .o_evt_wake_timeout(evt_wake_timeout),
      .o_evt_ready_stuck (evt_ready_stuck),
      .o_evt_ready_lost  (evt_ready_lost)
  );

  always_comb begin
    for (int p = 0; p < NPH; p++) begin
      phase_on[p] = state[p] == 3'(PH_ON);
    end
  end

  mrm_protect u_protect (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_imon_valid      (i_imon_valid),
      .i_imon_data       (i_imon_data),
      .i_err_valid       (i_err_valid),
      .i_err_raw         (i_err_raw),
      .i_vinf_valid      (i_vinf_valid),
      .i_vinf            (i_vinf),
      .i_ready_sync      (ready_sync),
      .i_fault_sync      (fault_sync),
      .i_phase_en        (phase_en),
      .i_loop_state      (i_loop_state),
      .i_period_start    (period_start),
      .i_truncated       (truncated),
      .i_switching       (switching),
      .i_phase_on        (phase_on),
      .i_accept          (i_accept),
      .o_trunc_flag      (trunc_flag),
      .i_ss_timeout      (i_ss_timeout),
      .i_evt_wake_timeout(evt_wake_timeout),
      .i_evt_ready_stuck (evt_ready_stuck),
      .i_evt_ready_lost  (evt_ready_lost),
      .i_rail_cause_clr  (i_rail_cause_clr),
      .i_phase_cause_clr (i_phase_cause_clr),
      .o_rail_cause      (rail_cause),
      .o_phase_cause     (phase_cause),
      .o_rail_trip       (rail_trip),
      .o_truncate        (truncate),
      .o_oc_hold         (oc_hold),
      .o_drive_ok        (drive_ok),
      .o_force_low       (force_low),
      .o_usable          (usable),
      .o_rail_run        (rail_run),
      .o_vin_uv          (vin_uv)
  );

  for (genvar p = 0; p < NPH; p++) begin : g_chan
    mrm_dpwm_chan u_chan (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_min_on          (i_cfg.min_on),
        .i_min_off         (i_cfg.min_off),
        .i_skip_mode       (i_skip_mode),
        .i_open_skip       (i_open_skip),
        .i_rule_armed      (i_rule_armed[p]),
        .i_rail_off        (i_rail_off),
        .i_fast            (i_fast),
        .i_member          (i_member[p]),
        .i_start_hit       (i_start_hit[p]),
        .i_next_load       (i_next_load[p]),
        .i_next_dp         (i_next_dp),
        .i_next_frac       (i_next_frac),
        .i_next_base       (i_next_base),
        .i_next_min_on     (i_cfg.min_on),
        .i_next_on         (i_next_on),
        .i_next_on_carry   (i_next_on_carry),
        .i_next_short      (i_next_short),
        .i_next_short_carry(i_next_short_carry),
        .i_drive_ok        (drive_ok[p]),
        .i_truncate        (truncate[p]),
        .i_oc_hold         (oc_hold[p]),
        .i_force_low       (force_low[p]),
        .i_zc              (i_zc[p]),
        .o_pwm             (pwm[p]),
        .o_period_start    (period_start[p]),
        .o_truncated       (truncated[p]),
        .o_output_skip     (),
        .o_dcm             (),
        .o_dp              ()
    );
  end

  // ---------------------------------------------------------------------------
  // Input rules
  // ---------------------------------------------------------------------------
  // Samples are accepted at least 24 cycles apart, and the soft-start timeout
  // comes only in the cycle after an accept outside OFF and CLOSED
  localparam int ACCEPT_GAP = 23;
  localparam int GAP_W = 5;

  logic [GAP_W-1:0] accept_gap_r;
  logic             accept_soft_r;
  logic             loop_state_ok;
  logic             accept_ok;
  logic             timeout_ok;

  assign loop_state_ok = i_loop_state inside {LOOP_OFF, LOOP_WAIT, LOOP_SS, LOOP_CLOSED, LOOP_SS_CLOSED};
  assign accept_ok = !i_accept || (accept_gap_r >= GAP_W'(ACCEPT_GAP));
  assign timeout_ok = !i_ss_timeout || accept_soft_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_gap_r  <= GAP_W'(ACCEPT_GAP);
      accept_soft_r <= 1'b0;
    end else begin
      if (i_accept) begin
        accept_gap_r <= '0;
      end else if (accept_gap_r < GAP_W'(ACCEPT_GAP)) begin
        accept_gap_r <= accept_gap_r + 1'b1;
      end
      accept_soft_r <= i_accept && (i_loop_state != LOOP_OFF) && (i_loop_state != LOOP_CLOSED);
    end
  end

  // ---------------------------------------------------------------------------
  // Drive conditions of the previous cycle
  // ---------------------------------------------------------------------------
  // The rail runs and a phase may drive as protection defines it. While OV
  // is latched the overvoltage hold keeps an enabled and ready phase LOW, or
  // HIGH until MIN_ON, although the rail has stopped. A new pulse needs the
  // rail to run.
  logic           run_spec;
  logic [NPH-1:0] phase_ok;
  logic [NPH-1:0] allowed;
  logic [NPH-1:0] driven;
  logic [NPH-1:0] high;
  logic [NPH-1:0] ready_r;
  logic [NPH-1:0] allowed_r;
  logic [NPH-1:0] running_r;
  logic [NPH-1:0] high_r;

  assign run_spec = i_cfg.rail_en && (rail_cause == '0) && !vin_uv && (usable != '0);

  always_comb begin
    for (int p = 0; p < NPH; p++) begin
      phase_ok[p] = ready_sync[p] && phase_en[p] && (phase_cause[p] == '0);
      driven[p]   = (pwm[p] != PWM_TRI);
      high[p]     = (pwm[p] == PWM_HIGH);
    end
  end

  assign allowed = phase_ok & {NPH{run_spec || rail_cause.ov}};

  always_ff @(posedge i_clk) begin
    ready_r   <= i_rst_n ? ready_sync : '0;
    allowed_r <= i_rst_n ? allowed : '0;
    running_r <= i_rst_n ? phase_ok & {NPH{run_spec}} : '0;
    high_r    <= high;
  end

  logic ready_ok;
  logic drive_ok_spec;
  logic rise_ok;
  logic run_ok;

  assign ready_ok      = (driven & ~ready_r) == '0;
  assign drive_ok_spec = (driven & ~allowed_r) == '0;
  assign rise_ok       = (high & ~high_r & ~running_r) == '0;
  assign run_ok        = (rail_run == run_spec);

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    assume (loop_state_ok);
    assume (accept_ok);
    assume (timeout_ok);
  end

  a_tri_ready :
  assert property (@(posedge i_clk) init_r || ready_ok);
  a_tri_drive :
  assert property (@(posedge i_clk) init_r || drive_ok_spec);
  a_rise :
  assert property (@(posedge i_clk) init_r || rise_ok);
  a_rail_run :
  assert property (@(posedge i_clk) init_r || run_ok);
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  int unsigned fails      [4];
  int unsigned hits       [4];
  int unsigned held;
  logic        rail_run_r;

  for (genvar p = 0; p < NPH; p++) begin : g_check
    a_tri_ready :
    assert property (pwm[p] != PWM_TRI |-> $past(i_rst_n && ready_sync[p]))
    else fails[0]++;
    a_tri_drive :
    assert property (pwm[p] != PWM_TRI |-> $past(i_rst_n && allowed[p]))
    else fails[1]++;
    a_rise :
    assert property (pwm[p] == PWM_HIGH && $past(
        pwm[p]
    ) != PWM_HIGH |-> $past(
        i_rst_n && phase_ok[p] && run_spec
    ))
    else fails[2]++;
  end

  a_rail_run :
  assert property (rail_run == run_spec)
  else fails[3]++;

  // Attempts of each property, and the cycles driven under the OV hold
  always @(posedge i_clk) begin
    rail_run_r <= rail_run;
    hits[0] += 32'($countones(driven));
    hits[1] += 32'($countones(driven));
    hits[2] += 32'($countones(high & ~high_r));
    hits[3] += 32'(rail_run);
    held += 32'($countones(driven & ~{NPH{rail_run_r}}));
  end
`endif

endmodule
