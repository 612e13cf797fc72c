// =============================================================================
// mrm_phase_mgr.sv : phase manager, ranks, ramps, estimate and balance
// =============================================================================

module mrm_phase_mgr
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  cfg_t                                       i_cfg,
    // Protection and power stages
    input  logic        [     NPH-1:0]                 i_usable,
    input  logic        [     NPH-1:0]                 i_ready_sync,
    input  logic                                       i_rail_run,
    input  logic        [     NPH-1:0]                 i_force_low,
    input  logic        [     NPH-1:0]                 i_truncated,
    // Compensator
    input  loop_state_e                                i_loop_state,
    input  logic                                       i_fast,
    // Sense and divider
    input  logic                                       i_itot_valid,
    input  itot_t                                      i_itot,
    input  ical_t       [     NPH-1:0]                 i_avg,
    input  logic                                       i_share_valid,
    input  share_t                                     i_share,
    // DPWM
    input  logic        [     NPH-1:0]                 i_period_start,
    input  logic        [     NPH-1:0]                 i_output_skip,
    // Hint scheduler, per rank
    input  logic        [     NPH-1:0]                 i_prearm,
    input  logic        [     NPH-1:0]                 i_hold,
    // Phase enables and switching set
    output logic        [     NPH-1:0]                 o_phase_en,
    output logic        [     NPH-1:0]                 o_switching,
    output logic        [     NPH-1:0][  PH_IDX_W-1:0] o_slot,
    output logic        [PH_CNT_W-1:0]                 o_n_switching,
    output logic        [PH_CNT_W-1:0]                 o_n_target,
    output trim_t       [     NPH-1:0]                 o_trim,
    output logic        [    N8_W-1:0]                 o_n8,
    output logic                                       o_phases_ready,
    // Compensator bank
    output bank_t                                      o_bank,
    output logic                                       o_bank_change,
    // Hint scheduler, per rank
    output logic        [     NPH-1:0][WAKE_LAT_W-1:0] o_rank_wake_lat,
    output logic        [     NPH-1:0]                 o_rank_on_full,
    output logic        [PH_CNT_W-1:0]                 o_usable_count,
    // Events to protection
    output logic        [     NPH-1:0]                 o_evt_wake_timeout,
    output logic        [     NPH-1:0]                 o_evt_ready_stuck,
    output logic        [     NPH-1:0]                 o_evt_ready_lost,
    // Telemetry
    output logic        [     NPH-1:0][           2:0] o_phase_state,
    output logic        [     NPH-1:0]                 o_ramp,
    output logic        [     NPH-1:0][  WEIGHT_W-1:0] o_weight,
    output logic        [     NPH-1:0][WAKE_LAT_W-1:0] o_wake_lat,
    output itot_t                                      o_est
);

  // ---------------------------------------------------------------------------
  // Rank map and hint requests
  // ---------------------------------------------------------------------------
  logic [     NPH-1:0]               ranked_r;
  logic [     NPH-1:0][PH_IDX_W-1:0] rank_r;
  logic [PH_CNT_W-1:0]               usable_count_r;
  logic [PH_CNT_W-1:0]               hint_need_r;
  logic [PH_CNT_W-1:0]               hold_need_r;
  logic [PH_CNT_W-1:0]               hold_top;
  logic [PH_CNT_W-1:0]               usable_count;
  logic [PH_CNT_W-1:0]               hint_top;
  logic [     NPH-1:0]               hint_rank;

  assign usable_count = PH_CNT_W'($countones(i_usable));
  assign hint_rank    = i_prearm;

  // Pre-activation adds a rank, a hold only keeps it from being shed
  always_comb begin
    hint_top = '0;
    hold_top = '0;
    for (int r = 0; r < NPH; r++) begin
      if (hint_rank[r]) begin
        hint_top = PH_CNT_W'(r + 1);
      end
      if (i_hold[r]) begin
        hold_top = PH_CNT_W'(r + 1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ranked_r       <= '0;
      rank_r         <= '0;
      usable_count_r <= '0;
      hint_need_r    <= '0;
      hold_need_r    <= '0;
    end else begin
      logic [PH_IDX_W-1:0] position;
      position = '0;
      for (int p = 0; p < NPH; p++) begin
        rank_r[p] <= i_usable[p] ? position : '0;
        position = position + PH_IDX_W'(i_usable[p]);
      end
      ranked_r       <= i_usable;
      usable_count_r <= usable_count;
      hint_need_r    <= (hint_top < usable_count) ? hint_top : usable_count;
      hold_need_r    <= hold_top;
    end
  end

  // ---------------------------------------------------------------------------
  // Load estimate
  // ---------------------------------------------------------------------------
  logic est_valid;

  mrm_phase_est u_est (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_est_k     (i_cfg.est_k),
      .i_itot_valid(i_itot_valid),
      .i_itot      (i_itot),
      .o_est_valid (est_valid),
      .o_est       (o_est)
  );

  // ---------------------------------------------------------------------------
  // Phase state machines
  // ---------------------------------------------------------------------------
  logic [NPH-1:0]               switching_nxt;
  logic [NPH-1:0][WEIGHT_W-1:0] weight_nxt;
  logic [NPH-1:0][         2:0] state;

  mrm_phase_ctrl u_ctrl (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_usable          (i_usable),
      .i_ranked          (ranked_r),
      .i_rank            (rank_r),
      .i_usable_count    (usable_count_r),
      .i_hint_need       (hint_need_r),
      .i_hold_need       (hold_need_r),
      .i_ready_sync      (i_ready_sync),
      .i_rail_run        (i_rail_run),
      .i_force_low       (i_force_low),
      .i_loop_state      (i_loop_state),
      .i_fast            (i_fast),
      .i_period_start    (i_period_start),
      .i_est_valid       (est_valid),
      .i_est             (o_est),
      .o_phase_en        (o_phase_en),
      .o_switching       (o_switching),
      .o_switching_nxt   (switching_nxt),
      .o_slot            (o_slot),
      .o_state           (state),
      .o_weight          (o_weight),
      .o_weight_nxt      (weight_nxt),
      .o_wake_lat        (o_wake_lat),
      .o_n_target        (o_n_target),
      .o_phases_ready    (o_phases_ready),
      .o_evt_wake_timeout(o_evt_wake_timeout),
      .o_evt_ready_stuck (o_evt_ready_stuck),
      .o_evt_ready_lost  (o_evt_ready_lost)
  );

  assign o_phase_state = state;

  // ---------------------------------------------------------------------------
  // Current balance
  // ---------------------------------------------------------------------------
  logic [NPH-1:0] phase_on;
  logic [NPH-1:0] phase_ramp;

  always_comb begin
    for (int p = 0; p < NPH; p++) begin
      phase_on[p]   = state[p] == PH_ON;
      phase_ramp[p] = (state[p] == PH_RAMP_IN) || (state[p] == PH_RAMP_OUT);
    end
  end

  assign o_ramp = phase_ramp;

  mrm_phase_balance u_balance (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_kp         (i_cfg.bal_kp),
      .i_ki         (i_cfg.bal_ki),
      .i_lim        (i_cfg.bal_lim),
      .i_fast       (i_fast),
      .i_on         (phase_on),
      .i_ramp       (phase_ramp),
      .i_truncated  (i_truncated),
      .i_output_skip(i_output_skip),
      .i_share_valid(i_share_valid),
      .i_share      (i_share),
      .i_avg        (i_avg),
      .o_trim       (o_trim)
  );

  // ---------------------------------------------------------------------------
  // Counts and bank select
  // ---------------------------------------------------------------------------
  logic  [PH_CNT_W-1:0] n_switching_r;
  logic  [PH_CNT_W-1:0] n_switching_nxt;
  logic  [    N8_W-1:0] n8_r;
  logic  [    N8_W-1:0] n8_nxt;
  bank_t                bank_r;
  bank_t                bank_nxt;
  logic  [PH_IDX_W-1:0] bank_field;
  logic                 bank_change_r;

  always_comb begin
    n_switching_nxt = PH_CNT_W'($countones(switching_nxt));
    n8_nxt          = '0;
    for (int p = 0; p < NPH; p++) begin
      n8_nxt = n8_nxt + N8_W'(weight_nxt[p]);
    end
    bank_field = (n_switching_nxt == '0) ? '0 : PH_IDX_W'(n_switching_nxt - 1'b1);
    bank_nxt   = i_cfg.bank_map[BANK_W*bank_field+:BANK_W];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      n_switching_r <= '0;
      n8_r          <= '0;
      bank_r        <= '0;
      bank_change_r <= 1'b0;
    end else begin
      n_switching_r <= n_switching_nxt;
      n8_r          <= n8_nxt;
      bank_r        <= bank_nxt;
      bank_change_r <= (n_switching_nxt != n_switching_r) || (bank_nxt != bank_r);
    end
  end

  assign o_n_switching = n_switching_r;
  assign o_n8          = n8_r;
  assign o_bank        = bank_r;
  assign o_bank_change = bank_change_r;

  // ---------------------------------------------------------------------------
  // Per-rank view for the hint scheduler
  // ---------------------------------------------------------------------------
  logic [NPH-1:0][WAKE_LAT_W-1:0] rank_wake_lat_r;
  logic [NPH-1:0]                 rank_on_full_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rank_wake_lat_r <= '0;
      rank_on_full_r  <= '0;
    end else begin
      for (int r = 0; r < NPH; r++) begin
        logic [WAKE_LAT_W-1:0] latency;
        logic                  full;
        latency = '0;
        full    = 1'b0;
        for (int p = 0; p < NPH; p++) begin
          if (ranked_r[p] && rank_r[p] == PH_IDX_W'(r)) begin
            latency = latency | o_wake_lat[p];
            full    = full | phase_on[p];
          end
        end
        rank_wake_lat_r[r] <= latency;
        rank_on_full_r[r]  <= full;
      end
    end
  end

  assign o_rank_wake_lat = rank_wake_lat_r;
  assign o_rank_on_full  = rank_on_full_r;
  assign o_usable_count  = usable_count_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_n8_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      n8_r <= N8_W'(WEIGHT_FULL) * N8_W'(n_switching_r));
  a_count_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) n_switching_r == PH_CNT_W'($countones(
      o_switching
  )));
  a_bank_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bank_change == ((n_switching_r != $past(
      n_switching_r
  )) || (o_bank != $past(
      o_bank
  ))));

  // The per-rank view is one register behind the rank map
  a_rank_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      rank_on_full_r
  ) <= $past(
      usable_count_r
  ));
`endif

endmodule
