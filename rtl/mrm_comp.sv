// =============================================================================
// mrm_comp.sv : voltage-loop update sequencer, multiplier and duty
// =============================================================================

module mrm_comp
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  cfg_t               i_cfg,
    // Sense
    input  logic               i_err_valid,
    input  verr_t              i_err_raw,
    input  verrf_t             i_err_filt,
    input  logic               i_itot_valid,
    input  itot_t              i_itot,
    // Divider
    input  logic               i_share_valid,
    input  share_t             i_share,
    input  logic               i_ff_valid,
    input  ff_t                i_ff,
    input  logic               i_ff_stale,
    input  logic               i_rv_valid,
    input  rv_t                i_rv,
    input  logic               i_rv_ok,
    // Rail and phases
    input  logic               i_rail_run,
    input  logic               i_phases_ready,
    // Protection
    input  logic               i_trunc_flag,
    output logic               o_accept,
    // Bank select and coefficient commit
    input  bank_t              i_bank,
    input  logic               i_bank_change,
    input  logic               i_coef_commit,
    input  bank_t              i_coef_commit_bank,
    input  logic               i_drop_clr,
    // DPWM and others
    output logic               o_duty_valid,
    output duty_t              o_duty,
    output loop_state_e        o_loop_state,
    output logic               o_fast,
    output logic               o_ss_skip,
    output logic               o_ss_timeout,
    // Observed by the testbench and telemetry
    output logic               o_e_valid,
    output err_t               o_e,
    output droop_t             o_droop,
    output ufix_t              o_u,
    output ufix_t              o_integ,
    output logic        [15:0] o_drop_count,
    output logic               o_coef_pending
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int GAP_W = 5;
  localparam int PP_LO_W = 11;
  localparam int PP_W = COMP_MUL_A_W + PP_LO_W + 1;
  localparam int ESUM_W = E_W + 2;
  localparam int DRAW_SHIFT = 30;
  localparam int SS_SHIFT = 24;
  localparam int DROOP_LO_W = 10;
  localparam int DROOP_P_W = 36;
  localparam int VREF_E_W = 20;

  typedef logic signed [PP_W-1:0] pp_t;

  typedef enum logic [2:0] {
    ROUND_NONE = 3'd0,
    ROUND_B    = 3'd1,
    ROUND_A    = 3'd2,
    ROUND_16   = 3'd3,
    ROUND_SS   = 3'd4,
    ROUND_FF   = 3'd5
  } round_e;

  localparam logic signed [ESUM_W-1:0] E_MAX = (1 <<< (E_W - 1)) - 1;
  localparam logic signed [ESUM_W-1:0] E_MIN = -(1 <<< (E_W - 1));

  function automatic comp_prod_t round_half(input round_e sel);
    case (sel)
      ROUND_B:  return comp_prod_t'(1) <<< (PB_SHIFT - 1);
      ROUND_A:  return comp_prod_t'(1) <<< (A_SHIFT - 1);
      ROUND_16: return comp_prod_t'(1) <<< (RV_SHIFT - 1);
      ROUND_SS: return comp_prod_t'(1) <<< (SS_SHIFT - 1);
      ROUND_FF: return comp_prod_t'(1) <<< (DRAW_SHIFT - 1);
      default:  return '0;
    endcase
  endfunction

  // Each unit takes the whole configuration
  logic cfg_unused;
  assign cfg_unused = ^i_cfg;

  loop_state_e              loop_state;
  loop_state_e              mode;
  logic        [RAMP_W-1:0] ramp_used;
  logic                     handover;
  logic                     last;
  logic                     stopped;
  logic                     state_clear;
  err_t                     e_now;
  comp_step_t               step_r;
  comp_prod_t               prod_r;
  logic                     busy;
  logic                     accept;
  coef_set_t                coef;
  coef_t                    g_prev;
  logic                     coef_reinit;
  logic                     reinit;
  logic                     shift;

  assign busy = (step_r != '0);

  // ---------------------------------------------------------------------------
  // Sample acceptance and drop count
  // ---------------------------------------------------------------------------
  logic [GAP_W-1:0] gap_r;
  logic [     15:0] drop_count_r;

  assign accept = i_err_valid && (gap_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r        <= '0;
      drop_count_r <= '0;
    end else begin
      if (accept) begin
        gap_r <= GAP_W'(SAMPLE_SPACING - 1);
      end else if (gap_r != '0) begin
        gap_r <= gap_r - 1'b1;
      end

      // A drop in the cycle of a clear is counted after the clear
      if (i_drop_clr) begin
        drop_count_r <= {15'd0, i_err_valid && !accept};
      end else if (i_err_valid && !accept && (drop_count_r != '1)) begin
        drop_count_r <= drop_count_r + 1'b1;
      end
    end
  end

  assign o_drop_count = drop_count_r;

  // ---------------------------------------------------------------------------
  // Droop from the filtered total current
  // ---------------------------------------------------------------------------
  // Samples accepted from four cycles after the strobe take the new droop:
  // difference, filter state, partial products, then the rounded sum. The
  // state is kept half an LSB of the filtered current above xf, so that the
  // rounding of the filtered current is a plain bit select.
  localparam int XF_W = ITOT_W + XF_FRAC;
  localparam int XD_W = XF_W + 1;
  localparam logic signed [XF_W-1:0] XF_HALF = XF_W'(1) <<< (XF_FRAC - 1);

  typedef logic signed [XF_W-1:0] xf_t;
  typedef logic signed [XD_W-1:0] xd_t;

  logic                   droop_valid1_r;
  xd_t                    droop_diff_r;
  ll_k_t                  droop_k_r;
  u16_t                   droop_rll_r;
  logic                   droop_valid2_r;
  xf_t                    droop_xs_r;
  logic                   droop_valid3_r;
  logic   [DROOP_P_W-1:0] droop_pp_lo_r;
  logic   [DROOP_P_W-1:0] droop_pp_hi_r;
  droop_t                 droop_r;
  itot_t                  droop_in;
  xf_t                    droop_target;
  itot_t                  droop_ifl;
  logic   [   ITOT_W-2:0] droop_mag;
  logic   [DROOP_P_W-1:0] droop_sum;
  logic   [DROOP_P_W-1:0] droop_scaled;

  assign droop_in = i_cfg.ll_en ? i_itot : '0;
  assign droop_target = {droop_in, 1'b1, {(XF_FRAC - 1) {1'b0}}};
  assign droop_ifl = droop_xs_r[XF_W-1:XF_FRAC];
  assign droop_mag = droop_ifl[ITOT_W-1] ? '0 : droop_ifl[ITOT_W-2:0];
  assign droop_sum = (droop_pp_hi_r << DROOP_LO_W) + droop_pp_lo_r +
      DROOP_P_W'(1 << (DROOP_SHIFT - 1));
  assign droop_scaled = droop_sum >> DROOP_SHIFT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      droop_valid1_r <= 1'b0;
      droop_diff_r   <= '0;
      droop_k_r      <= '0;
      droop_rll_r    <= '0;
      droop_valid2_r <= 1'b0;
      droop_xs_r     <= XF_HALF;
      droop_valid3_r <= 1'b0;
      droop_pp_lo_r  <= '0;
      droop_pp_hi_r  <= '0;
      droop_r        <= '0;
    end else begin
      droop_valid1_r <= i_itot_valid;
      droop_valid2_r <= droop_valid1_r;
      droop_valid3_r <= droop_valid2_r;

      if (i_itot_valid) begin
        droop_diff_r <= XD_W'(droop_target) - XD_W'(droop_xs_r);
        droop_k_r    <= i_cfg.ll_k;
        droop_rll_r  <= i_cfg.rll;
      end
      if (droop_valid1_r) begin
        droop_xs_r <= droop_xs_r + xf_t'(droop_diff_r >>> droop_k_r);
      end
      if (droop_valid2_r) begin
        droop_pp_lo_r <= DROOP_P_W'(droop_rll_r) * DROOP_P_W'(droop_mag[DROOP_LO_W-1:0]);
        droop_pp_hi_r <= DROOP_P_W'(droop_rll_r) * DROOP_P_W'(droop_mag[ITOT_W-2:DROOP_LO_W]);
      end
      if (droop_valid3_r) begin
        droop_r <= (droop_scaled > DROOP_P_W'({DROOP_W{1'b1}})) ? '1 : droop_scaled[DROOP_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Feedforward and reciprocal hold
  // ---------------------------------------------------------------------------
  ff_t ff_r;
  rv_t rv_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ff_r <= '0;
      rv_r <= '0;
    end else begin
      if (i_ff_valid) begin
        ff_r <= i_ff;
      end
      if (i_rv_valid) begin
        rv_r <= i_rv;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Deviation and update capture
  // ---------------------------------------------------------------------------
  logic signed [ESUM_W-1:0] err_filt_ext;
  logic signed [ESUM_W-1:0] droop_ext;
  logic signed [ESUM_W-1:0] e_sum;
  logic                     e_in_range;
  err_t                     ed_new;

  // Negated sum written as one three-input add
  assign err_filt_ext = ESUM_W'(i_err_filt);
  assign droop_ext = $signed({{(ESUM_W - DROOP_W) {1'b0}}, droop_r});
  assign e_sum = (~err_filt_ext) + (~droop_ext) + ESUM_W'(2);
  assign e_in_range = (e_sum[ESUM_W-1:E_W-1] == '0) || (e_sum[ESUM_W-1:E_W-1] == '1);
  assign ed_new = e_in_range ? err_t'(e_sum) : e_sum[ESUM_W-1] ? err_t'(E_MIN) : err_t'(E_MAX);

  // Every configuration value an update uses is taken with its sample
  err_t                         ed_r;
  verr_t                        err_raw_r;
  droop_t                       droop_used_r;
  ff_t                          ff_used_r;
  rv_t                          rv_used_r;
  duty_t                        duty_min_r;
  duty_t                        duty_max_r;
  u16_t                         ss_step_r;
  logic          [VREF_E_W-1:0] vref_e_r;
  logic                         skip_en_r;
  margin_t                      margin_r;
  logic                         slope_en_r;
  u16_t                         fp_entry_r;
  s16_t                         fp_exit_r;
  u16_t                         fp_slope_r;
  u16_t                         fp_max_on_r;
  u16_t                         fp_holdoff_r;
  settle_band_t                 settle_band_r;
  settle_count_t                settle_count_r;
  logic                         trunc_r;
  logic                         e_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ed_r           <= '0;
      err_raw_r      <= '0;
      droop_used_r   <= '0;
      ff_used_r      <= '0;
      rv_used_r      <= '0;
      duty_min_r     <= '0;
      duty_max_r     <= '0;
      ss_step_r      <= '0;
      vref_e_r       <= '0;
      skip_en_r      <= 1'b0;
      margin_r       <= '0;
      slope_en_r     <= 1'b0;
      fp_entry_r     <= '0;
      fp_exit_r      <= '0;
      fp_slope_r     <= '0;
      fp_max_on_r    <= '0;
      fp_holdoff_r   <= '0;
      settle_band_r  <= '0;
      settle_count_r <= '0;
      trunc_r        <= 1'b0;
      e_valid_r      <= 1'b0;
    end else begin
      e_valid_r <= (step_r == comp_step_t'(COMP_STEP_E));
      if (accept) begin
        ed_r           <= ed_new;
        err_raw_r      <= i_err_raw;
        droop_used_r   <= droop_r;
        ff_used_r      <= ff_r;
        rv_used_r      <= rv_r;
        duty_min_r     <= i_cfg.duty_min;
        duty_max_r     <= i_cfg.duty_max;
        ss_step_r      <= (i_cfg.ss_step == '0) ? 16'd1 : i_cfg.ss_step;
        vref_e_r       <= VREF_E_W'(i_cfg.vref) * VREF_E_W'(VREF_TO_E);
        skip_en_r      <= i_cfg.skip_en;
        margin_r       <= i_cfg.skip_margin;
        slope_en_r     <= i_cfg.slope_en;
        fp_entry_r     <= i_cfg.fp_entry;
        fp_exit_r      <= i_cfg.fp_exit;
        fp_slope_r     <= i_cfg.fp_slope;
        fp_max_on_r    <= i_cfg.fp_max_on;
        fp_holdoff_r   <= i_cfg.fp_holdoff;
        settle_band_r  <= i_cfg.settle_band;
        settle_count_r <= i_cfg.settle_count;
      end
      // Protection presents the flag of this sample from the cycle after it
      if (step_r == comp_step_t'(COMP_STEP_E)) begin
        trunc_r <= i_trunc_flag;
      end
    end
  end

  assign o_accept  = accept;
  assign o_e_valid = e_valid_r;
  assign o_e       = e_now;
  assign o_droop   = droop_used_r;

  // ---------------------------------------------------------------------------
  // Loop state, soft start and target
  // ---------------------------------------------------------------------------
  logic closed_mode;
  logic closed_ok;
  logic tstep_load;
  logic loop_off;

  mrm_comp_start u_start (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rail_run    (i_rail_run),
      .i_phases_ready(i_phases_ready),
      .i_ff_valid    (i_ff_valid),
      .i_ff_stale    (i_ff_stale),
      .i_rv_ok       (i_rv_ok),
      .i_ss_step     (i_cfg.ss_step),
      .i_ss_timeout  (i_cfg.ss_timeout),
      .i_skip_en     (skip_en_r),
      .i_skip_margin (margin_r),
      .i_skip_k      (i_cfg.skip_k),
      .i_period      (i_cfg.period),
      .i_share_valid (i_share_valid),
      .i_share       (i_share),
      .i_accept      (accept),
      .i_err_raw     (i_err_raw),
      .i_busy        (busy),
      .i_step        (step_r),
      .i_ed          (ed_r),
      .i_droop       (droop_used_r),
      .i_trunc       (i_trunc_flag),
      .i_tstep_load  (tstep_load),
      .i_tstep       (tstep_t'(prod_r >>> TSTEP_SHIFT)),
      .o_state       (loop_state),
      .o_mode        (mode),
      .o_ramp        (ramp_used),
      .o_handover    (handover),
      .o_last        (last),
      .o_stopped     (stopped),
      .o_e           (e_now),
      .o_clear       (state_clear),
      .o_ss_skip     (o_ss_skip),
      .o_ss_timeout  (o_ss_timeout)
  );

  assign o_loop_state = loop_state;
  assign loop_off = (loop_state == LOOP_OFF);

  // The law runs in SS_CLOSED and CLOSED, and a rail stop blocks its writes
  assign closed_mode = (mode == LOOP_SS_CLOSED) || (mode == LOOP_CLOSED);
  assign closed_ok = closed_mode && !stopped;
  assign tstep_load  = (step_r == comp_step_t'(COMP_STEP_G + COMP_MUL_LAT)) &&
      (mode == LOOP_SS) && handover;

  // The last closed-ramp update takes the DC re-initialization, which already
  // sets P from the new bank, so a request at the same boundary adds no shift.
  assign reinit = last;
  assign shift = coef_reinit && !last;

  // ---------------------------------------------------------------------------
  // Update sequencer
  // ---------------------------------------------------------------------------
  logic update_done;
  logic update_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= '0;
    end else if (accept) begin
      step_r <= comp_step_t'(1);
    end else if (step_r == comp_step_t'(COMP_STEP_LAST)) begin
      step_r <= '0;
    end else if (busy) begin
      step_r <= step_r + 1'b1;
    end
  end

  assign update_done = (step_r == comp_step_t'(COMP_STEP_DUTY));
  assign update_end  = (step_r == comp_step_t'(COMP_STEP_END));

  // ---------------------------------------------------------------------------
  // Shared multiplier
  // ---------------------------------------------------------------------------
  logic                  mul_issue;
  comp_mul_a_t           mul_a;
  comp_mul_b_t           mul_b;
  round_e                mul_round;
  comp_mul_a_t           mul_a_r;
  comp_mul_b_t           mul_b_r;
  round_e                mul_round_r;
  pp_t                   pp0_r;
  pp_t                   pp1_r;
  pp_t                   pp2_r;
  round_e                pp_round_r;

  // Read by the operand select
  err_t                  e1;
  err_t                  e2;
  pfix_t                 p1;
  pfix_t                 p2;
  logic        [U_W-1:0] onepu;

  always_comb begin
    mul_issue = 1'b0;
    mul_a     = '0;
    mul_b     = '0;
    mul_round = ROUND_NONE;
    case (step_r)
      comp_step_t'(COMP_STEP_E): begin
        mul_issue = (mode == LOOP_SS) || (mode == LOOP_SS_CLOSED);
        mul_a     = $signed({1'b0, rv_used_r});
        mul_b     = COMP_MUL_B_W'(err_raw_r) <<< VERRF_FRAC;
        mul_round = ROUND_16;
      end
      comp_step_t'(COMP_STEP_B0): begin
        mul_issue = closed_mode;
        mul_a     = COMP_MUL_A_W'(coef.b0);
        mul_b     = COMP_MUL_B_W'(e_now);
        mul_round = ROUND_B;
      end
      comp_step_t'(COMP_STEP_KI): begin
        mul_issue = closed_mode;
        mul_a     = COMP_MUL_A_W'(coef.ki);
        mul_b     = COMP_MUL_B_W'(e_now);
      end
      comp_step_t'(COMP_STEP_FF): begin
        mul_issue = closed_mode || (mode == LOOP_SS);
        mul_a = $signed({1'b0, ff_used_r});
        mul_b = closed_mode ? $signed({{(COMP_MUL_B_W - U_W) {1'b0}}, onepu}) :
            $signed({{(COMP_MUL_B_W - RAMP_W) {1'b0}}, ramp_used});
        mul_round = closed_mode ? ROUND_FF : ROUND_SS;
      end
      // The hand-over takes this slot for the target step
      comp_step_t'(COMP_STEP_G): begin
        if (mode == LOOP_SS) begin
          mul_issue = handover;
          mul_a     = $signed({{(COMP_MUL_A_W - VREF_E_W) {1'b0}}, vref_e_r});
          mul_b     = $signed({{(COMP_MUL_B_W - 16) {1'b0}}, ss_step_r});
          mul_round = ROUND_16;
        end else begin
          mul_issue = closed_ok && (reinit || shift);
          mul_a = reinit ? COMP_MUL_A_W'(coef.g) : COMP_MUL_A_W'(coef.g) - COMP_MUL_A_W'(g_prev);
          mul_b = COMP_MUL_B_W'(e1);
          mul_round = ROUND_B;
        end
      end
      comp_step_t'(COMP_STEP_B1): begin
        mul_issue = closed_ok;
        mul_a     = COMP_MUL_A_W'(coef.b1);
        mul_b     = COMP_MUL_B_W'(e1);
        mul_round = ROUND_B;
      end
      comp_step_t'(COMP_STEP_B2): begin
        mul_issue = closed_ok;
        mul_a     = COMP_MUL_A_W'(coef.b2);
        mul_b     = COMP_MUL_B_W'(e2);
        mul_round = ROUND_B;
      end
      comp_step_t'(COMP_STEP_A1): begin
        mul_issue = closed_ok;
        mul_a     = COMP_MUL_A_W'(coef.a1);
        mul_b     = COMP_MUL_B_W'(p1);
        mul_round = ROUND_A;
      end
      comp_step_t'(COMP_STEP_A2): begin
        mul_issue = closed_ok;
        mul_a     = COMP_MUL_A_W'(coef.a2);
        mul_b     = COMP_MUL_B_W'(p2);
        mul_round = ROUND_A;
      end
      default: ;
    endcase
  end

  // Operands, then three partial products of the wide operand, then their sum
  // with the rounding half
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_a_r     <= '0;
      mul_b_r     <= '0;
      mul_round_r <= ROUND_NONE;
      pp0_r       <= '0;
      pp1_r       <= '0;
      pp2_r       <= '0;
      pp_round_r  <= ROUND_NONE;
      prod_r      <= '0;
    end else begin
      if (mul_issue) begin
        mul_a_r     <= mul_a;
        mul_b_r     <= mul_b;
        mul_round_r <= mul_round;
      end
      pp0_r <= pp_t'(mul_a_r) * pp_t'($signed({1'b0, mul_b_r[PP_LO_W-1:0]}));
      pp1_r <= pp_t'(mul_a_r) * pp_t'($signed({1'b0, mul_b_r[2*PP_LO_W-1:PP_LO_W]}));
      pp2_r <= pp_t'(mul_a_r) * pp_t'($signed(mul_b_r[COMP_MUL_B_W-1:2*PP_LO_W]));
      pp_round_r <= mul_round_r;
      prod_r <= (comp_prod_t'(pp2_r) <<< (2 * PP_LO_W)) + (comp_prod_t'(pp1_r) <<< PP_LO_W) +
          comp_prod_t'(pp0_r) + round_half(
          pp_round_r
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Fast path
  // ---------------------------------------------------------------------------
  logic fast_active;
  logic fast_next;

  // In CLOSED the target is zero, so e is the deviation taken at the sample
  mrm_comp_fast u_fast (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (loop_state != LOOP_CLOSED),
      .i_eval        ((step_r == comp_step_t'(COMP_STEP_E)) && (mode == LOOP_CLOSED)),
      .i_e           (ed_r),
      .i_err_raw     (err_raw_r),
      .i_slope_en    (slope_en_r),
      .i_entry       (fp_entry_r),
      .i_exit        (fp_exit_r),
      .i_slope       (fp_slope_r),
      .i_max_on      (fp_max_on_r),
      .i_holdoff     (fp_holdoff_r),
      .i_settle_band (settle_band_r),
      .i_settle_count(settle_count_r),
      .o_active      (fast_active),
      .o_next_active (fast_next)
  );

  assign o_fast = fast_active && (loop_state == LOOP_CLOSED);

  // ---------------------------------------------------------------------------
  // Control law
  // ---------------------------------------------------------------------------
  logic draw_hi;
  logic draw_lo;

  mrm_comp_law u_law (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_step     (step_r),
      .i_mode     (mode),
      .i_off      (loop_off),
      .i_closed_ok(closed_ok),
      .i_clear    (state_clear),
      .i_handover ((mode == LOOP_SS) && handover && !stopped),
      .i_last     (last),
      .i_skip_en  (skip_en_r),
      .i_trunc    (trunc_r),
      .i_e        (e_now),
      .i_err_neg  (err_raw_r[VERR_W-1]),
      .i_ramp     (ramp_used),
      .i_fast_next(fast_next),
      .i_reinit   (reinit),
      .i_shift    (shift),
      .i_prod     (prod_r),
      .i_draw_hi  (draw_hi),
      .i_draw_lo  (draw_lo),
      .o_e1       (e1),
      .o_e2       (e2),
      .o_p1       (p1),
      .o_p2       (p2),
      .o_onepu    (onepu),
      .o_u        (o_u),
      .o_integ    (o_integ)
  );

  // ---------------------------------------------------------------------------
  // Duty
  // ---------------------------------------------------------------------------
  logic  [COMP_PROD_W-DRAW_SHIFT-1:0] draw_full;
  logic  [  COMP_PROD_W-SS_SHIFT-1:0] ss_full;
  duty_t                              draw;
  duty_t                              duty_closed;
  duty_t                              duty_ss;
  duty_t                              duty_r;
  logic                               duty_valid_r;

  assign draw_full = prod_r[COMP_PROD_W-1:DRAW_SHIFT];
  assign draw = (draw_full > (COMP_PROD_W - DRAW_SHIFT)'(16'hFFFF)) ? 16'hFFFF :
      draw_full[DUTY_W-1:0];
  assign draw_hi = draw > duty_max_r;
  assign draw_lo = draw < duty_min_r;
  assign duty_closed = draw_hi ? duty_max_r : draw_lo ? duty_min_r : draw;
  assign ss_full = prod_r[COMP_PROD_W-1:SS_SHIFT];
  assign duty_ss = (ss_full > (COMP_PROD_W - SS_SHIFT)'(duty_max_r)) ? duty_max_r :
      ss_full[DUTY_W-1:0];

  // An update cut short by a rail stop gives zero. OFF holds D at zero, also
  // over the duty of an update that ends in the same cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      duty_r       <= '0;
      duty_valid_r <= 1'b0;
    end else begin
      duty_valid_r <= update_done;
      if (update_done) begin
        if (stopped) begin
          duty_r <= '0;
        end else if (closed_mode) begin
          duty_r <= duty_closed;
        end else if (mode == LOOP_SS) begin
          duty_r <= duty_ss;
        end else begin
          duty_r <= '0;
        end
      end
      if (loop_off) begin
        duty_r <= '0;
      end
    end
  end

  assign o_duty_valid = duty_valid_r;
  assign o_duty       = duty_r;

  // ---------------------------------------------------------------------------
  // Coefficient banks
  // ---------------------------------------------------------------------------
  mrm_comp_coef u_coef (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_shadow     (i_cfg.coef_shadow),
      .i_commit     (i_coef_commit),
      .i_commit_bank(i_coef_commit_bank),
      .i_bank_change(i_bank_change),
      .i_bank       (i_bank),
      .i_closed     ((loop_state == LOOP_SS_CLOSED) || (loop_state == LOOP_CLOSED)),
      .i_arm        (accept),
      .i_boundary   (update_end && closed_mode),
      .o_coef       (coef),
      .o_g_prev     (g_prev),
      .o_reinit     (coef_reinit),
      .o_pending    (o_coef_pending)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  initial begin
    assert (COMP_STEP_END <= 18)
    else $error("mrm_comp duty latency exceeds 18 cycles");
    assert (COMP_STEP_LAST < SAMPLE_SPACING)
    else $error("mrm_comp update outlasts the sample spacing");
    assert (COMP_STEP_FF >= COMP_STEP_U + 1)
    else $error("mrm_comp duty multiply issued before onepu is ready");
  end

  // The filter state is read one cycle before its write lands
  a_itot_spaced :
  assert property (i_itot_valid |=> !i_itot_valid);

  // Pipeline
  a_one_in_flight :
  assert property (accept |-> !busy);
  a_duty_latency :
  assert property (accept |-> ##COMP_STEP_END o_duty_valid);
  a_duty_once :
  assert property (o_duty_valid |-> (step_r == comp_step_t'(COMP_STEP_END)));

  // Duty limits
  a_duty_closed :
  assert property (o_duty_valid && closed_mode && !$past(
      stopped
  ) && (duty_min_r <= duty_max_r) |-> (o_duty >= duty_min_r) && (o_duty <= duty_max_r));
  a_duty_ss :
  assert property (o_duty_valid && (mode == LOOP_SS) |-> o_duty <= duty_max_r);
  a_duty_open :
  assert property (o_duty_valid && (mode inside {LOOP_OFF, LOOP_WAIT}) |-> o_duty == '0);
  a_duty_stopped :
  assert property (update_done && stopped |=> o_duty == '0);

  // Re-initialization at the end of the closed ramp
  a_last_reinit :
  assert property ((step_r == comp_step_t'(COMP_STEP_G)) && closed_ok && last |-> mul_issue);
  a_last_in_ramp :
  assert property ((step_r == comp_step_t'(COMP_STEP_G)) && last |-> (mode == LOOP_SS_CLOSED));

  // Fast path
  a_fast_closed :
  assert property (o_fast |-> (loop_state == LOOP_CLOSED));
  a_fast_prompt :
  assert property ((step_r == comp_step_t'(COMP_STEP_E)) && fast_next && closed_ok &&
      (mode == LOOP_CLOSED) && i_rail_run |=> o_fast);

  // Rail stop
  logic interrupted_r;
  logic stop_zero;

  // OFF in a cycle after the accept of the update in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || accept) begin
      interrupted_r <= 1'b0;
    end else if (loop_off) begin
      interrupted_r <= 1'b1;
    end
  end

  assign stop_zero = (o_duty == '0) && (o_u == '0) && (o_integ == '0);

  a_off_zero :
  assert property ($past(loop_off) && !o_duty_valid |-> stop_zero);
  a_cut_zero :
  assert property (o_duty_valid && interrupted_r |-> stop_zero);
`endif

endmodule
