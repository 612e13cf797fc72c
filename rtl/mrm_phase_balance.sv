// =============================================================================
// mrm_phase_balance.sv : per-phase current-balance trims
// =============================================================================

module mrm_phase_balance
  import mrm_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic   [   15:0] i_kp,
    input  logic   [   15:0] i_ki,
    input  logic   [   14:0] i_lim,
    input  logic             i_fast,
    input  logic   [NPH-1:0] i_on,
    input  logic   [NPH-1:0] i_ramp,
    input  logic   [NPH-1:0] i_truncated,
    input  logic   [NPH-1:0] i_output_skip,
    input  logic             i_share_valid,
    input  share_t           i_share,
    input  ical_t  [NPH-1:0] i_avg,
    output trim_t  [NPH-1:0] o_trim
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int ERR_W = 21;
  localparam int DIFF_W = SHARE_W + 2;
  localparam int MUL_A_W = 27;
  localparam int MUL_B_W = 17;
  localparam int PROD_W = MUL_A_W + MUL_B_W + 1;
  localparam int TERM_W = 27;
  localparam int SUM_W = 27;
  localparam int MEAN_W = 28;
  localparam int WIDE_W = 29;

  typedef logic signed [ERR_W-1:0] err_t;
  typedef logic signed [BAL_ACC_W-1:0] tacc_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [WIDE_W-1:0] wide_t;

  localparam err_t ERR_MAX = {1'b0, {(ERR_W - 1) {1'b1}}};
  localparam err_t ERR_MIN = {1'b1, {(ERR_W - 1) {1'b0}}};
  localparam tacc_t TACC_MAX = {1'b0, {(BAL_ACC_W - 1) {1'b1}}};
  localparam tacc_t TACC_MIN = {1'b1, {(BAL_ACC_W - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Schedule, in steps after the snapshot
  // ---------------------------------------------------------------------------
  localparam int KI_ISSUE = 0;
  localparam int MUL_LAT = 2;
  localparam int INTEG_STEP = KI_ISSUE + MUL_LAT;
  localparam int SUM_STEP = INTEG_STEP + 1;
  localparam int MEAN_ISSUE = SUM_STEP + NPH;
  localparam int MEAN_STEP = MEAN_ISSUE + MUL_LAT;
  localparam int KP_ISSUE = MEAN_STEP + 1;
  localparam int TRIM_STEP = KP_ISSUE + MUL_LAT;
  localparam int COMMIT = TRIM_STEP + NPH;
  localparam int STEP_W = 5;

  typedef logic [STEP_W-1:0] step_t;

  function automatic trim_t clamp_trim(input wide_t value, input logic [14:0] lim);
    wide_t high;
    high = wide_t'({1'b0, lim});
    if (value > high) begin
      clamp_trim = trim_t'(high);
    end else if (value < -high) begin
      clamp_trim = trim_t'(-high);
    end else begin
      clamp_trim = trim_t'(value);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic                       busy_r;
  step_t                      step_r;
  err_t        [     NPH-1:0] err_r;
  logic        [     NPH-1:0] on_r;
  logic        [     NPH-1:0] integ_r;
  logic        [     NPH-1:0] ramp_r;
  logic        [     NPH-1:0] trunc_seen_r;
  logic        [ MUL_B_W-1:0] recip_r;
  logic signed [ MUL_A_W-1:0] mul_a_r;
  logic        [ MUL_B_W-1:0] mul_b_r;
  logic signed [  PROD_W-1:0] prod_r;
  logic signed [   SUM_W-1:0] sum_r;
  logic signed [  MEAN_W-1:0] mean_r;
  tacc_t       [     NPH-1:0] tacc_r;
  trim_t       [     NPH-1:0] trim_next_r;
  trim_t       [     NPH-1:0] trim_r;

  logic        [     NPH-1:0] trunc_now;
  logic                       start;
  logic                       in_ki;
  logic                       in_integ;
  logic                       in_sum;
  logic                       in_kp;
  logic                       in_trim;
  logic        [PH_IDX_W-1:0] ki_idx;
  logic        [PH_IDX_W-1:0] integ_idx;
  logic        [PH_IDX_W-1:0] sum_idx;
  logic        [PH_IDX_W-1:0] kp_idx;
  logic        [PH_IDX_W-1:0] trim_idx;
  term_t                      gain_term;
  wide_t                      integ_sum;
  tacc_t                      integ_value;
  wide_t                      centred;
  wide_t                      lim_wide;
  tacc_t                      centred_value;
  trim_t                      trim_value;
  logic signed [  PROD_W-1:0] mean_round;

  assign start     = i_share_valid && !busy_r;
  // A period skipped by the output rule holds the phase like a truncation
  assign trunc_now = trunc_seen_r | i_truncated | i_output_skip;

  // ---------------------------------------------------------------------------
  // Step decode
  // ---------------------------------------------------------------------------
  assign in_ki     = busy_r && step_r < step_t'(KI_ISSUE + NPH);
  assign in_integ  = busy_r && step_r >= step_t'(INTEG_STEP) && step_r < step_t'(INTEG_STEP + NPH);
  assign in_sum    = busy_r && step_r >= step_t'(SUM_STEP) && step_r < step_t'(SUM_STEP + NPH);
  assign in_kp     = busy_r && step_r >= step_t'(KP_ISSUE) && step_r < step_t'(KP_ISSUE + NPH);
  assign in_trim   = busy_r && step_r >= step_t'(TRIM_STEP) && step_r < step_t'(TRIM_STEP + NPH);

  assign ki_idx    = PH_IDX_W'(step_r - step_t'(KI_ISSUE));
  assign integ_idx = PH_IDX_W'(step_r - step_t'(INTEG_STEP));
  assign sum_idx   = PH_IDX_W'(step_r - step_t'(SUM_STEP));
  assign kp_idx    = PH_IDX_W'(step_r - step_t'(KP_ISSUE));
  assign trim_idx  = PH_IDX_W'(step_r - step_t'(TRIM_STEP));

  // ---------------------------------------------------------------------------
  // Sequencer and snapshot
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r       <= 1'b0;
      step_r       <= '0;
      err_r        <= '0;
      on_r         <= '0;
      integ_r      <= '0;
      ramp_r       <= '0;
      trunc_seen_r <= '0;
      recip_r      <= '0;
    end else begin
      if (start) begin
        trunc_seen_r <= '0;
      end else begin
        trunc_seen_r <= trunc_now;
      end

      if (start) begin
        busy_r  <= 1'b1;
        step_r  <= '0;
        on_r    <= i_on;
        ramp_r  <= i_ramp;
        integ_r <= i_on & ~trunc_now & {NPH{!i_fast}};
        recip_r <= MUL_B_W'(count_recip(PH_CNT_W'($countones(i_on))));
        for (int p = 0; p < NPH; p++) begin
          logic signed [DIFF_W-1:0] diff;
          diff = $signed({2'b00, i_share}) - DIFF_W'(i_avg[p]);
          if (diff > DIFF_W'(ERR_MAX)) begin
            err_r[p] <= ERR_MAX;
          end else if (diff < DIFF_W'(ERR_MIN)) begin
            err_r[p] <= ERR_MIN;
          end else begin
            err_r[p] <= err_t'(diff);
          end
        end
      end else if (busy_r) begin
        step_r <= step_r + 1'b1;
        if (step_r == step_t'(COMMIT)) begin
          busy_r <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Shared multiplier
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_a_r <= '0;
      mul_b_r <= '0;
      prod_r  <= '0;
    end else begin
      if (in_ki) begin
        mul_a_r <= MUL_A_W'(err_r[ki_idx]);
        mul_b_r <= MUL_B_W'(i_ki);
      end else if (in_kp) begin
        mul_a_r <= MUL_A_W'(err_r[kp_idx]);
        mul_b_r <= MUL_B_W'(i_kp);
      end else if (busy_r && step_r == step_t'(MEAN_ISSUE)) begin
        mul_a_r <= MUL_A_W'(sum_r);
        mul_b_r <= recip_r;
      end
      prod_r <= mul_a_r * $signed({1'b0, mul_b_r});
    end
  end

  // Gain products fit in 37 bits, so bits above are sign copies
  assign gain_term = prod_r[TERM_W+BAL_GAIN_SHIFT-1:BAL_GAIN_SHIFT];

  // ---------------------------------------------------------------------------
  // Integration, mean removal and trims
  // ---------------------------------------------------------------------------
  assign integ_sum = wide_t'(tacc_r[integ_idx]) + wide_t'(gain_term);

  always_comb begin
    if (integ_sum > wide_t'(TACC_MAX)) begin
      integ_value = TACC_MAX;
    end else if (integ_sum < wide_t'(TACC_MIN)) begin
      integ_value = TACC_MIN;
    end else begin
      integ_value = tacc_t'(integ_sum);
    end
  end

  assign mean_round = prod_r + (PROD_W'(1) <<< (RCP_SHIFT - 1));
  assign lim_wide   = wide_t'({1'b0, i_lim, {BAL_FRAC{1'b0}}});
  assign centred    = wide_t'(tacc_r[kp_idx]) - wide_t'(mean_r);

  always_comb begin
    if (centred > lim_wide) begin
      centred_value = tacc_t'(lim_wide);
    end else if (centred < -lim_wide) begin
      centred_value = tacc_t'(-lim_wide);
    end else begin
      centred_value = tacc_t'(centred);
    end
  end

  always_comb begin
    wide_t base;
    base = wide_t'(tacc_r[trim_idx]) >>> BAL_FRAC;
    if (on_r[trim_idx]) begin
      if (integ_r[trim_idx]) begin
        trim_value = clamp_trim(base + wide_t'(gain_term), i_lim);
      end else begin
        trim_value = clamp_trim(base, i_lim);
      end
    end else if (ramp_r[trim_idx]) begin
      trim_value = clamp_trim(base, i_lim);
    end else begin
      trim_value = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_r       <= '0;
      mean_r      <= '0;
      tacc_r      <= '0;
      trim_next_r <= '0;
      trim_r      <= '0;
    end else begin
      if (start) begin
        sum_r <= '0;
      end else if (in_sum && on_r[sum_idx]) begin
        sum_r <= sum_r + SUM_W'(tacc_r[sum_idx]);
      end

      if (busy_r && step_r == step_t'(MEAN_STEP)) begin
        mean_r <= MEAN_W'(mean_round >>> RCP_SHIFT);
      end

      // Phases that are not switching are cleared between balance updates
      for (int p = 0; p < NPH; p++) begin
        if (!busy_r && !i_on[p] && !i_ramp[p]) begin
          tacc_r[p] <= '0;
          trim_r[p] <= '0;
        end
      end

      if (in_integ && integ_r[integ_idx]) begin
        tacc_r[integ_idx] <= integ_value;
      end

      if (in_kp) begin
        if (on_r[kp_idx]) begin
          tacc_r[kp_idx] <= centred_value;
        end else if (!ramp_r[kp_idx]) begin
          tacc_r[kp_idx] <= '0;
        end
      end

      if (in_trim) begin
        trim_next_r[trim_idx] <= trim_value;
      end

      if (busy_r && step_r == step_t'(COMMIT)) begin
        trim_r <= trim_next_r;
      end
    end
  end

  assign o_trim = trim_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_share_valid |-> !busy_r);
  a_step_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> step_r <= step_t'(COMMIT));
  a_on_ramp_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_on & i_ramp) == '0);

  for (genvar p = 0; p < NPH; p++) begin : g_check
    a_trim_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        in_trim && trim_idx == PH_IDX_W'(p) |=>
        $signed(
        trim_next_r[p]
    ) <= $signed(
        {1'b0, $past(i_lim)}
    ) && $signed(
        trim_next_r[p]
    ) >= -$signed(
        {1'b0, $past(i_lim)}
    ));
    a_skip_holds :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        start && i_output_skip[p] |=> !integ_r[p]);
    a_idle_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !busy_r && !i_on[p] && !i_ramp[p] |=> busy_r || (tacc_r[p] == '0 && trim_r[p] == '0));
  end
`endif

endmodule
