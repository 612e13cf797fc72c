// =============================================================================
// mrm_comp_law.sv : compensator control law and loop state
// =============================================================================

module mrm_comp_law
  import mrm_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    // Update in flight
    input  comp_step_t  i_step,
    input  loop_state_e i_mode,
    input  logic        i_closed_ok,
    input  logic        i_clear,
    input  err_t        i_e,
    input  logic        i_fast_next,
    input  logic        i_coef_reinit,
    // Shared multiplier
    input  comp_sum_t   i_prod_b,
    input  comp_sum_t   i_prod_a,
    input  logic        i_clamp_hi,
    input  logic        i_clamp_lo,
    // Histories and operands
    output err_t        o_e1,
    output err_t        o_e2,
    output ufix_t       o_p1,
    output ufix_t       o_p2,
    output comp_mul_t   o_onepu,
    // Telemetry
    output ufix_t       o_u,
    output ufix_t       o_integ
);

  localparam int ONEPU = 1 << U_FRAC;
  localparam comp_sum_t U_MAX = comp_sum_t'((1 << (U_W - 1)) - 1);
  localparam comp_sum_t U_MIN = -comp_sum_t'(1 << (U_W - 1));

  function automatic ufix_t sat_u(input comp_sum_t x);
    if (x > U_MAX) begin
      return ufix_t'(U_MAX);
    end else if (x < U_MIN) begin
      return ufix_t'(U_MIN);
    end
    return ufix_t'(x);
  endfunction

  ufix_t                 p_new_r;
  ufix_t                 integ_new_r;
  ufix_t                 u_new_r;
  ufix_t                 integ_r;
  ufix_t                 u_out_r;
  ufix_t                 integ_out_r;
  ufix_t                 p1_r;
  ufix_t                 p2_r;
  err_t                  e1_r;
  err_t                  e2_r;
  comp_sum_t             past_sum_r;
  logic                  clamp_hi_r;
  logic                  clamp_lo_r;
  logic                  reinit_r;
  logic                  fast_after_r;
  comp_mul_t             onepu_r;

  // ---------------------------------------------------------------------------
  // Update path
  // ---------------------------------------------------------------------------
  comp_sum_t             p_sum;
  comp_sum_t             integ_sum;
  ufix_t                 integ_next;
  ufix_t                 p_next;
  logic                  freeze;
  logic signed [  U_W:0] u_sum;
  ufix_t                 u_new;
  logic signed [U_W+1:0] onepu;
  comp_sum_t             reinit_sum;

  assign p_sum = i_prod_b + past_sum_r;
  assign p_next = sat_u(p_sum);
  assign integ_sum = comp_sum_t'(integ_r) + i_prod_b;
  assign integ_next = freeze ? integ_r : sat_u(integ_sum);
  assign freeze    = fast_after_r || (clamp_hi_r && !i_prod_b[COMP_SUM_W-1] && (i_prod_b != '0)) ||
      (clamp_lo_r && i_prod_b[COMP_SUM_W-1]);
  assign u_sum = (U_W + 1)'(integ_new_r) + (U_W + 1)'(p_new_r);
  assign u_new = sat_u(comp_sum_t'(u_sum));
  assign onepu = (U_W + 2)'(u_new) + (U_W + 2)'(ONEPU);
  assign reinit_sum = comp_sum_t'(u_new_r) - comp_sum_t'(p1_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fast_after_r <= 1'b0;
      p_new_r      <= '0;
      integ_new_r  <= '0;
      u_new_r      <= '0;
      onepu_r      <= '0;
    end else begin
      if (i_step == comp_step_t'(COMP_STEP_KI)) begin
        fast_after_r <= i_fast_next && (i_mode == LOOP_CLOSED);
      end
      if (i_step == comp_step_t'(COMP_STEP_P)) begin
        p_new_r <= p_next;
      end
      if (i_step == comp_step_t'(COMP_STEP_I)) begin
        integ_new_r <= integ_next;
      end
      if (i_step == comp_step_t'(COMP_STEP_U)) begin
        u_new_r <= u_new;
        onepu_r <= (onepu > 0) ? COMP_MUL_W'(onepu) : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Loop state
  // ---------------------------------------------------------------------------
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
      end

      // Every update shows its own u and I, even one cut short by a rail stop
      if (i_step == comp_step_t'(COMP_STEP_DUTY)) begin
        u_out_r     <= (i_mode == LOOP_CLOSED) ? u_new_r : '0;
        integ_out_r <= (i_mode == LOOP_CLOSED) ? integ_new_r : '0;
      end

      if (i_closed_ok) begin
        case (i_step)
          // Commit of update n, seen with its duty
          comp_step_t'(COMP_STEP_DUTY): begin
            clamp_hi_r <= i_clamp_hi;
            clamp_lo_r <= i_clamp_lo;
            integ_r    <= integ_new_r;
            p1_r       <= p_new_r;
            p2_r       <= p1_r;
            e1_r       <= i_e;
            e2_r       <= e1_r;
          end

          // Bumpless restart with the new coefficients
          comp_step_t'(COMP_STEP_G): begin
            reinit_r   <= i_coef_reinit;
            past_sum_r <= '0;
            if (i_coef_reinit) begin
              e2_r <= e1_r;
            end
          end
          comp_step_t'(COMP_STEP_PDC): begin
            if (reinit_r) begin
              p1_r <= sat_u(i_prod_b);
              p2_r <= sat_u(i_prod_b);
            end
          end

          // Past terms for update n + 1
          comp_step_t'(COMP_STEP_B1 + COMP_MUL_LAT): begin
            past_sum_r <= past_sum_r + i_prod_b;
            if (reinit_r) begin
              integ_r <= sat_u(reinit_sum);
            end
          end
          comp_step_t'(COMP_STEP_B2 + COMP_MUL_LAT): begin
            past_sum_r <= past_sum_r + i_prod_b;
          end
          comp_step_t'(COMP_STEP_A1 + COMP_MUL_LAT), comp_step_t'(COMP_STEP_A2 + COMP_MUL_LAT): begin
            past_sum_r <= past_sum_r - i_prod_a;
          end
          default: ;
        endcase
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

  // No wrap of I, P and u
  a_integ_up :
  assert property ((i_step == comp_step_t'(COMP_STEP_I)) && (i_prod_b > 0) |-> integ_next >= integ_r);
  a_integ_down :
  assert property ((i_step == comp_step_t'(COMP_STEP_I)) && (i_prod_b < 0) |-> integ_next <= integ_r);
  a_p_no_wrap :
  assert property ((i_step == comp_step_t'(COMP_STEP_P)) |-> p_next[U_W-1] == p_sum[COMP_SUM_W-1]);
  a_u_no_wrap :
  assert property ((i_step == comp_step_t'(COMP_STEP_U)) |-> u_new[U_W-1] == u_sum[U_W]);

  // Cleared and held outside CLOSED
  a_state_cleared :
  assert property (i_clear |=> (integ_r == '0) && (p1_r == '0) && (p2_r == '0) &&
      (past_sum_r == '0) && (e1_r == '0) && (e2_r == '0) && !clamp_hi_r && !clamp_lo_r);
  a_state_held :
  assert property (!i_closed_ok && !i_clear |=> $stable(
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
`endif

endmodule
