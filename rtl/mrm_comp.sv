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
  // Widths
  // ---------------------------------------------------------------------------
  localparam int GAP_W = 5;
  localparam int MUL_LO_W = 13;
  localparam int PP_W = 38;
  localparam int ESUM_W = E_W + 2;
  localparam int DRAW_SHIFT = 30;
  localparam int SS_SHIFT = 24;
  localparam int DROOP_LO_W = 10;
  localparam int DROOP_P_W = 36;

  typedef logic signed [PP_W-1:0] pp_t;

  typedef enum logic [1:0] {
    ROUND_B  = 2'd0,
    ROUND_A  = 2'd1,
    ROUND_SS = 2'd2,
    ROUND_FF = 2'd3
  } round_e;

  localparam logic signed [ESUM_W-1:0] E_MAX = (1 <<< (E_W - 1)) - 1;
  localparam logic signed [ESUM_W-1:0] E_MIN = -(1 <<< (E_W - 1));

  function automatic comp_prod_t round_half(input round_e sel);
    case (sel)
      ROUND_B:  return comp_prod_t'(1) <<< (B_SHIFT - 1);
      ROUND_A:  return comp_prod_t'(1) <<< (A_SHIFT - 1);
      ROUND_SS: return comp_prod_t'(1) <<< (SS_SHIFT - 1);
      default:  return comp_prod_t'(1) <<< (DRAW_SHIFT - 1);
    endcase
  endfunction

  // Each unit takes the whole configuration
  logic cfg_unused;
  assign cfg_unused = ^i_cfg;

  loop_state_e              loop_state;
  loop_state_e              mode_new;
  loop_state_e              mode;
  logic        [RAMP_W-1:0] ramp_used;
  logic                     state_clear;
  comp_step_t               step_r;
  logic                     busy;
  logic                     accept;
  coef_set_t                coef;
  logic                     coef_reinit;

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
  ff_t ff_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ff_r <= '0;
    end else if (i_ff_valid) begin
      ff_r <= i_ff;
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

  // Negated sum written as one three-input add
  assign err_filt_ext = ESUM_W'(i_err_filt);
  assign droop_ext = $signed({{(ESUM_W - DROOP_W) {1'b0}}, droop_r});
  assign e_sum = (~err_filt_ext) + (~droop_ext) + ESUM_W'(2);
  assign e_in_range = (e_sum[ESUM_W-1:E_W-1] == '0) || (e_sum[ESUM_W-1:E_W-1] == '1);
  assign e_new = e_in_range ? err_t'(e_sum) : e_sum[ESUM_W-1] ? err_t'(E_MIN) : err_t'(E_MAX);

  err_t   e_now_r;
  droop_t droop_used_r;
  ff_t    ff_used_r;
  logic   e_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e_now_r      <= '0;
      droop_used_r <= '0;
      ff_used_r    <= '0;
      e_valid_r    <= 1'b0;
    end else begin
      e_valid_r <= accept;
      if (accept) begin
        e_now_r      <= e_new;
        droop_used_r <= droop_r;
        ff_used_r    <= ff_r;
      end
    end
  end

  assign o_e_valid = e_valid_r;
  assign o_e       = e_now_r;
  assign o_droop   = droop_used_r;

  // ---------------------------------------------------------------------------
  // Loop state and soft start
  // ---------------------------------------------------------------------------
  logic update_done;
  logic update_end;

  mrm_comp_start u_start (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rail_run    (i_rail_run),
      .i_phases_ready(i_phases_ready),
      .i_ff_valid    (i_ff_valid),
      .i_ff_stale    (i_ff_stale),
      .i_ss_step     (i_cfg.ss_step),
      .i_accept      (accept),
      .i_err_raw     (i_err_raw),
      .i_busy        (busy),
      .i_update_done (update_done),
      .o_state       (loop_state),
      .o_mode_new    (mode_new),
      .o_mode        (mode),
      .o_ramp        (ramp_used),
      .o_clear       (state_clear),
      .o_ss_skip     (o_ss_skip)
  );

  assign o_loop_state = loop_state;

  // ---------------------------------------------------------------------------
  // Update sequencer
  // ---------------------------------------------------------------------------
  logic closed_ok;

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

  // State writes of a closed update need the loop to be still closed
  assign closed_ok   = (mode == LOOP_CLOSED) && (loop_state == LOOP_CLOSED);
  assign update_done = (step_r == comp_step_t'(COMP_STEP_DUTY));
  assign update_end  = (step_r == comp_step_t'(COMP_STEP_END));

  // ---------------------------------------------------------------------------
  // Shared multiplier
  // ---------------------------------------------------------------------------
  logic       mul_issue;
  comp_mul_t  mul_a;
  comp_mul_t  mul_b;
  round_e     mul_round;
  comp_mul_t  mul_a_r;
  comp_mul_t  mul_b_r;
  round_e     mul_round_r;
  pp_t        pp_lo_r;
  pp_t        pp_hi_r;
  round_e     pp_round_r;
  comp_prod_t prod_r;
  comp_sum_t  prod_b;
  comp_sum_t  prod_a;

  // Read by the operand select
  err_t       e1;
  err_t       e2;
  ufix_t      p1;
  ufix_t      p2;
  comp_mul_t  onepu;

  always_comb begin
    mul_issue = 1'b0;
    mul_a     = '0;
    mul_b     = '0;
    mul_round = ROUND_B;
    if (accept) begin
      mul_issue = (mode_new == LOOP_CLOSED);
      mul_a     = COMP_MUL_W'(coef.b0);
      mul_b     = COMP_MUL_W'(e_new);
    end else begin
      case (step_r)
        comp_step_t'(COMP_STEP_KI): begin
          mul_issue = (mode == LOOP_CLOSED);
          mul_a     = COMP_MUL_W'(coef.ki);
          mul_b     = COMP_MUL_W'(e_now_r);
        end
        comp_step_t'(COMP_STEP_FF): begin
          mul_issue = (mode == LOOP_CLOSED) || (mode == LOOP_SS);
          mul_a = $signed({1'b0, ff_used_r});
          mul_b = (mode == LOOP_CLOSED) ? onepu :
              $signed({{(COMP_MUL_W - RAMP_W) {1'b0}}, ramp_used});
          mul_round = (mode == LOOP_CLOSED) ? ROUND_FF : ROUND_SS;
        end
        comp_step_t'(COMP_STEP_G): begin
          mul_issue = closed_ok && coef_reinit;
          mul_a     = COMP_MUL_W'(coef.g);
          mul_b     = COMP_MUL_W'(e1);
        end
        comp_step_t'(COMP_STEP_B1): begin
          mul_issue = closed_ok;
          mul_a     = COMP_MUL_W'(coef.b1);
          mul_b     = COMP_MUL_W'(e1);
        end
        comp_step_t'(COMP_STEP_B2): begin
          mul_issue = closed_ok;
          mul_a     = COMP_MUL_W'(coef.b2);
          mul_b     = COMP_MUL_W'(e2);
        end
        comp_step_t'(COMP_STEP_A1): begin
          mul_issue = closed_ok;
          mul_a     = COMP_MUL_W'(coef.a1);
          mul_b     = COMP_MUL_W'(p1);
          mul_round = ROUND_A;
        end
        comp_step_t'(COMP_STEP_A2): begin
          mul_issue = closed_ok;
          mul_a     = COMP_MUL_W'(coef.a2);
          mul_b     = COMP_MUL_W'(p2);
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
      pp_hi_r <= pp_t'(mul_a_r) * pp_t'($signed(mul_b_r[COMP_MUL_W-1:MUL_LO_W]));
      pp_round_r <= mul_round_r;
      prod_r <= (comp_prod_t'(pp_hi_r) <<< MUL_LO_W) + comp_prod_t'(pp_lo_r) + round_half(
          pp_round_r
      );
    end
  end

  assign prod_b = comp_sum_t'(prod_r >>> B_SHIFT);
  assign prod_a = comp_sum_t'(prod_r >>> A_SHIFT);

  // ---------------------------------------------------------------------------
  // Fast path
  // ---------------------------------------------------------------------------
  logic fast_active;
  logic fast_next;

  mrm_comp_fast u_fast (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (loop_state != LOOP_CLOSED),
      .i_eval       ((step_r == comp_step_t'(COMP_STEP_KI)) && (mode == LOOP_CLOSED)),
      .i_e          (e_now_r),
      .i_e_prev     (e1),
      .i_slope_en   (i_cfg.slope_en),
      .i_entry      (i_cfg.fp_entry),
      .i_exit       (i_cfg.fp_exit),
      .i_slope      (i_cfg.fp_slope),
      .i_max_on     (i_cfg.fp_max_on),
      .i_holdoff    (i_cfg.fp_holdoff),
      .o_active     (fast_active),
      .o_next_active(fast_next)
  );

  assign o_fast = fast_active && (loop_state == LOOP_CLOSED);

  // ---------------------------------------------------------------------------
  // Control law
  // ---------------------------------------------------------------------------
  logic clamp_hi;
  logic clamp_lo;

  mrm_comp_law u_law (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_step       (step_r),
      .i_mode       (mode),
      .i_closed_ok  (closed_ok),
      .i_clear      (state_clear),
      .i_e          (e_now_r),
      .i_fast_next  (fast_next),
      .i_coef_reinit(coef_reinit),
      .i_prod_b     (prod_b),
      .i_prod_a     (prod_a),
      .i_clamp_hi   (clamp_hi),
      .i_clamp_lo   (clamp_lo),
      .o_e1         (e1),
      .o_e2         (e2),
      .o_p1         (p1),
      .o_p2         (p2),
      .o_onepu      (onepu),
      .o_u          (o_u),
      .o_integ      (o_integ)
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
  assign draw = (draw_full > (COMP_PROD_W - DRAW_SHIFT)'(16'hFFFF)) ? 16'hFFFF : draw_full[DUTY_W-1:0];
  assign clamp_hi = draw > i_cfg.duty_max;
  assign clamp_lo = draw < i_cfg.duty_min;
  assign duty_closed = clamp_hi ? i_cfg.duty_max : clamp_lo ? i_cfg.duty_min : draw;
  assign ss_full = prod_r[COMP_PROD_W-1:SS_SHIFT];
  assign duty_ss     = (ss_full > (COMP_PROD_W - SS_SHIFT)'(i_cfg.duty_max)) ? i_cfg.duty_max :
      ss_full[DUTY_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      duty_r       <= '0;
      duty_valid_r <= 1'b0;
    end else begin
      duty_valid_r <= (step_r == comp_step_t'(COMP_STEP_DUTY));
      if (step_r == comp_step_t'(COMP_STEP_DUTY)) begin
        case (mode)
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
      .i_closed     (loop_state == LOOP_CLOSED),
      .i_arm        (accept),
      .i_boundary   (update_end && (mode == LOOP_CLOSED)),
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

  initial begin
    assert (COMP_STEP_END <= 18)
    else $error("mrm_comp duty latency exceeds 18 cycles");
    assert (COMP_STEP_LAST < SAMPLE_SPACING)
    else $error("mrm_comp update outlasts the sample spacing");
  end

  // Pipeline
  a_one_in_flight :
  assert property (accept |-> !busy);
  a_duty_latency :
  assert property (accept |-> ##COMP_STEP_END o_duty_valid);
  a_duty_once :
  assert property (o_duty_valid |-> $past(accept, COMP_STEP_END));

  // Duty limits
  a_duty_closed :
  assert property (o_duty_valid && (mode == LOOP_CLOSED) &&
      (i_cfg.duty_min <= i_cfg.duty_max) |->
      (o_duty >= i_cfg.duty_min) && (o_duty <= i_cfg.duty_max));
  a_duty_ss :
  assert property (o_duty_valid && (mode == LOOP_SS) |-> o_duty <= i_cfg.duty_max);
  a_duty_open :
  assert property (o_duty_valid && (mode inside {LOOP_OFF, LOOP_WAIT}) |-> o_duty == '0);

  // Fast path
  a_fast_closed :
  assert property (o_fast |-> (loop_state == LOOP_CLOSED));
  a_fast_prompt :
  assert property ((step_r == comp_step_t'(COMP_STEP_KI)) && fast_next && closed_ok && i_rail_run |=> o_fast);
`endif

endmodule
