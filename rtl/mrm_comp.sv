// =============================================================================
// mrm_comp.sv : voltage-loop compensator with feedforward and soft start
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
    input  logic               i_ff_valid,
    input  ff_t                i_ff,
    input  logic               i_ff_stale,
    // Rail and phases
    input  logic               i_rail_run,
    input  logic               i_phases_ready,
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
  // Widths and update schedule
  // ---------------------------------------------------------------------------
  localparam int GAP_W = 5;
  localparam int STEP_W = 5;
  localparam int MUL_W = 25;
  localparam int MUL_LO_W = 13;
  localparam int PP_W = 38;
  localparam int PROD_W = 50;
  localparam int SUM_W = PROD_W - B_SHIFT;
  localparam int ESUM_W = E_W + 2;
  localparam int RAMP_ONE = 1 << 16;
  localparam int ONEPU = 1 << U_FRAC;
  localparam int DRAW_SHIFT = 30;
  localparam int SS_SHIFT = 24;
  localparam int DROOP_LO_W = 10;
  localparam int DROOP_P_W = 36;

  // Issue steps of the shared multiplier, counted from the accepted sample.
  // Each product can be read MUL_LAT steps after its issue.
  localparam int MUL_LAT = 3;
  localparam int STEP_KI = 1;
  localparam int STEP_P = MUL_LAT;
  localparam int STEP_I = STEP_KI + MUL_LAT;
  localparam int STEP_U = STEP_I + 1;
  localparam int STEP_FF = STEP_U + 1;
  localparam int STEP_DUTY = STEP_FF + MUL_LAT;
  localparam int STEP_END = STEP_DUTY + 1;
  localparam int STEP_G = STEP_END + 1;
  localparam int STEP_B1 = STEP_G + 1;
  localparam int STEP_B2 = STEP_B1 + 1;
  localparam int STEP_PDC = STEP_G + MUL_LAT;
  localparam int STEP_A1 = STEP_PDC + 1;
  localparam int STEP_A2 = STEP_A1 + 1;
  localparam int STEP_LAST = STEP_A2 + MUL_LAT;

  typedef logic signed [MUL_W-1:0] mul_op_t;
  typedef logic signed [PP_W-1:0] pp_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [STEP_W-1:0] step_t;

  typedef enum logic [1:0] {
    ROUND_B  = 2'd0,
    ROUND_A  = 2'd1,
    ROUND_SS = 2'd2,
    ROUND_FF = 2'd3
  } round_e;

  localparam sum_t U_MAX = sum_t'((1 << (U_W - 1)) - 1);
  localparam sum_t U_MIN = -sum_t'(1 << (U_W - 1));
  localparam logic signed [ESUM_W-1:0] E_MAX = (1 <<< (E_W - 1)) - 1;
  localparam logic signed [ESUM_W-1:0] E_MIN = -(1 <<< (E_W - 1));

  function automatic ufix_t sat_u(input sum_t x);
    if (x > U_MAX) begin
      return ufix_t'(U_MAX);
    end else if (x < U_MIN) begin
      return ufix_t'(U_MIN);
    end
    return ufix_t'(x);
  endfunction

  function automatic prod_t round_half(input round_e sel);
    case (sel)
      ROUND_B:  return prod_t'(1) <<< (B_SHIFT - 1);
      ROUND_A:  return prod_t'(1) <<< (A_SHIFT - 1);
      ROUND_SS: return prod_t'(1) <<< (SS_SHIFT - 1);
      default:  return prod_t'(1) <<< (DRAW_SHIFT - 1);
    endcase
  endfunction

  // Each unit takes the whole configuration
  logic cfg_unused;
  assign cfg_unused = ^i_cfg;

  loop_state_e state_r;
  loop_state_e state_nxt;
  step_t       step_r;
  logic        busy;
  logic        accept;
  coef_set_t   coef;
  logic        coef_reinit;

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
  // Droop from the total current
  // ---------------------------------------------------------------------------
  // Samples accepted from four cycles after the strobe take the new droop, so
  // the pipeline keeps exactly three stages after the input register.
  logic                   droop_valid1_r;
  logic   [   ITOT_W-2:0] droop_itot_r;
  u16_t                   droop_rll_r;
  logic                   droop_valid2_r;
  logic   [DROOP_P_W-1:0] droop_pp_lo_r;
  logic   [DROOP_P_W-1:0] droop_pp_hi_r;
  logic                   droop_valid3_r;
  logic   [DROOP_P_W-1:0] droop_sum_r;
  droop_t                 droop_r;
  logic   [DROOP_P_W-1:0] droop_scaled;

  assign droop_scaled = droop_sum_r >> DROOP_SHIFT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      droop_valid1_r <= 1'b0;
      droop_itot_r   <= '0;
      droop_rll_r    <= '0;
      droop_valid2_r <= 1'b0;
      droop_pp_lo_r  <= '0;
      droop_pp_hi_r  <= '0;
      droop_valid3_r <= 1'b0;
      droop_sum_r    <= '0;
      droop_r        <= '0;
    end else begin
      droop_valid1_r <= i_itot_valid;
      droop_valid2_r <= droop_valid1_r;
      droop_valid3_r <= droop_valid2_r;

      if (i_itot_valid) begin
        droop_itot_r <= (i_cfg.ll_en && !i_itot[ITOT_W-1]) ? i_itot[ITOT_W-2:0] : '0;
        droop_rll_r  <= i_cfg.rll;
      end
      if (droop_valid1_r) begin
        droop_pp_lo_r <= DROOP_P_W'(droop_rll_r) * DROOP_P_W'(droop_itot_r[DROOP_LO_W-1:0]);
        droop_pp_hi_r <= DROOP_P_W'(droop_rll_r) * DROOP_P_W'(droop_itot_r[ITOT_W-2:DROOP_LO_W]);
      end
      if (droop_valid2_r) begin
        droop_sum_r <= (droop_pp_hi_r << DROOP_LO_W) + droop_pp_lo_r +
            DROOP_P_W'(1 << (DROOP_SHIFT - 1));
      end
      if (droop_valid3_r) begin
        droop_r <= (droop_scaled > DROOP_P_W'({DROOP_W{1'b1}})) ? '1 : droop_scaled[DROOP_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Feedforward hold
  // ---------------------------------------------------------------------------
  ff_t  ff_r;
  logic ff_seen_r;
  logic ff_stale_d_r;

  // Soft start needs an FF accepted since FF last went stale
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ff_r         <= '0;
      ff_seen_r    <= 1'b0;
      ff_stale_d_r <= 1'b1;
    end else begin
      ff_stale_d_r <= i_ff_stale;
      if (i_ff_valid) begin
        ff_r      <= i_ff;
        ff_seen_r <= 1'b1;
      end
      if (i_ff_stale && !ff_stale_d_r) begin
        ff_seen_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Loop error and update capture
  // ---------------------------------------------------------------------------
  logic signed [ESUM_W-1:0] err_filt_ext;
  logic signed [ESUM_W-1:0] droop_ext;
  logic signed [ESUM_W-1:0] e_sum;
  logic                     e_in_range;
  err_t                     e_new;
  loop_state_e              mode_new;
  logic                     start_ok;
  logic        [  RAMP_W:0] ramp_sum;
  logic        [RAMP_W-1:0] ramp_new;
  logic        [RAMP_W-1:0] ramp_r;

  // Negated sum written as one three-input add
  assign err_filt_ext = ESUM_W'(i_err_filt);
  assign droop_ext = $signed({{(ESUM_W - DROOP_W) {1'b0}}, droop_r});
  assign e_sum = (~err_filt_ext) + (~droop_ext) + ESUM_W'(2);
  assign e_in_range = (e_sum[ESUM_W-1:E_W-1] == '0) || (e_sum[ESUM_W-1:E_W-1] == '1);
  assign e_new = e_in_range ? err_t'(e_sum) : e_sum[ESUM_W-1] ? err_t'(E_MIN) : err_t'(E_MAX);

  assign start_ok = i_phases_ready && ff_seen_r && !i_ff_stale;

  always_comb begin
    case (state_r)
      LOOP_WAIT: mode_new = start_ok ? LOOP_SS : LOOP_WAIT;
      default:   mode_new = state_r;
    endcase
  end

  assign ramp_sum = ((state_r == LOOP_SS) ? {1'b0, ramp_r} : '0) + (RAMP_W + 1)'(i_cfg.ss_step);
  assign ramp_new = (ramp_sum >= (RAMP_W + 1)'(RAMP_ONE)) ? RAMP_W'(RAMP_ONE) : ramp_sum[RAMP_W-1:0];

  loop_state_e              mode_r;
  err_t                     e_now_r;
  droop_t                   droop_used_r;
  ff_t                      ff_used_r;
  logic        [RAMP_W-1:0] ramp_used_r;
  logic                     raw_nonneg_r;
  logic                     e_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r       <= LOOP_OFF;
      e_now_r      <= '0;
      droop_used_r <= '0;
      ff_used_r    <= '0;
      ramp_used_r  <= '0;
      raw_nonneg_r <= 1'b0;
      e_valid_r    <= 1'b0;
    end else begin
      e_valid_r <= accept;
      if (accept) begin
        mode_r       <= mode_new;
        e_now_r      <= e_new;
        droop_used_r <= droop_r;
        ff_used_r    <= ff_r;
        ramp_used_r  <= ramp_new;
        raw_nonneg_r <= !i_err_raw[VERR_W-1];
      end
    end
  end

  assign o_e_valid = e_valid_r;
  assign o_e       = e_now_r;
  assign o_droop   = droop_used_r;

  // ---------------------------------------------------------------------------
  // Update sequencer
  // ---------------------------------------------------------------------------
  logic closed_ok;
  logic update_done;
  logic update_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= '0;
    end else if (accept) begin
      step_r <= step_t'(1);
    end else if (step_r == step_t'(STEP_LAST)) begin
      step_r <= '0;
    end else if (busy) begin
      step_r <= step_r + 1'b1;
    end
  end

  // State writes of a closed update need the loop to be still closed
  assign closed_ok   = (mode_r == LOOP_CLOSED) && (state_r == LOOP_CLOSED);
  assign update_done = (step_r == step_t'(STEP_DUTY));
  assign update_end  = (step_r == step_t'(STEP_END));

  // ---------------------------------------------------------------------------
  // Shared multiplier
  // ---------------------------------------------------------------------------
  logic    mul_issue;
  mul_op_t mul_a;
  mul_op_t mul_b;
  round_e  mul_round;
  mul_op_t mul_a_r;
  mul_op_t mul_b_r;
  round_e  mul_round_r;
  pp_t     pp_lo_r;
  pp_t     pp_hi_r;
  round_e  pp_round_r;
  prod_t   prod_r;
  sum_t    prod_b;
  sum_t    prod_a;

  // Read by the operand select
  err_t    e1_r;
  err_t    e2_r;
  ufix_t   p1_r;
  ufix_t   p2_r;
  mul_op_t onepu_r;

  always_comb begin
    mul_issue = 1'b0;
    mul_a     = '0;
    mul_b     = '0;
    mul_round = ROUND_B;
    if (accept) begin
      mul_issue = (mode_new == LOOP_CLOSED);
      mul_a     = MUL_W'(coef.b0);
      mul_b     = MUL_W'(e_new);
    end else begin
      case (step_r)
        step_t'(STEP_KI): begin
          mul_issue = (mode_r == LOOP_CLOSED);
          mul_a     = MUL_W'(coef.ki);
          mul_b     = MUL_W'(e_now_r);
        end
        step_t'(STEP_FF): begin
          mul_issue = (mode_r == LOOP_CLOSED) || (mode_r == LOOP_SS);
          mul_a = $signed({1'b0, ff_used_r});
          mul_b = (mode_r == LOOP_CLOSED) ? onepu_r :
              $signed({{(MUL_W - RAMP_W) {1'b0}}, ramp_used_r});
          mul_round = (mode_r == LOOP_CLOSED) ? ROUND_FF : ROUND_SS;
        end
        step_t'(STEP_G): begin
          mul_issue = closed_ok && coef_reinit;
          mul_a     = MUL_W'(coef.g);
          mul_b     = MUL_W'(e1_r);
        end
        step_t'(STEP_B1): begin
          mul_issue = closed_ok;
          mul_a     = MUL_W'(coef.b1);
          mul_b     = MUL_W'(e1_r);
        end
        step_t'(STEP_B2): begin
          mul_issue = closed_ok;
          mul_a     = MUL_W'(coef.b2);
          mul_b     = MUL_W'(e2_r);
        end
        step_t'(STEP_A1): begin
          mul_issue = closed_ok;
          mul_a     = MUL_W'(coef.a1);
          mul_b     = MUL_W'(p1_r);
          mul_round = ROUND_A;
        end
        step_t'(STEP_A2): begin
          mul_issue = closed_ok;
          mul_a     = MUL_W'(coef.a2);
          mul_b     = MUL_W'(p2_r);
          mul_round = ROUND_A;
        end
        default: ;
      endcase
    end
  end

  // Operands, then two partial products, then the sum with the rounding half
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_a_r   <= '0;
      mul_b_r   <= '0;
      mul_round_r <= ROUND_B;
      pp_lo_r   <= '0;
      pp_hi_r   <= '0;
      pp_round_r  <= ROUND_B;
      prod_r    <= '0;
    end else begin
      if (mul_issue) begin
        mul_a_r <= mul_a;
        mul_b_r <= mul_b;
        mul_round_r <= mul_round;
      end
      pp_lo_r <= pp_t'(mul_a_r) * pp_t'($signed({1'b0, mul_b_r[MUL_LO_W-1:0]}));
      pp_hi_r <= pp_t'(mul_a_r) * pp_t'($signed(mul_b_r[MUL_W-1:MUL_LO_W]));
      pp_round_r <= mul_round_r;
      prod_r <= (prod_t'(pp_hi_r) <<< MUL_LO_W) + prod_t'(pp_lo_r) + round_half(pp_round_r);
    end
  end

  assign prod_b = sum_t'(prod_r >>> B_SHIFT);
  assign prod_a = sum_t'(prod_r >>> A_SHIFT);

  // ---------------------------------------------------------------------------
  // Fast path
  // ---------------------------------------------------------------------------
  logic fast_active;
  logic fast_next;
  logic fast_after_r;

  mrm_comp_fast u_fast (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (state_r != LOOP_CLOSED),
      .i_eval       ((step_r == step_t'(STEP_KI)) && (mode_r == LOOP_CLOSED)),
      .i_e          (e_now_r),
      .i_e_prev     (e1_r),
      .i_slope_en   (i_cfg.slope_en),
      .i_entry      (i_cfg.fp_entry),
      .i_exit       (i_cfg.fp_exit),
      .i_slope      (i_cfg.fp_slope),
      .i_max_on     (i_cfg.fp_max_on),
      .i_holdoff    (i_cfg.fp_holdoff),
      .o_active     (fast_active),
      .o_next_active(fast_next)
  );

  assign o_fast = fast_active && (state_r == LOOP_CLOSED);

  // ---------------------------------------------------------------------------
  // Control law
  // ---------------------------------------------------------------------------
  ufix_t                 p_new_r;
  ufix_t                 integ_new_r;
  ufix_t                 u_new_r;
  ufix_t                 integ_r;
  ufix_t                 u_out_r;
  ufix_t                 integ_out_r;
  sum_t                  past_sum_r;
  logic                  clamp_hi_r;
  logic                  clamp_lo_r;
  logic                  reinit_r;

  sum_t                  p_sum;
  sum_t                  integ_sum;
  ufix_t                 integ_next;
  ufix_t                 p_next;
  logic                  freeze;
  logic                  clamp_hi;
  logic                  clamp_lo;
  logic signed [  U_W:0] u_sum;
  ufix_t                 u_new;
  logic signed [U_W+1:0] onepu;
  sum_t                  reinit_sum;

  assign p_sum = prod_b + past_sum_r;
  assign p_next = sat_u(p_sum);
  assign integ_sum = sum_t'(integ_r) + prod_b;
  assign integ_next = freeze ? integ_r : sat_u(integ_sum);
  assign freeze    = fast_after_r || (clamp_hi_r && !prod_b[SUM_W-1] && (prod_b != '0)) ||
      (clamp_lo_r && prod_b[SUM_W-1]);
  assign u_sum = (U_W + 1)'(integ_new_r) + (U_W + 1)'(p_new_r);
  assign u_new = sat_u(sum_t'(u_sum));
  assign onepu = (U_W + 2)'(u_new) + (U_W + 2)'(ONEPU);
  assign reinit_sum = sum_t'(u_new_r) - sum_t'(p1_r);

  // Update path
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fast_after_r <= 1'b0;
      p_new_r    <= '0;
      integ_new_r    <= '0;
      u_new_r    <= '0;
      onepu_r    <= '0;
    end else begin
      if (step_r == step_t'(STEP_KI)) begin
        fast_after_r <= fast_next && (mode_r == LOOP_CLOSED);
      end
      if (step_r == step_t'(STEP_P)) begin
        p_new_r <= p_next;
      end
      if (step_r == step_t'(STEP_I)) begin
        integ_new_r <= integ_next;
      end
      if (step_r == step_t'(STEP_U)) begin
        u_new_r <= u_new;
        onepu_r <= (onepu > 0) ? MUL_W'(onepu) : '0;
      end
    end
  end

  // OFF clears the loop state only once no update is in flight. An update
  // accepted before the rail stopped still reads the state it began with, and
  // closed_ok blocks its writes.
  logic clear_pending_r;
  logic clear_now;

  assign clear_now = ((state_r == LOOP_OFF) || clear_pending_r) && !busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_pending_r <= 1'b0;
      integ_r         <= '0;
      u_out_r         <= '0;
      integ_out_r     <= '0;
      p1_r            <= '0;
      p2_r            <= '0;
      e1_r            <= '0;
      e2_r            <= '0;
      past_sum_r      <= '0;
      clamp_hi_r      <= 1'b0;
      clamp_lo_r      <= 1'b0;
      reinit_r        <= 1'b0;
      ramp_r          <= '0;
    end else begin
      clear_pending_r <= (state_r == LOOP_OFF) || (clear_pending_r && !clear_now);

      if (clear_now) begin
        integ_r     <= '0;
        u_out_r     <= '0;
        integ_out_r <= '0;
        p1_r        <= '0;
        p2_r        <= '0;
        e1_r        <= '0;
        e2_r        <= '0;
        past_sum_r  <= '0;
        clamp_hi_r  <= 1'b0;
        clamp_lo_r  <= 1'b0;
        reinit_r    <= 1'b0;
        ramp_r      <= '0;
      end

      // Soft-start ramp
      if (accept && (mode_new == LOOP_SS)) begin
        ramp_r <= ramp_new;
      end

      // Every update shows its own u and I, even one cut short by a rail stop
      if (update_done) begin
        u_out_r     <= (mode_r == LOOP_CLOSED) ? u_new_r : '0;
        integ_out_r <= (mode_r == LOOP_CLOSED) ? integ_new_r : '0;
      end

      if (closed_ok) begin
        case (step_r)
          // Commit of update n, seen with its duty
          step_t'(STEP_DUTY): begin
            clamp_hi_r <= clamp_hi;
            clamp_lo_r <= clamp_lo;
            integ_r <= integ_new_r;
            p1_r    <= p_new_r;
            p2_r    <= p1_r;
            e1_r    <= e_now_r;
            e2_r    <= e1_r;
          end

          // Bumpless restart with the new coefficients
          step_t'(STEP_G): begin
            reinit_r   <= coef_reinit;
            past_sum_r <= '0;
            if (coef_reinit) begin
              e2_r <= e1_r;
            end
          end
          step_t'(STEP_PDC): begin
            if (reinit_r) begin
              p1_r <= sat_u(prod_b);
              p2_r <= sat_u(prod_b);
            end
          end

          // Past terms for update n + 1
          step_t'(STEP_B1 + MUL_LAT): begin
            past_sum_r <= past_sum_r + prod_b;
            if (reinit_r) begin
              integ_r <= sat_u(reinit_sum);
            end
          end
          step_t'(STEP_B2 + MUL_LAT): begin
            past_sum_r <= past_sum_r + prod_b;
          end
          step_t'(STEP_A1 + MUL_LAT), step_t'(STEP_A2 + MUL_LAT): begin
            past_sum_r <= past_sum_r - prod_a;
          end
          default: ;
        endcase
      end
    end
  end

  assign o_u     = u_out_r;
  assign o_integ = integ_out_r;

  // ---------------------------------------------------------------------------
  // Duty
  // ---------------------------------------------------------------------------
  logic  [PROD_W-DRAW_SHIFT-1:0] draw_full;
  logic  [  PROD_W-SS_SHIFT-1:0] ss_full;
  duty_t                         draw;
  duty_t                         duty_closed;
  duty_t                         duty_ss;
  duty_t                         duty_r;
  logic                          duty_valid_r;

  assign draw_full = prod_r[PROD_W-1:DRAW_SHIFT];
  assign draw = (draw_full > (PROD_W - DRAW_SHIFT)'(16'hFFFF)) ? 16'hFFFF : draw_full[DUTY_W-1:0];
  assign clamp_hi = draw > i_cfg.duty_max;
  assign clamp_lo = draw < i_cfg.duty_min;
  assign duty_closed = clamp_hi ? i_cfg.duty_max : clamp_lo ? i_cfg.duty_min : draw;
  assign ss_full = prod_r[PROD_W-1:SS_SHIFT];
  assign duty_ss     = (ss_full > (PROD_W - SS_SHIFT)'(i_cfg.duty_max)) ? i_cfg.duty_max :
      ss_full[DUTY_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      duty_r       <= '0;
      duty_valid_r <= 1'b0;
    end else begin
      duty_valid_r <= (step_r == step_t'(STEP_DUTY));
      if (step_r == step_t'(STEP_DUTY)) begin
        case (mode_r)
          LOOP_CLOSED: duty_r <= duty_closed;
          LOOP_SS:     duty_r <= duty_ss;
          default:     duty_r <= '0;
        endcase
      end
    end
  end

  assign o_duty_valid = duty_valid_r;
  assign o_duty       = duty_r;

  // ---------------------------------------------------------------------------
  // Loop state and soft-start skip
  // ---------------------------------------------------------------------------
  logic ss_skip_r;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      LOOP_OFF:  state_nxt = LOOP_WAIT;
      LOOP_WAIT: if (accept && (mode_new == LOOP_SS)) state_nxt = LOOP_SS;
      LOOP_SS: begin
        if (update_done && (mode_r == LOOP_SS) && (ramp_used_r == RAMP_W'(RAMP_ONE))) begin
          state_nxt = LOOP_CLOSED;
        end
      end
      default:   ;
    endcase
    if (!i_rail_run) begin
      state_nxt = LOOP_OFF;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= LOOP_OFF;
      ss_skip_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (state_nxt != LOOP_SS) begin
        ss_skip_r <= 1'b0;
      end else if (update_done && (mode_r == LOOP_SS)) begin
        ss_skip_r <= raw_nonneg_r;
      end
    end
  end

  assign o_loop_state = state_r;
  assign o_ss_skip    = ss_skip_r;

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
      .i_closed     (state_r == LOOP_CLOSED),
      .i_arm        (accept),
      .i_boundary   (update_end && (mode_r == LOOP_CLOSED)),
      .o_coef       (coef),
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

  logic in_wait;
  logic in_ss;
  logic in_closed;

  assign in_wait   = (state_r == LOOP_WAIT);
  assign in_ss     = (state_r == LOOP_SS);
  assign in_closed = (state_r == LOOP_CLOSED);

  initial begin
    assert (STEP_END <= 18)
    else $error("mrm_comp duty latency exceeds 18 cycles");
    assert (STEP_LAST < SAMPLE_SPACING)
    else $error("mrm_comp update outlasts the sample spacing");
  end

  // Pipeline
  a_one_in_flight :
  assert property (accept |-> !busy);
  a_duty_latency :
  assert property (accept |-> ##STEP_END o_duty_valid);
  a_duty_once :
  assert property (o_duty_valid |-> $past(accept, STEP_END));

  // No wrap of I, P and u
  a_integ_up :
  assert property ((step_r == step_t'(STEP_I)) && (prod_b > 0) |-> integ_next >= integ_r);
  a_integ_down :
  assert property ((step_r == step_t'(STEP_I)) && (prod_b < 0) |-> integ_next <= integ_r);
  a_p_no_wrap :
  assert property ((step_r == step_t'(STEP_P)) |-> p_next[U_W-1] == p_sum[SUM_W-1]);
  a_u_no_wrap :
  assert property ((step_r == step_t'(STEP_U)) |-> u_new[U_W-1] == u_sum[U_W]);

  // Duty limits
  a_duty_closed :
  assert property (o_duty_valid && (mode_r == LOOP_CLOSED) &&
      (i_cfg.duty_min <= i_cfg.duty_max) |->
      (o_duty >= i_cfg.duty_min) && (o_duty <= i_cfg.duty_max));
  a_duty_ss :
  assert property (o_duty_valid && (mode_r == LOOP_SS) |-> o_duty <= i_cfg.duty_max);
  a_duty_open :
  assert property (o_duty_valid && (mode_r inside {LOOP_OFF, LOOP_WAIT}) |-> o_duty == '0);

  // Loop states
  a_closed_from_ss :
  assert property ($rose(in_closed) |-> $past(in_ss));
  a_ss_from_wait :
  assert property ($rose(in_ss) |-> $past(in_wait));
  a_fast_closed :
  assert property (o_fast |-> in_closed);
  a_fast_prompt :
  assert property ((step_r == step_t'(STEP_KI)) && fast_next && closed_ok && i_rail_run |=> o_fast);
  a_skip_in_ss :
  assert property (o_ss_skip |-> in_ss);
  a_state_cleared :
  assert property (in_wait && !busy && !clear_pending_r |->
      (integ_r == '0) && (p1_r == '0) && (p2_r == '0) && (past_sum_r == '0) &&
      (e1_r == '0) && (e2_r == '0) && !clamp_hi_r && !clamp_lo_r && (ramp_r == '0));
`endif

endmodule
