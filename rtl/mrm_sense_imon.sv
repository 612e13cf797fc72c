// =============================================================================
// mrm_sense_imon.sv : IMON calibration, averages and total current
// =============================================================================

module mrm_sense_imon
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  cfg_t                     i_cfg,
    input  logic      [     NPH-1:0] i_imon_valid,
    input  imon_t     [     NPH-1:0] i_imon_data,
    input  logic      [     NPH-1:0] i_switching,
    input  logic                     i_wrap,
    // Calibrated sample stream, one phase per cycle
    output logic                     o_cal_valid,
    output logic      [PH_IDX_W-1:0] o_cal_phase,
    output ical_t                    o_cal_data,
    // Per phase
    output ical_t     [     NPH-1:0] o_avg,
    output iraw_avg_t [     NPH-1:0] o_raw_avg,
    output logic      [     NPH-1:0] o_zc,
    // Total over the switching set, once per master period
    output logic                     o_itot_valid,
    output itot_t                    o_itot
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int DIFF_W = IMON_W + 1;
  localparam int PROD_W = DIFF_W + GAIN_W + 1;
  localparam int RND_W = PROD_W - ICAL_SHIFT;
  localparam int ACC_W = IAVG_ACC_W;
  localparam int STEP_W = ACC_W + 1;
  localparam int RACC_W = IMON_W + IAVG_FRAC;
  localparam int RSTEP_W = RACC_W + 1;
  localparam int PAIR_W = ICAL_W + 1;
  localparam int NPAIR = NPH / 2;

  localparam ical_t ICAL_MAX = {1'b0, {(ICAL_W - 1) {1'b1}}};
  localparam ical_t ICAL_MIN = {1'b1, {(ICAL_W - 1) {1'b0}}};

  // Each unit takes the whole configuration
  logic cfg_unused;
  assign cfg_unused = ^i_cfg;

  // ---------------------------------------------------------------------------
  // Held samples and round-robin turn
  // ---------------------------------------------------------------------------
  imon_t [     NPH-1:0] held_code_r;
  logic  [     NPH-1:0] held_valid_r;
  logic  [PH_IDX_W-1:0] turn_r;
  logic                 take;
  logic  [     NPH-1:0] take_mask;

  assign take = held_valid_r[turn_r];

  always_comb begin
    for (int p = 0; p < NPH; p++) begin
      take_mask[p] = take && (turn_r == PH_IDX_W'(p));
    end
  end

  // A strobe in the cycle its held sample is taken sets the flag again
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r <= '0;
      held_code_r  <= '0;
      turn_r       <= '0;
    end else begin
      held_valid_r <= (held_valid_r & ~take_mask) | i_imon_valid;
      turn_r       <= turn_r + 1'b1;
      for (int p = 0; p < NPH; p++) begin
        if (i_imon_valid[p]) begin
          held_code_r[p] <= i_imon_data[p];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Calibration pipeline
  // ---------------------------------------------------------------------------
  logic                       s1_valid_r;
  logic        [PH_IDX_W-1:0] s1_phase_r;
  logic signed [  DIFF_W-1:0] s1_diff_r;
  logic        [  GAIN_W-1:0] s1_gain_r;
  imon_t                      s1_code_r;

  logic                       s2_valid_r;
  logic        [PH_IDX_W-1:0] s2_phase_r;
  logic signed [  PROD_W-1:0] s2_prod_r;
  imon_t                      s2_code_r;

  logic signed [   RND_W-1:0] cal_wide;
  ical_t                      cal_sat;
  logic                       cal_below;

  logic                       cal_valid_r;
  logic        [PH_IDX_W-1:0] cal_phase_r;
  ical_t                      cal_data_r;
  imon_t                      cal_code_r;
  logic        [     NPH-1:0] zc_r;

  // Offset and gain select
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_phase_r <= '0;
      s1_diff_r  <= '0;
      s1_gain_r  <= '0;
      s1_code_r  <= '0;
    end else begin
      s1_valid_r <= take;
      s1_phase_r <= turn_r;
      if (take) begin
        s1_diff_r <= $signed(
            {1'b0, held_code_r[turn_r]}
        ) - $signed(
            {1'b0, i_cfg.cal_offset[turn_r]}
        );
        s1_gain_r <= i_cfg.cal_gain[turn_r];
        s1_code_r <= held_code_r[turn_r];
      end
    end
  end

  // Multiply
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_phase_r <= '0;
      s2_prod_r  <= '0;
      s2_code_r  <= '0;
    end else begin
      s2_valid_r <= s1_valid_r;
      s2_phase_r <= s1_phase_r;
      if (s1_valid_r) begin
        s2_prod_r <= s1_diff_r * $signed({1'b0, s1_gain_r});
        s2_code_r <= s1_code_r;
      end
    end
  end

  // Round half up, saturate and compare
  assign cal_wide = s2_prod_r[PROD_W-1:ICAL_SHIFT] + RND_W'(s2_prod_r[ICAL_SHIFT-1]);

  always_comb begin
    if (cal_wide > RND_W'(ICAL_MAX)) begin
      cal_sat = ICAL_MAX;
    end else if (cal_wide < RND_W'(ICAL_MIN)) begin
      cal_sat = ICAL_MIN;
    end else begin
      cal_sat = cal_wide[ICAL_W-1:0];
    end
  end

  assign cal_below = cal_sat < $signed(i_cfg.zc_th);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cal_valid_r <= 1'b0;
      cal_phase_r <= '0;
      cal_data_r  <= '0;
      cal_code_r  <= '0;
      zc_r        <= '0;
    end else begin
      cal_valid_r <= s2_valid_r;
      cal_phase_r <= s2_phase_r;
      if (s2_valid_r) begin
        cal_data_r <= cal_sat;
        cal_code_r <= s2_code_r;
      end
      for (int p = 0; p < NPH; p++) begin
        zc_r[p] <= s2_valid_r && cal_below && (s2_phase_r == PH_IDX_W'(p));
      end
    end
  end

  assign o_cal_valid = cal_valid_r;
  assign o_cal_phase = cal_phase_r;
  assign o_cal_data  = cal_data_r;
  assign o_zc        = zc_r;

  // ---------------------------------------------------------------------------
  // Averages
  // ---------------------------------------------------------------------------
  logic        [     NPH-1:0][ ACC_W-1:0] acc_r;
  logic        [     NPH-1:0][RACC_W-1:0] racc_r;

  logic        [   ACC_W-1:0]             acc_cur;
  logic        [  RACC_W-1:0]             racc_cur;
  logic signed [  STEP_W-1:0]             acc_step;
  logic signed [ RSTEP_W-1:0]             racc_step;

  logic                                   upd_valid_r;
  logic        [PH_IDX_W-1:0]             upd_phase_r;
  logic        [   ACC_W-1:0]             upd_acc_r;
  logic        [  RACC_W-1:0]             upd_racc_r;
  logic signed [  STEP_W-1:0]             upd_acc_step_r;
  logic signed [ RSTEP_W-1:0]             upd_racc_step_r;

  logic        [   ACC_W-1:0]             acc_sum;
  logic        [  RACC_W-1:0]             racc_sum;

  // Distance to the new sample. A phase is calibrated at most once every NPH
  // cycles, so its accumulator is written back long before it is read again.
  assign acc_cur = acc_r[cal_phase_r];
  assign racc_cur = racc_r[cal_phase_r];
  assign acc_step = $signed(
      {cal_data_r[ICAL_W-1], cal_data_r, IAVG_FRAC'(0)}
  ) - $signed(
      {acc_cur[ACC_W-1], acc_cur}
  );
  assign racc_step = $signed({1'b0, cal_code_r, IAVG_FRAC'(0)}) - $signed({1'b0, racc_cur});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_valid_r     <= 1'b0;
      upd_phase_r     <= '0;
      upd_acc_r       <= '0;
      upd_racc_r      <= '0;
      upd_acc_step_r  <= '0;
      upd_racc_step_r <= '0;
    end else begin
      upd_valid_r <= cal_valid_r;
      upd_phase_r <= cal_phase_r;
      if (cal_valid_r) begin
        upd_acc_r       <= acc_cur;
        upd_racc_r      <= racc_cur;
        upd_acc_step_r  <= acc_step;
        upd_racc_step_r <= racc_step;
      end
    end
  end

  // Move by the shifted distance. The sum never leaves the range between the
  // old value and the sample, so it is formed at the accumulator width.
  assign acc_sum  = upd_acc_r + ACC_W'(upd_acc_step_r >>> i_cfg.avg_shift);
  assign racc_sum = upd_racc_r + RACC_W'(upd_racc_step_r >>> i_cfg.avg_shift);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r  <= '0;
      racc_r <= '0;
    end else if (upd_valid_r) begin
      acc_r[upd_phase_r]  <= acc_sum;
      racc_r[upd_phase_r] <= racc_sum;
    end
  end

  always_comb begin
    for (int p = 0; p < NPH; p++) begin
      o_avg[p]     = acc_r[p][ACC_W-1-:ICAL_W];
      o_raw_avg[p] = racc_r[p][RACC_W-1-:IRAW_AVG_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Total current
  // ---------------------------------------------------------------------------
  logic  [NPAIR-1:0][PAIR_W-1:0] pair_r;
  logic                          pair_valid_r;
  itot_t                         itot_r;
  logic                          itot_valid_r;
  itot_t                         itot_sum;

  // Pair sums in the wrap cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_r       <= '0;
      pair_valid_r <= 1'b0;
    end else begin
      pair_valid_r <= i_wrap;
      if (i_wrap) begin
        for (int j = 0; j < NPAIR; j++) begin
          pair_r[j] <= (i_switching[2*j] ? PAIR_W'($signed(o_avg[2*j])) : '0) +
              (i_switching[2*j+1] ? PAIR_W'($signed(o_avg[2*j+1])) : '0);
        end
      end
    end
  end

  always_comb begin
    itot_sum = '0;
    for (int j = 0; j < NPAIR; j++) begin
      itot_sum = itot_sum + ITOT_W'($signed(pair_r[j]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      itot_r       <= '0;
      itot_valid_r <= 1'b0;
    end else begin
      itot_valid_r <= pair_valid_r;
      if (pair_valid_r) begin
        itot_r <= itot_sum;
      end
    end
  end

  assign o_itot_valid = itot_valid_r;
  assign o_itot       = itot_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (NPH == (1 << PH_IDX_W))
    else $error("mrm_sense_imon: round robin needs NPH equal to 2**PH_IDX_W");
  end

  // Antecedents hold the sampled reset, because an attempt that starts at the
  // release edge would otherwise see inputs the unit ignored in reset
  a_zc_with_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_zc != '0) |-> o_cal_valid && (o_zc == (NPH'(1) << o_cal_phase)));

  a_itot_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_wrap |-> ##2 o_itot_valid);

  for (genvar p = 0; p < NPH; p++) begin : g_phase_check
    a_imon_spacing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && i_imon_valid[p] |=> !i_imon_valid[p] [* (NPH - 1)]);

    a_taken_in_time :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && i_imon_valid[p] |=> ##[0:NPH-1] (take && (turn_r == PH_IDX_W'(p))));
  end
`endif

endmodule
