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
    output logic                                     o_wrap
);

  // Period is sampled this many counts before the wrap, so that every
  // on-count used at or after the wrap is already computed with it
  localparam int PERIOD_LEAD = 32;

  localparam int PROD_W = DUTY_W + PERIOD_W;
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
  // Duty register and shared on-count multiplier
  // ---------------------------------------------------------------------------
  duty_t                      duty_r;
  logic        [PH_IDX_W-1:0] turn_r;
  logic signed [  DUTY_W+1:0] dp_sum;
  duty_t                      dp_clamp;
  duty_t                      mul_dp_r;
  period_t                    mul_period_r;
  logic        [PH_IDX_W-1:0] mul_phase_r;
  logic        [  PROD_W-1:0] prod_r;
  duty_t                      prod_dp_r;
  period_t                    prod_period_r;
  logic        [PH_IDX_W-1:0] prod_phase_r;

  assign dp_sum = $signed({2'b00, duty_r}) + (DUTY_W + 2)'(i_trim[turn_r]);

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
      prod_r        <= '0;
      prod_dp_r     <= '0;
      prod_period_r <= RST_PERIOD;
      prod_phase_r  <= '0;
    end else begin
      if (i_duty_valid) begin
        duty_r <= i_duty;
      end
      turn_r        <= turn_r + 1'b1;
      mul_dp_r      <= dp_clamp;
      mul_period_r  <= period_ahead_r;
      mul_phase_r   <= turn_r;
      prod_r        <= mul_dp_r * mul_period_r;
      prod_dp_r     <= mul_dp_r;
      prod_period_r <= mul_period_r;
      prod_phase_r  <= mul_phase_r;
    end
  end

  // Limits for both values of the dither carry
  period_t base;
  period_t base_carry;
  period_t on_cap;
  period_t next_on;
  period_t next_on_carry;
  logic    next_short;
  logic    next_short_carry;

  assign base             = prod_r[PROD_W-1:DUTY_W];
  assign base_carry       = base + 1'b1;
  assign on_cap           = prod_period_r - PERIOD_W'(i_cfg.min_off);
  assign next_short       = base < PERIOD_W'(i_cfg.min_on);
  assign next_short_carry = base_carry < PERIOD_W'(i_cfg.min_on);

  always_comb begin
    next_on       = next_short ? PERIOD_W'(i_cfg.min_on) : base;
    next_on_carry = next_short_carry ? PERIOD_W'(i_cfg.min_on) : base_carry;
    if (next_on > on_cap) begin
      next_on = on_cap;
    end
    if (next_on_carry > on_cap) begin
      next_on_carry = on_cap;
    end
  end

  // ---------------------------------------------------------------------------
  // Channels
  // ---------------------------------------------------------------------------
  logic skip_mode;

  // Diode emulation through the whole start-up
  assign skip_mode = i_cfg.skip_en || (i_loop_state != LOOP_CLOSED);

  for (genvar p = 0; p < NPH; p++) begin : g_chan
    mrm_dpwm_chan u_chan (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_min_on          (i_cfg.min_on),
        .i_min_off         (i_cfg.min_off),
        .i_skip_mode       (skip_mode),
        .i_ss_skip         (i_ss_skip),
        .i_fast            (i_fast),
        .i_member          (switch_r[p]),
        .i_start_hit       (start_hit[p]),
        .i_next_load       (prod_phase_r == PH_IDX_W'(p)),
        .i_next_dp         (prod_dp_r),
        .i_next_frac       (prod_r[DUTY_W-1:0]),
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
        .o_truncated       (o_truncated[p])
    );
  end

  // Fields read elsewhere, and product bits below the offset resolution
  logic unused_bits;
  assign unused_bits = ^{i_cfg, offset_prod_r};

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

  for (genvar j = 1; j < NPH; j++) begin : g_offset_check
    a_offset_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (master_cnt_r == period_t'(PERIOD_MIN / NPH - 2)) && (j < n_act_r) |->
        (offset_r[j] > offset_r[j-1]) && (offset_r[j] < period_r));
  end
`endif

endmodule
