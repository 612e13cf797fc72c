// =============================================================================
// mrm_dpwm.sv : master period, slot offsets and eight PWM channels
// =============================================================================

module mrm_dpwm
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  cfg_t                                     i_cfg,
    // Compensator
    input  logic                                     i_duty_valid,
    input  duty_t                                    i_duty,
    input  loop_state_e                              i_loop_state,
    input  logic                                     i_fast,
    input  logic                                     i_ss_skip,
    // Phase manager
    input  logic        [     NPH-1:0]               i_switching,
    input  logic        [     NPH-1:0][PH_IDX_W-1:0] i_slot,
    input  logic        [PH_CNT_W-1:0]               i_n_switching,
    input  trim_t       [     NPH-1:0]               i_trim,
    input  logic        [     NPH-1:0]               i_ramp,
    input  logic        [     NPH-1:0]               i_ramp_in,
    // Sense
    input  logic                                     i_itot_valid,
    input  itot_t                                    i_itot,
    // Protection and sense
    input  logic        [     NPH-1:0]               i_drive_ok,
    input  logic        [     NPH-1:0]               i_truncate,
    input  logic        [     NPH-1:0]               i_oc_hold,
    input  logic        [     NPH-1:0]               i_force_low,
    input  logic        [     NPH-1:0]               i_zc,
    // Outputs
    output pwm_e        [     NPH-1:0]               o_pwm,
    output logic        [     NPH-1:0]               o_period_start,
    output logic        [     NPH-1:0]               o_truncated,
    output logic        [     NPH-1:0]               o_output_skip,
    output logic                                     o_wrap
);

  // Period is sampled this many counts before the wrap, so that every
  // on-count used at or after the wrap is already computed with it
  localparam int PERIOD_LEAD = 32;

  // Slot bias integrator, time constant 2^BIAS_SHIFT cycles
  localparam int BIAS_SHIFT = 12;
  localparam int BIAS_CORR_W = 12;
  localparam int BIAS_ACC_W = BIAS_SHIFT + BIAS_CORR_W - 1;
  localparam int BIAS_IN_W = DUTY_W + 2;
  localparam int BIAS_ERR_W = 10;
  localparam int BIAS_SUM_W = BIAS_ERR_W + PH_IDX_W;
  localparam int BIAS_CLIP = 128;

  localparam int PROD_W = DUTY_W + PERIOD_W;
  localparam int BASE_W = PERIOD_W + 1;

  // Ramp steps in on-counts with 16 fraction bits
  localparam int STEP_W = 22;
  localparam int STEP_ADJ_W = 26;
  localparam int STEP_DIFF_W = STEP_W + PH_CNT_W + 1;
  localparam int SHARE_Q_W = ITOT_W;
  localparam int RAMP_OUT_GAIN = 384;
  localparam int RAMP_IN_GAIN = 3511;
  localparam int RAMP_IN_SHIFT = 3;
  localparam int MULT_W = PERIOD_W + 1;
  localparam int MAC_W = PROD_W + 3;
  localparam int NUM_W = 14;
  localparam int OFFSET_PROD_W = NUM_W + SLOT_RCP_W;
  localparam period_t NEVER = '1;

  // ---------------------------------------------------------------------------
  // Slot reciprocal table, ceil(2^18 / (2N))
  // ---------------------------------------------------------------------------
  function automatic logic [SLOT_RCP_W-1:0] slot_rcp(input logic [PH_CNT_W-1:0] n);
    case (n)
      4'd1:    slot_rcp = 18'd131072;
      4'd2:    slot_rcp = 18'd65536;
      4'd3:    slot_rcp = 18'd43691;
      4'd4:    slot_rcp = 18'd32768;
      4'd5:    slot_rcp = 18'd26215;
      4'd6:    slot_rcp = 18'd21846;
      4'd7:    slot_rcp = 18'd18725;
      4'd8:    slot_rcp = 18'd16384;
      default: slot_rcp = '0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Master counter and period latch
  // ---------------------------------------------------------------------------
  period_t                              master_cnt_r;
  period_t                              period_r;
  period_t                              period_ahead_r;
  period_t                              period_in;
  logic                                 last_r;
  logic                                 wrap_r;
  logic    [     NPH-1:0]               switch_r;
  logic    [     NPH-1:0][PH_IDX_W-1:0] slot_r;
  logic    [PH_CNT_W-1:0]               n_act_r;

  assign period_in = (i_cfg.period < period_t'(PERIOD_MIN)) ? period_t'(PERIOD_MIN) :
                     (i_cfg.period > period_t'(PERIOD_MAX)) ? period_t'(PERIOD_MAX) : i_cfg.period;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      master_cnt_r   <= '0;
      period_r       <= RST_PERIOD;
      period_ahead_r <= RST_PERIOD;
      last_r         <= 1'b0;
      wrap_r         <= 1'b1;
      switch_r       <= '0;
      slot_r         <= '0;
      n_act_r        <= '0;
    end else begin
      if (last_r) begin
        master_cnt_r <= '0;
        period_r     <= period_ahead_r;
        switch_r     <= i_switching;
        slot_r       <= i_slot;
        n_act_r      <= i_n_switching;
      end else begin
        master_cnt_r <= master_cnt_r + 1'b1;
      end
      last_r <= !last_r && (master_cnt_r == period_r - period_t'(2));
      wrap_r <= last_r;
      if (master_cnt_r == period_r - period_t'(PERIOD_LEAD)) begin
        period_ahead_r <= period_in;
      end
    end
  end

  assign o_wrap = wrap_r;

  // ---------------------------------------------------------------------------
  // Slot offsets, one per cycle after the wrap
  // ---------------------------------------------------------------------------
  logic    [     PH_IDX_W-1:0] seq_slot_r;
  logic                        seq_busy_r;
  logic    [        NUM_W-1:0] num_r;
  logic    [   SLOT_RCP_W-1:0] rcp_r;
  logic    [OFFSET_PROD_W-1:0] offset_prod_r;
  logic    [     PH_IDX_W-1:0] prod_slot_r;
  logic                        prod_valid_r;
  period_t [          NPH-1:0] offset_r;
  period_t [          NPH-1:0] hit_cnt_r;
  logic    [        NUM_W-1:0] two_period;

  assign two_period = NUM_W'({period_r, 1'b0});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_slot_r    <= '0;
      seq_busy_r    <= 1'b0;
      num_r         <= '0;
      rcp_r         <= '0;
      offset_prod_r <= '0;
      prod_slot_r   <= '0;
      prod_valid_r  <= 1'b0;
      offset_r      <= {{(NPH - 1) {NEVER}}, period_t'(0)};
      hit_cnt_r     <= {NPH{NEVER}};
    end else begin
      // Numerator 2jP + N
      if (wrap_r) begin
        seq_slot_r <= PH_IDX_W'(1);
        seq_busy_r <= 1'b1;
        num_r      <= two_period + NUM_W'(n_act_r);
      end else if (seq_busy_r) begin
        seq_slot_r <= seq_slot_r + 1'b1;
        seq_busy_r <= (seq_slot_r != PH_IDX_W'(NPH - 1));
        num_r      <= num_r + two_period;
      end
      rcp_r <= slot_rcp(n_act_r);

      // Multiply by 1/(2N)
      offset_prod_r <= num_r * rcp_r;
      prod_slot_r <= seq_slot_r;
      prod_valid_r <= seq_busy_r;

      // Store, or park slots beyond N where the count never reaches
      if (last_r) begin
        offset_r <= {{(NPH - 1) {NEVER}}, period_t'(0)};
      end else if (prod_valid_r) begin
        offset_r[prod_slot_r] <= ({1'b0, prod_slot_r} < n_act_r) ?
            offset_prod_r[SLOT_RCP_W+:PERIOD_W] : NEVER;
      end

      // Count one before each offset, slot 0 being taken at the wrap
      for (int p = 0; p < NPH; p++) begin
        hit_cnt_r[p] <= (slot_r[p] == '0) ? NEVER : offset_r[slot_r[p]] - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Period start hits, one cycle ahead of the start
  // ---------------------------------------------------------------------------
  // Slot 0 starts in the wrap cycle itself, so its hit is taken from the same
  // inputs that the wrap latches rather than from the latched copies.
  logic [NPH-1:0] start_hit;

  always_comb begin
    for (int p = 0; p < NPH; p++) begin
      if (last_r) begin
        start_hit[p] = i_switching[p] && (i_slot[p] == '0);
      end else begin
        start_hit[p] = switch_r[p] && (master_cnt_r == hit_cnt_r[p]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ramp steps
  // ---------------------------------------------------------------------------
  typedef logic [STEP_W-1:0] ramp_step_t;
  typedef logic signed [STEP_ADJ_W-1:0] ramp_adj_t;
  typedef logic signed [STEP_DIFF_W-1:0] ramp_diff_t;
  typedef logic [SHARE_Q_W-1:0] ramp_q_t;
  typedef logic [SHARE_Q_W+COUNT_RCP_W-1:0] ramp_share_prod_t;
  typedef logic [SHARE_Q_W+12:0] ramp_gain_prod_t;
  typedef logic signed [STEP_DIFF_W+COUNT_RCP_W:0] ramp_on_prod_t;

  typedef enum logic [1:0] {
    RAMP_NONE,
    RAMP_JOIN,
    RAMP_SHED,
    RAMP_HOLD
  } ramp_class_e;

  localparam ramp_step_t RAMP_MAX = '1;

  logic                               share_prod_valid_r;
  ramp_share_prod_t                   share_prod_r;
  logic                               share_valid_r;
  ramp_q_t                            share_r;
  ramp_step_t                         step_out_r;
  ramp_step_t                         step_in_r;
  ramp_gain_prod_t                    step_out_full;
  ramp_gain_prod_t                    step_in_full;
  ramp_class_e      [        NPH-1:0] ramp_class;
  ramp_class_e      [        NPH-1:0] ramp_class_r;
  logic             [   PH_CNT_W-1:0] count_join;
  logic             [   PH_CNT_W-1:0] count_shed;
  logic             [   PH_CNT_W-1:0] count_hold;
  ramp_diff_t                         ramp_diff;
  ramp_diff_t                         ramp_diff_r;
  logic             [COUNT_RCP_W-1:0] ramp_rcp_r;
  ramp_step_t                         join_step_r;
  ramp_step_t                         shed_step_r;
  ramp_on_prod_t                      hold_prod;
  ramp_adj_t                          hold_step;
  ramp_adj_t        [        NPH-1:0] ramp_adj_r;

  // Share per phase and the two steps, three cycles after the total current
  assign step_out_full = ramp_gain_prod_t'(share_r) * ramp_gain_prod_t'(RAMP_OUT_GAIN);
  assign step_in_full  = (ramp_gain_prod_t'(share_r) * ramp_gain_prod_t'(RAMP_IN_GAIN) +
                          ramp_gain_prod_t'(1 << (RAMP_IN_SHIFT - 1))) >> RAMP_IN_SHIFT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      share_prod_valid_r <= 1'b0;
      share_prod_r       <= '0;
      share_valid_r      <= 1'b0;
      share_r            <= '0;
      step_out_r         <= '0;
      step_in_r          <= '0;
    end else begin
      share_prod_valid_r <= i_itot_valid;
      if (i_itot_valid) begin
        share_prod_r <= (i_itot[ITOT_W-1] ? '0 : ramp_share_prod_t'(i_itot)) *
            ramp_share_prod_t'(count_recip(i_n_switching));
      end
      share_valid_r <= share_prod_valid_r;
      if (share_prod_valid_r) begin
        share_r <= ramp_q_t'((share_prod_r + ramp_share_prod_t'(1 << (RCP_SHIFT - 1))) >> RCP_SHIFT);
      end
      if (share_valid_r) begin
        step_out_r <= (step_out_full > ramp_gain_prod_t'(RAMP_MAX)) ? RAMP_MAX :
            ramp_step_t'(step_out_full);
        step_in_r <= (step_in_full > ramp_gain_prod_t'(RAMP_MAX)) ? RAMP_MAX :
            ramp_step_t'(step_in_full);
      end
    end
  end

  // Each phase of the phase manager's set takes its own step, and the phases
  // ON share out the opposite of the steps of the ramping phases that switch
  always_comb begin
    count_join = '0;
    count_shed = '0;
    count_hold = '0;
    for (int p = 0; p < NPH; p++) begin
      if (!i_switching[p]) begin
        ramp_class[p] = RAMP_NONE;
      end else if (i_ramp_in[p]) begin
        ramp_class[p] = RAMP_JOIN;
      end else if (i_ramp[p]) begin
        ramp_class[p] = RAMP_SHED;
      end else begin
        ramp_class[p] = RAMP_HOLD;
      end
      if (switch_r[p]) begin
        count_join = count_join + PH_CNT_W'(ramp_class[p] == RAMP_JOIN);
        count_shed = count_shed + PH_CNT_W'(ramp_class[p] == RAMP_SHED);
        count_hold = count_hold + PH_CNT_W'(ramp_class[p] == RAMP_HOLD);
      end
    end
  end

  assign ramp_diff = ramp_diff_t'(count_shed) * ramp_diff_t'(step_out_r) -
      ramp_diff_t'(count_join) * ramp_diff_t'(step_in_r);

  assign hold_prod = ramp_on_prod_t'(ramp_diff_r) * $signed(
      {1'b0, ramp_rcp_r}
  ) + ramp_on_prod_t'(1 <<< (RCP_SHIFT - 1));
  assign hold_step = ramp_adj_t'(hold_prod >>> RCP_SHIFT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ramp_class_r <= {NPH{RAMP_NONE}};
      ramp_diff_r  <= '0;
      ramp_rcp_r   <= '0;
      join_step_r  <= '0;
      shed_step_r  <= '0;
      ramp_adj_r   <= '0;
    end else begin
      ramp_class_r <= ramp_class;
      ramp_diff_r  <= ramp_diff;
      ramp_rcp_r   <= count_recip(count_hold);
      join_step_r  <= step_in_r;
      shed_step_r  <= step_out_r;
      for (int p = 0; p < NPH; p++) begin
        unique case (ramp_class_r[p])
          RAMP_JOIN: ramp_adj_r[p] <= ramp_adj_t'(join_step_r);
          RAMP_SHED: ramp_adj_r[p] <= -ramp_adj_t'(shed_step_r);
          RAMP_HOLD: ramp_adj_r[p] <= hold_step;
          default:   ramp_adj_r[p] <= '0;
        endcase
      end
    end
  end

  // A joining phase's first start takes half the product, so that its ripple
  // starts centred on zero current
  logic [NPH-1:0] fresh;
  logic [NPH-1:0] fresh_r;

  assign fresh = ~switch_r | fresh_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= '1;
    end else begin
      fresh_r <= fresh & ~o_period_start;
    end
  end

  // ---------------------------------------------------------------------------
  // Duty register and shared on-count multiplier
  // ---------------------------------------------------------------------------
  typedef logic signed [BIAS_CORR_W-1:0] bias_corr_t;

  duty_t                      duty_r;
  bias_corr_t  [     NPH-1:0] slot_corr;
  bias_corr_t                 turn_corr;
  logic        [PH_IDX_W-1:0] turn_r;
  logic signed [  DUTY_W+1:0] dp_sum;
  duty_t                      dp_clamp;
  duty_t                      mul_dp_r;
  period_t                    mul_period_r;
  logic        [PH_IDX_W-1:0] mul_phase_r;
  logic        [  MULT_W-1:0] mul_mult_r;
  logic signed [STEP_ADJ_W:0] mul_adj2_r;
  logic signed [   MAC_W-1:0] prod_r;
  duty_t                      prod_dp_r;
  period_t                    prod_period_r;
  logic        [PH_IDX_W-1:0] prod_phase_r;
  logic        [    PROD_W:0] on_prod;
  logic        [  MULT_W-1:0] mult_pick;
  logic signed [   MAC_W-1:0] mac_sum;

  // Twice the product plus twice the step, so that the halved first start
  // costs no pipeline stage
  assign mult_pick = (i_ramp_in[turn_r] && fresh[turn_r]) ? MULT_W'(period_ahead_r) :
      {period_ahead_r, 1'b0};
  assign mac_sum = $signed({1'b0, mul_dp_r}) * $signed({1'b0, mul_mult_r}) + MAC_W'(mul_adj2_r);

  assign dp_sum = $signed(
      {2'b00, duty_r}
  ) + (DUTY_W + 2)'(i_trim[turn_r]) + (DUTY_W + 2)'(turn_corr);

  always_comb begin
    if (dp_sum[DUTY_W+1]) begin
      dp_clamp = '0;
    end else if (dp_sum[DUTY_W]) begin
      dp_clamp = '1;
    end else begin
      dp_clamp = dp_sum[DUTY_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      duty_r        <= '0;
      turn_r        <= '0;
      mul_dp_r      <= '0;
      mul_period_r  <= RST_PERIOD;
      mul_phase_r   <= '0;
      mul_mult_r    <= '0;
      mul_adj2_r    <= '0;
      prod_r        <= '0;
      prod_dp_r     <= '0;
      prod_period_r <= RST_PERIOD;
      prod_phase_r  <= '0;
    end else begin
      // The compensator clears D in OFF without a duty strobe, so the copy
      // follows it there
      if (i_loop_state == LOOP_OFF) begin
        duty_r <= '0;
      end else if (i_duty_valid) begin
        duty_r <= i_duty;
      end
      turn_r        <= turn_r + 1'b1;
      mul_dp_r      <= dp_clamp;
      mul_period_r  <= period_ahead_r;
      mul_phase_r   <= turn_r;
      mul_mult_r    <= mult_pick;
      mul_adj2_r    <= {ramp_adj_r[turn_r], 1'b0};
      prod_r        <= mac_sum;
      prod_dp_r     <= mul_dp_r;
      prod_period_r <= mul_period_r;
      prod_phase_r  <= mul_phase_r;
    end
  end

  // Halved product plus the ramp step, cut at zero
  assign on_prod = prod_r[MAC_W-1] ? '0 : prod_r[MAC_W-2:1];

  // ---------------------------------------------------------------------------
  // Slot bias correction
  // ---------------------------------------------------------------------------
  // Each slot takes the duty at its own point of the master period, so an
  // error ripple that the sampling aliases onto the master period gives every
  // slot its own mean Dp. Each slot integrates the held Dp of its phase less
  // the duty and trim, less the mean of that error over the integrating
  // phases, and the result is fed back into Dp.
  typedef logic signed [BIAS_ACC_W-1:0] bias_acc_t;
  typedef logic signed [BIAS_IN_W-1:0] bias_in_t;
  typedef logic signed [BIAS_ERR_W-1:0] bias_err_t;
  typedef logic signed [BIAS_SUM_W-1:0] bias_sum_t;
  typedef logic signed [BIAS_SUM_W+COUNT_RCP_W:0] bias_err_prod_t;
  typedef logic signed [BIAS_ACC_W+2:0] bias_total_t;
  typedef logic signed [BIAS_ACC_W+COUNT_RCP_W+3:0] bias_prod_t;

  localparam bias_acc_t BIAS_ACC_MAX = {1'b0, {(BIAS_ACC_W - 1) {1'b1}}};
  localparam bias_acc_t BIAS_ACC_MIN = {1'b1, {(BIAS_ACC_W - 1) {1'b0}}};
  localparam period_t BIAS_SUM_AT = period_t'(2);
  localparam period_t BIAS_MEAN_AT = period_t'(3);
  localparam period_t BIAS_REMOVE_AT = period_t'(4);

  duty_t          [     NPH-1:0] chan_dp;
  bias_acc_t      [     NPH-1:0] bias_acc_r;
  logic                          closed;
  logic                          pending;
  logic                          wrap_change;
  logic                          wrap_change_r;
  logic           [     NPH-1:0] moved;
  logic           [     NPH-1:0] moved_r;
  logic           [     NPH-1:0] hit_r;
  logic           [     NPH-1:0] stop;
  logic           [     NPH-1:0] track_r;
  logic           [     NPH-1:0] integrate;
  bias_err_t      [     NPH-1:0] err_r;
  logic           [     NPH-1:0] err_on_r;
  bias_err_t      [     NPH-1:0] err_late_r;
  logic           [     NPH-1:0] err_late_on_r;
  bias_sum_t                     err_total;
  logic           [PH_CNT_W-1:0] err_count;
  bias_err_prod_t                err_prod;
  bias_err_t                     err_mean_r;
  bias_total_t                   bias_total;
  bias_total_t                   bias_total_r;
  bias_prod_t                    bias_prod;
  bias_acc_t                     bias_mean_r;

  assign closed      = (i_loop_state == LOOP_CLOSED);
  assign pending     = (period_ahead_r != period_r) || (i_n_switching != n_act_r);
  assign wrap_change = last_r && pending;

  // Correction of each slot, -rnd(bias, BIAS_SHIFT)
  for (genvar j = 0; j < NPH; j++) begin : g_corr
    logic signed [BIAS_ACC_W:0] bias_round;
    assign bias_round   = (BIAS_ACC_W + 1)'(bias_acc_r[j]) + (BIAS_ACC_W + 1)'(1 <<< (BIAS_SHIFT - 1));
    assign slot_corr[j] = -bias_corr_t'(bias_round >>> BIAS_SHIFT);
  end

  // A pending change of N or P clears every slot in the wrap cycle, so the
  // on-counts computed ahead of it and in that cycle carry no correction.
  assign turn_corr = (closed && switch_r[turn_r] && !pending && !wrap_change_r) ?
      slot_corr[slot_r[turn_r]] : '0;

  // Tracking and the phases that integrate
  always_comb begin
    for (int p = 0; p < NPH; p++) begin
      moved[p] = wrap_change || (last_r && ((i_switching[p] != switch_r[p]) || (i_slot[p] != slot_r[p])));
      stop[p] = !closed || i_fast || !switch_r[p] || pending || moved_r[p] ||
          (hit_r[p] && !o_period_start[p]);
      integrate[p] = track_r[p] && !stop[p] && !i_ramp[p] && (chan_dp[p] != '0) && (chan_dp[p] != '1);
    end
  end

  // Mean error of the integrating phases
  always_comb begin
    err_total = '0;
    err_count = '0;
    for (int p = 0; p < NPH; p++) begin
      if (err_on_r[p]) begin
        err_total = err_total + bias_sum_t'(err_r[p]);
        err_count = err_count + 1'b1;
      end
    end
  end

  assign err_prod = bias_err_prod_t'(err_total) * $signed(
      {1'b0, count_recip(err_count)}
  ) + bias_err_prod_t'(1 <<< (RCP_SHIFT - 1));

  // Mean of the switching slots
  always_comb begin
    bias_total = '0;
    for (int j = 0; j < NPH; j++) begin
      if (j < int'(n_act_r)) begin
        bias_total = bias_total + bias_total_t'(bias_acc_r[j]);
      end
    end
  end

  assign bias_prod = bias_prod_t'(bias_total_r) * $signed(
      {1'b0, count_recip(n_act_r)}
  ) + bias_prod_t'(1 <<< (RCP_SHIFT - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wrap_change_r <= 1'b0;
      moved_r       <= '0;
      hit_r         <= '0;
      track_r       <= '0;
      err_r         <= '0;
      err_on_r      <= '0;
      err_late_r    <= '0;
      err_late_on_r <= '0;
      err_mean_r    <= '0;
      bias_total_r  <= '0;
      bias_mean_r   <= '0;
    end else begin
      wrap_change_r <= wrap_change;
      moved_r       <= moved;
      hit_r         <= start_hit;
      for (int p = 0; p < NPH; p++) begin
        track_r[p] <= !stop[p] && (track_r[p] || o_period_start[p]);
      end

      // Error of each phase, limited
      for (int p = 0; p < NPH; p++) begin
        bias_in_t held_error;
        held_error = $signed({2'b00, chan_dp[p]}) - $signed({2'b00, duty_r}) -
            BIAS_IN_W'(i_trim[p]);
        if (held_error > BIAS_IN_W'(BIAS_CLIP)) begin
          held_error = BIAS_IN_W'(BIAS_CLIP);
        end else if (held_error < -BIAS_IN_W'(BIAS_CLIP)) begin
          held_error = -BIAS_IN_W'(BIAS_CLIP);
        end
        err_r[p] <= bias_err_t'(held_error);
      end
      err_on_r      <= integrate;

      err_late_r    <= err_r;
      err_late_on_r <= err_on_r;
      err_mean_r    <= bias_err_t'(err_prod >>> RCP_SHIFT);

      if (master_cnt_r == BIAS_SUM_AT) begin
        bias_total_r <= bias_total;
      end
      if (master_cnt_r == BIAS_MEAN_AT) begin
        bias_mean_r <= bias_acc_t'(bias_prod >>> RCP_SHIFT);
      end
    end
  end

  // Integrate into the slot that each phase holds now, or clear
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bias_acc_r <= '0;
    end else begin
      for (int j = 0; j < NPH; j++) begin
        logic signed [BIAS_ACC_W+1:0] bias_sum;
        bias_sum = (BIAS_ACC_W + 2)'(bias_acc_r[j]);
        for (int p = 0; p < NPH; p++) begin
          if (err_late_on_r[p] && switch_r[p] && (int'(slot_r[p]) == j)) begin
            bias_sum = bias_sum + (BIAS_ACC_W + 2)'(err_late_r[p]) - (BIAS_ACC_W + 2)'(err_mean_r);
          end
        end
        if ((master_cnt_r == BIAS_REMOVE_AT) && (j < int'(n_act_r))) begin
          bias_sum = bias_sum - (BIAS_ACC_W + 2)'(bias_mean_r);
        end
        if (!closed || wrap_change_r || (j >= int'(n_act_r))) begin
          bias_acc_r[j] <= '0;
        end else if (bias_sum > (BIAS_ACC_W + 2)'(BIAS_ACC_MAX)) begin
          bias_acc_r[j] <= BIAS_ACC_MAX;
        end else if (bias_sum < (BIAS_ACC_W + 2)'(BIAS_ACC_MIN)) begin
          bias_acc_r[j] <= BIAS_ACC_MIN;
        end else begin
          bias_acc_r[j] <= bias_acc_t'(bias_sum);
        end
      end
    end
  end

  // Limits for both values of the dither carry
  logic    [BASE_W-1:0] base;
  logic    [BASE_W-1:0] base_carry;
  logic    [BASE_W-1:0] on_pulse;
  logic    [BASE_W-1:0] on_pulse_carry;
  period_t              on_cap;
  period_t              next_on;
  period_t              next_on_carry;
  logic                 next_short;
  logic                 next_short_carry;

  assign base             = on_prod[PROD_W:DUTY_W];
  assign base_carry       = base + 1'b1;
  assign on_cap           = prod_period_r - PERIOD_W'(i_cfg.min_off);
  assign next_short       = base < BASE_W'(i_cfg.min_on);
  assign next_short_carry = base_carry < BASE_W'(i_cfg.min_on);

  // A short on-count only ever fires as a carried pulse of MIN_ON
  always_comb begin
    on_pulse       = next_short ? BASE_W'(i_cfg.min_on) : base;
    on_pulse_carry = next_short_carry ? BASE_W'(i_cfg.min_on) : base_carry;
    next_on        = (on_pulse > BASE_W'(on_cap)) ? on_cap : PERIOD_W'(on_pulse);
    next_on_carry  = (on_pulse_carry > BASE_W'(on_cap)) ? on_cap : PERIOD_W'(on_pulse_carry);
  end

  // ---------------------------------------------------------------------------
  // Skip conditions
  // ---------------------------------------------------------------------------
  logic           skip_mode;
  logic           open_skip;
  logic           rule_on;
  logic           rail_off;
  logic [NPH-1:0] dcm;
  logic [NPH-1:0] others_dcm;
  logic [NPH-1:0] rule_armed;

  // Diode emulation through the whole start-up
  assign skip_mode = i_cfg.skip_en || (i_loop_state != LOOP_CLOSED);
  assign open_skip = i_ss_skip && (i_loop_state == LOOP_SS);
  assign rule_on   = i_ss_skip && skip_mode &&
      ((i_loop_state == LOOP_SS_CLOSED) || (i_loop_state == LOOP_CLOSED));
  assign rail_off = (i_loop_state == LOOP_OFF);

  // Each channel adds its own flag, taken in the same cycle as the decision
  always_comb begin
    for (int p = 0; p < NPH; p++) begin
      others_dcm[p] = 1'b1;
      for (int q = 0; q < NPH; q++) begin
        if ((q != p) && switch_r[q] && !dcm[q]) begin
          others_dcm[p] = 1'b0;
        end
      end
      rule_armed[p] = rule_on && !i_ramp_in[p] && others_dcm[p];
    end
  end

  // ---------------------------------------------------------------------------
  // Channels
  // ---------------------------------------------------------------------------

  for (genvar p = 0; p < NPH; p++) begin : g_chan
    mrm_dpwm_chan u_chan (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_min_on          (i_cfg.min_on),
        .i_min_off         (i_cfg.min_off),
        .i_skip_mode       (skip_mode),
        .i_open_skip       (open_skip),
        .i_rule_armed      (rule_armed[p]),
        .i_rail_off        (rail_off),
        .i_fast            (i_fast),
        .i_member          (switch_r[p]),
        .i_start_hit       (start_hit[p]),
        .i_next_load       (prod_phase_r == PH_IDX_W'(p)),
        .i_next_dp         (prod_dp_r),
        .i_next_frac       (on_prod[DUTY_W-1:0]),
        .i_next_base       (PERIOD_W'(base)),
        .i_next_min_on     (i_cfg.min_on),
        .i_next_on         (next_on),
        .i_next_on_carry   (next_on_carry),
        .i_next_short      (next_short),
        .i_next_short_carry(next_short_carry),
        .i_drive_ok        (i_drive_ok[p]),
        .i_truncate        (i_truncate[p]),
        .i_oc_hold         (i_oc_hold[p]),
        .i_force_low       (i_force_low[p]),
        .i_zc              (i_zc[p]),
        .o_pwm             (o_pwm[p]),
        .o_period_start    (o_period_start[p]),
        .o_truncated       (o_truncated[p]),
        .o_output_skip     (o_output_skip[p]),
        .o_dcm             (dcm[p]),
        .o_dp              (chan_dp[p])
    );
  end

  // Fields read elsewhere, and product bits below the offset resolution
  logic unused_bits;
  assign unused_bits = ^{i_cfg, offset_prod_r, base[BASE_W-1]};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_count_in_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) master_cnt_r < period_r);

  a_wrap_at_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wrap == (master_cnt_r == '0));

  a_period_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (period_r >= period_t'(PERIOD_MIN)) && (period_r <= period_t'(PERIOD_MAX)));

  // Every offset is in place before the count can reach it
  a_offsets_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (master_cnt_r == period_t'(PERIOD_MIN / NPH - 2)) |-> !seq_busy_r && !prod_valid_r);

  a_bias_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_loop_state != LOOP_CLOSED) |=> (bias_acc_r == '0));

  for (genvar j = 0; j < NPH; j++) begin : g_bias_check
    a_bias_idle_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (j >= n_act_r) && !wrap_r |-> (bias_acc_r[j] == '0));
  end

  for (genvar p = 0; p < NPH; p++) begin : g_track_check
    a_integrate_closed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        integrate[p] |-> switch_r[p] && (i_loop_state == LOOP_CLOSED) && !i_fast && !i_ramp[p]);
  end

  // Output rule only under diode emulation after the open ramp
  a_output_skip_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |o_output_skip |-> $past(
      skip_mode && i_ss_skip && ((i_loop_state == LOOP_SS_CLOSED) || (i_loop_state == LOOP_CLOSED))
  ));

  for (genvar p = 0; p < NPH; p++) begin : g_rule_check
    a_output_skip_dcm :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_output_skip[p] |-> $past(
        !i_ramp_in[p] && others_dcm[p]
    ));
  end

  // Ramp steps only for the phase manager's switching set
  for (genvar p = 0; p < NPH; p++) begin : g_ramp_check
    a_ramp_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_switching[p] ##1 1'b1 |=> (ramp_adj_r[p] == '0));
  end

  a_ramp_none :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((i_switching & (i_ramp | i_ramp_in)) == '0) ##1 1'b1 |=> (ramp_adj_r == '0));

  a_step_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_in_r >= step_out_r);

  for (genvar j = 1; j < NPH; j++) begin : g_offset_check
    a_offset_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (master_cnt_r == period_t'(PERIOD_MIN / NPH - 2)) && (j < n_act_r) |->
        (offset_r[j] > offset_r[j-1]) && (offset_r[j] < period_r));
  end

  // No duty from before a rail stop
  a_duty_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rail_off |=> (duty_r == '0));
`endif

endmodule
