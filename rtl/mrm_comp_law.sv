// =============================================================================
// mrm_comp_law.sv : compensator control law, presets and loop state
// =============================================================================

module mrm_comp_law
  import mrm_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // Update in flight
    input  comp_step_t               i_step,
    input  loop_state_e              i_mode,
    input  logic                     i_off,
    input  logic                     i_closed_ok,
    input  logic                     i_clear,
    input  logic                     i_handover,
    input  logic                     i_last,
    input  logic                     i_skip_en,
    input  logic                     i_trunc,
    input  err_t                     i_e,
    input  logic                     i_err_neg,
    input  logic        [RAMP_W-1:0] i_ramp,
    input  logic                     i_fast_next,
    input  logic                     i_reinit,
    input  logic                     i_shift,
    // Shared multiplier and duty
    input  comp_prod_t               i_prod,
    input  logic                     i_draw_hi,
    input  logic                     i_draw_lo,
    // Histories and operands
    output err_t                     o_e1,
    output err_t                     o_e2,
    output pfix_t                    o_p1,
    output pfix_t                    o_p2,
    output logic        [   U_W-1:0] o_onepu,
    // Telemetry
    output ufix_t                    o_u,
    output ufix_t                    o_integ
);

  // ---------------------------------------------------------------------------
  // Widths and saturation
  // ---------------------------------------------------------------------------
  localparam int ACC_W = I_W + 8;
  localparam int USUM_W = I_W + 2;
  localparam int ONEPU_W = U_W + 2;
  localparam int UI_SHIFT = I_FRAC - U_FRAC;
  localparam int PI_SHIFT = I_FRAC - P_FRAC;
  localparam int ONEPU = 1 << U_FRAC;

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [USUM_W-1:0] usum_t;

  localparam acc_t I_MAX = (acc_t'(1) <<< (I_W - 1)) - 1;
  localparam acc_t I_MIN = -(acc_t'(1) <<< (I_W - 1));
  localparam acc_t P_MAX = (acc_t'(1) <<< (P_W - 1)) - 1;
  localparam acc_t P_MIN = -(acc_t'(1) <<< (P_W - 1));
  localparam acc_t U_MAX = (acc_t'(1) <<< (U_W - 1)) - 1;
  localparam acc_t U_MIN = -(acc_t'(1) <<< (U_W - 1));

  function automatic integ_t sat_i(input acc_t x);
    if (x > I_MAX) begin
      return integ_t'(I_MAX);
    end else if (x < I_MIN) begin
      return integ_t'(I_MIN);
    end
    return integ_t'(x);
  endfunction

  function automatic pfix_t sat_p(input acc_t x);
    if (x > P_MAX) begin
      return pfix_t'(P_MAX);
    end else if (x < P_MIN) begin
      return pfix_t'(P_MIN);
    end
    return pfix_t'(x);
  endfunction

  function automatic ufix_t sat_u(input acc_t x);
    if (x > U_MAX) begin
      return ufix_t'(U_MAX);
    end else if (x < U_MIN) begin
      return ufix_t'(U_MIN);
    end
    return ufix_t'(x);
  endfunction

  // Products of the shared multiplier
  acc_t      inc;
  comp_sum_t prod_b;
  comp_sum_t prod_a;
  acc_t      prod_um;

  assign inc     = acc_t'(i_prod);
  assign prod_b  = comp_sum_t'(i_prod >>> PB_SHIFT);
  assign prod_a  = comp_sum_t'(i_prod >>> A_SHIFT);
  assign prod_um = acc_t'(i_prod >>> RV_SHIFT);

  integ_t                    integ_r;
  pfix_t                     p1_r;
  pfix_t                     p2_r;
  err_t                      e1_r;
  err_t                      e2_r;
  comp_sum_t                 past_sum_r;
  logic                      clamp_hi_r;
  logic                      clamp_lo_r;
  logic                      reinit_r;
  logic                      shift_r;
  logic                      fast_after_r;

  // ---------------------------------------------------------------------------
  // Update path
  // ---------------------------------------------------------------------------
  ufix_t                     um_r;
  ufix_t                     up_r;
  pfix_t                     p_new_r;
  integ_t                    integ_new_r;
  usum_t                     u_sum_r;
  ufix_t                     u_new_r;
  logic        [    U_W-1:0] onepu_r;
  logic                      u_max_r;
  logic                      onepu_low_r;
  ufix_t                     u_fin_r;
  logic                      release_r;
  integ_t                    integ_rel_r;

  comp_sum_t                 p_sum;
  pfix_t                     p_next;
  acc_t                      integ_sum;
  integ_t                    integ_next;
  logic                      freeze;
  logic                      inc_pos;
  logic                      inc_neg;
  acc_t                      u_round;
  ufix_t                     u_new;
  logic signed [ONEPU_W-1:0] onepu;
  ufix_t                     uc;
  logic                      release_now;

  assign p_sum = prod_b + past_sum_r;
  assign p_next = sat_p(acc_t'(p_sum));

  assign inc_pos = !inc[ACC_W-1] && (inc != '0);
  assign inc_neg = inc[ACC_W-1];
  assign freeze = fast_after_r || (clamp_hi_r && inc_pos) || (clamp_lo_r && inc_neg) ||
      (i_trunc && inc_pos);
  assign integ_sum = acc_t'(integ_r) + inc;
  assign integ_next = freeze ? integ_r : sat_i(integ_sum);

  assign u_round = acc_t'(u_sum_r) >>> UI_SHIFT;
  assign u_new = sat_u(u_round);
  assign onepu = ONEPU_W'(u_new) + ONEPU_W'(ONEPU);

  // The ramp duty of the hand-over update as u
  assign uc = ufix_t'({i_ramp, 6'd0}) - ufix_t'(ONEPU);
  assign release_now = i_last && !i_skip_en && !i_trunc;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fast_after_r <= 1'b0;
      um_r         <= '0;
      up_r         <= '0;
      p_new_r      <= '0;
      integ_new_r  <= '0;
      u_sum_r      <= '0;
      u_new_r      <= '0;
      onepu_r      <= '0;
      u_max_r      <= 1'b0;
      onepu_low_r  <= 1'b0;
      u_fin_r      <= '0;
      release_r    <= 1'b0;
      integ_rel_r  <= '0;
    end else begin
      case (i_step)
        comp_step_t'(COMP_STEP_E): begin
          fast_after_r <= i_fast_next && (i_mode == LOOP_CLOSED);
        end
        comp_step_t'(COMP_STEP_UM): begin
          um_r <= sat_u(prod_um);
        end
        comp_step_t'(COMP_STEP_P): begin
          p_new_r <= p_next;
          up_r    <= (i_err_neg && (um_r > uc)) ? um_r : uc;
        end
        comp_step_t'(COMP_STEP_I): begin
          integ_new_r <= integ_next;
        end
        comp_step_t'(COMP_STEP_USUM): begin
          u_sum_r <= USUM_W'(integ_new_r) + (USUM_W'(p_new_r) <<< PI_SHIFT) +
              USUM_W'(1 << (UI_SHIFT - 1));
        end
        comp_step_t'(COMP_STEP_U): begin
          u_new_r     <= u_new;
          onepu_r     <= (onepu > 0) ? U_W'(onepu) : '0;
          u_max_r     <= (acc_t'(u_new) == U_MAX);
          onepu_low_r <= (onepu <= 0);
        end
        comp_step_t'(COMP_STEP_FF): begin
          u_fin_r   <= (release_now && (um_r > u_new_r)) ? um_r : u_new_r;
          release_r <= release_now && (um_r > u_new_r);
        end
        comp_step_t'(COMP_STEP_REL): begin
          integ_rel_r <= sat_i((acc_t'(u_fin_r) <<< UI_SHIFT) - (acc_t'(p_new_r) <<< PI_SHIFT));
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Re-initialization after a bank change, a commit or the closed ramp
  // ---------------------------------------------------------------------------
  // Ir and the P that keeps I are registered first, then the limit picks one
  // of the two P values, so that no step holds two wide adds in a row.
  integ_t ir_r;
  pfix_t  p_keep_r;
  acc_t   u_fin_wide;
  pfix_t  pdc;
  integ_t ir;
  pfix_t  p_keep;
  pfix_t  p_ir;
  logic   keep_i;

  assign u_fin_wide = acc_t'(u_fin_r) <<< UI_SHIFT;
  assign pdc = sat_p(acc_t'(prod_b));
  assign ir = sat_i(u_fin_wide - (acc_t'(pdc) <<< PI_SHIFT));
  assign p_keep = sat_p((u_fin_wide - acc_t'(integ_r)) >>> PI_SHIFT);
  assign p_ir = sat_p((u_fin_wide - acc_t'(ir_r)) >>> PI_SHIFT);
  assign keep_i = fast_after_r || ((clamp_hi_r || i_trunc) && (ir_r > integ_r)) ||
      (clamp_lo_r && (ir_r < integ_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ir_r     <= '0;
      p_keep_r <= '0;
    end else if (i_step == comp_step_t'(COMP_STEP_PDC)) begin
      ir_r     <= ir;
      p_keep_r <= p_keep;
    end
  end

  // ---------------------------------------------------------------------------
  // Shift of the DC part of P at a bank change or commit
  // ---------------------------------------------------------------------------
  // Both P taps move by d and I by -(d << 4), or nothing moves, so that
  // I + (P << 4) and with it u stay exact. The candidates and the sign of d
  // are registered first, and the freeze rules pick at the restart step.
  acc_t   shift_p0;
  acc_t   shift_p1;
  acc_t   shift_i;
  pfix_t  shift_p0_r;
  pfix_t  shift_p1_r;
  integ_t shift_i_r;
  logic   shift_fits_r;
  logic   shift_pos_r;
  logic   shift_neg_r;
  logic   shift_held;
  logic   shift_apply;

  assign shift_p0 = acc_t'(p1_r) + acc_t'(prod_b);
  assign shift_p1 = acc_t'(p2_r) + acc_t'(prod_b);
  assign shift_i  = acc_t'(integ_r) - (acc_t'(prod_b) <<< PI_SHIFT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shift_p0_r   <= '0;
      shift_p1_r   <= '0;
      shift_i_r    <= '0;
      shift_fits_r <= 1'b0;
      shift_pos_r  <= 1'b0;
      shift_neg_r  <= 1'b0;
    end else if (i_step == comp_step_t'(COMP_STEP_PDC)) begin
      shift_p0_r <= pfix_t'(shift_p0);
      shift_p1_r <= pfix_t'(shift_p1);
      shift_i_r <= integ_t'(shift_i);
      shift_fits_r <= (shift_p0 <= P_MAX) && (shift_p0 >= P_MIN) && (shift_p1 <= P_MAX) &&
          (shift_p1 >= P_MIN) && (shift_i <= I_MAX) && (shift_i >= I_MIN);
      shift_pos_r <= !prod_b[COMP_SUM_W-1] && (prod_b != '0);
      shift_neg_r <= prod_b[COMP_SUM_W-1];
    end
  end

  assign shift_held = fast_after_r || (shift_neg_r && (clamp_hi_r || i_trunc)) ||
      (shift_pos_r && clamp_lo_r);
  assign shift_apply = shift_r && shift_fits_r && !shift_held;

  // ---------------------------------------------------------------------------
  // Loop state
  // ---------------------------------------------------------------------------
  ufix_t u_out_r;
  ufix_t integ_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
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
      shift_r     <= 1'b0;
    end else begin
      if (i_clear) begin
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
        shift_r     <= 1'b0;
      end

      // Reports of the law, zero outside the closed states and from an update
      // cut short by a rail stop
      if (i_step == comp_step_t'(COMP_STEP_DUTY)) begin
        u_out_r     <= i_closed_ok ? u_new_r : '0;
        integ_out_r <= i_closed_ok ? ufix_t'(integ_new_r >>> UI_SHIFT) : '0;
      end

      // Hand-over preset: the first closed update continues the applied duty
      if (i_handover && (i_step == comp_step_t'(COMP_STEP_DUTY))) begin
        integ_r    <= integ_t'(up_r) <<< UI_SHIFT;
        p1_r       <= '0;
        p2_r       <= '0;
        e1_r       <= '0;
        e2_r       <= '0;
        past_sum_r <= '0;
        clamp_hi_r <= 1'b0;
        clamp_lo_r <= 1'b0;
      end

      if (i_closed_ok) begin
        case (i_step)
          // Commit of update n, seen with its duty
          comp_step_t'(COMP_STEP_DUTY): begin
            clamp_hi_r <= i_draw_hi || u_max_r;
            clamp_lo_r <= i_draw_lo || onepu_low_r;
            integ_r    <= release_r ? integ_rel_r : integ_new_r;
            p1_r       <= p_new_r;
            p2_r       <= p1_r;
            e1_r       <= i_e;
            e2_r       <= e1_r;
          end

          // Bumpless restart with the new coefficients
          comp_step_t'(COMP_STEP_G): begin
            reinit_r   <= i_reinit;
            shift_r    <= i_shift;
            past_sum_r <= '0;
            if (i_reinit) begin
              e2_r <= e1_r;
            end
          end

          // Past terms for update n + 1, the first of them with the restart
          comp_step_t'(COMP_STEP_REINIT): begin
            past_sum_r <= past_sum_r + prod_b;
            if (reinit_r) begin
              integ_r <= keep_i ? integ_r : ir_r;
              p1_r    <= keep_i ? p_keep_r : p_ir;
              p2_r    <= keep_i ? p_keep_r : p_ir;
            end else if (shift_apply) begin
              integ_r <= shift_i_r;
              p1_r    <= shift_p0_r;
              p2_r    <= shift_p1_r;
            end
          end
          comp_step_t'(COMP_STEP_B2 + COMP_MUL_LAT): begin
            past_sum_r <= past_sum_r + prod_b;
          end
          comp_step_t'(COMP_STEP_A1 + COMP_MUL_LAT), comp_step_t'(COMP_STEP_A2 + COMP_MUL_LAT): begin
            past_sum_r <= past_sum_r - prod_a;
          end
          default: ;
        endcase
      end

      // OFF holds the reports at zero, also over an update that ends here
      if (i_off) begin
        u_out_r     <= '0;
        integ_out_r <= '0;
      end
    end
  end

  assign o_e1    = e1_r;
  assign o_e2    = e2_r;
  assign o_p1    = p1_r;
  assign o_p2    = p2_r;
  assign o_onepu = onepu_r;
  assign o_u     = u_out_r;
  assign o_integ = integ_out_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  logic step_i;
  assign step_i = (i_step == comp_step_t'(COMP_STEP_I));

  initial begin
    assert (COMP_STEP_REINIT == COMP_STEP_B1 + COMP_MUL_LAT)
    else $error("mrm_comp_law restart must share the step of the first past term");
  end

  // No wrap of I, P and u
  a_integ_up :
  assert property (step_i && !freeze && inc_pos |-> integ_next >= integ_r);
  a_integ_down :
  assert property (step_i && !freeze && inc_neg |-> integ_next <= integ_r);
  a_p_no_wrap :
  assert property ((i_step == comp_step_t'(COMP_STEP_P)) |-> p_next[P_W-1] == p_sum[COMP_SUM_W-1]);
  a_u_no_wrap :
  assert property ((i_step == comp_step_t'(COMP_STEP_U)) |-> u_new[U_W-1] == u_round[ACC_W-1]);

  // Freeze rules
  a_freeze_holds :
  assert property (step_i && freeze |-> integ_next == integ_r);
  a_trunc_freeze :
  assert property (step_i && i_trunc && inc_pos |-> integ_next == integ_r);
  a_fast_freeze :
  assert property (step_i && fast_after_r |-> integ_next == integ_r);
  a_reinit_fast_keeps_i :
  assert property (i_closed_ok && reinit_r && fast_after_r &&
      (i_step == comp_step_t'(COMP_STEP_REINIT)) |=> $stable(
      integ_r
  ));
  a_reinit_high_no_rise :
  assert property (i_closed_ok && reinit_r && (clamp_hi_r || i_trunc) &&
      (i_step == comp_step_t'(COMP_STEP_REINIT)) |=> integ_r <= $past(
      integ_r
  ));
  a_reinit_low_no_fall :
  assert property (i_closed_ok && reinit_r && clamp_lo_r &&
      (i_step == comp_step_t'(COMP_STEP_REINIT)) |=> integ_r >= $past(
      integ_r
  ));

  // The shift keeps I + (P << 4) and the freeze rules
  a_shift_keeps_sum :
  assert property (i_closed_ok && shift_r && (i_step == comp_step_t'(COMP_STEP_REINIT)) |=>
      (acc_t'(integ_r) + (acc_t'(p1_r) <<< PI_SHIFT)) ==
      $past(
      acc_t'(integ_r) + (acc_t'(p1_r) <<< PI_SHIFT)
  ));
  a_shift_fast_keeps_i :
  assert property (i_closed_ok && shift_r && fast_after_r &&
      (i_step == comp_step_t'(COMP_STEP_REINIT)) |=> $stable(
      integ_r
  ));
  a_shift_high_no_rise :
  assert property (i_closed_ok && shift_r && (clamp_hi_r || i_trunc) &&
      (i_step == comp_step_t'(COMP_STEP_REINIT)) |=> integ_r <= $past(
      integ_r
  ));
  a_shift_low_no_fall :
  assert property (i_closed_ok && shift_r && clamp_lo_r &&
      (i_step == comp_step_t'(COMP_STEP_REINIT)) |=> integ_r >= $past(
      integ_r
  ));
  a_shift_alone :
  assert property (!(shift_r && reinit_r));

  // Cleared and held outside the closed states
  a_state_cleared :
  assert property (i_clear |=> (integ_r == '0) && (p1_r == '0) && (p2_r == '0) &&
      (past_sum_r == '0) && (e1_r == '0) && (e2_r == '0) && !clamp_hi_r && !clamp_lo_r);
  a_state_held :
  assert property (!i_closed_ok && !i_clear && !i_handover |=> $stable(
      integ_r
  ) && $stable(
      p1_r
  ) && $stable(
      p2_r
  ) && $stable(
      past_sum_r
  ) && $stable(
      e1_r
  ) && $stable(
      e2_r
  ) && $stable(
      clamp_hi_r
  ) && $stable(
      clamp_lo_r
  ));

  // Reports
  a_report_cut :
  assert property ((i_step == comp_step_t'(COMP_STEP_DUTY)) && !i_closed_ok |=>
      (u_out_r == '0) && (integ_out_r == '0));
  a_report_off :
  assert property (i_off |=> (u_out_r == '0) && (integ_out_r == '0));
`endif

endmodule
