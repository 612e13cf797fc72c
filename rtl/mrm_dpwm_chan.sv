// =============================================================================
// mrm_dpwm_chan.sv : one DPWM phase with dither and limits
// =============================================================================

module mrm_dpwm_chan
  import mrm_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // Limits and modes
    input  logic    [MINT_W-1:0] i_min_on,
    input  logic    [MINT_W-1:0] i_min_off,
    input  logic                 i_skip_mode,
    input  logic                 i_open_skip,
    input  logic                 i_rule_armed,
    input  logic                 i_rail_off,
    input  logic                 i_fast,
    // Master period
    input  logic                 i_member,
    input  logic                 i_start_hit,
    // Next on-count from the shared multiplier
    input  logic                 i_next_load,
    input  duty_t                i_next_dp,
    input  duty_t                i_next_frac,
    input  period_t              i_next_base,
    input  logic    [MINT_W-1:0] i_next_min_on,
    input  period_t              i_next_on,
    input  period_t              i_next_on_carry,
    input  logic                 i_next_short,
    input  logic                 i_next_short_carry,
    // Protection and sense
    input  logic                 i_drive_ok,
    input  logic                 i_truncate,
    input  logic                 i_oc_hold,
    input  logic                 i_force_low,
    input  logic                 i_zc,
    // Outputs
    output pwm_e                 o_pwm,
    output logic                 o_period_start,
    output logic                 o_truncated,
    output logic                 o_output_skip,
    output logic                 o_dcm,
    output duty_t                o_dp
);

  localparam int ELAPSED_W = PERIOD_W + 1;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  pwm_e                    pwm_r;
  pwm_e                    pwm_nxt;
  logic    [   MINT_W-1:0] high_count_r;
  logic    [   MINT_W-1:0] high_count_nxt;
  logic    [   MINT_W-1:0] low_count_r;
  logic    [   MINT_W-1:0] low_count_nxt;
  logic    [ELAPSED_W-1:0] elapsed_r;
  logic    [ELAPSED_W-1:0] elapsed_nxt;
  period_t                 on_count_r;
  period_t                 on_count_nxt;
  duty_t                   dp_r;
  duty_t                   dp_nxt;
  duty_t                   dither_acc_r;
  duty_t                   dither_acc_nxt;
  logic                    skip_r;
  logic                    skip_nxt;
  logic                    active_r;
  logic                    active_nxt;
  logic                    pulse_over_r;
  logic                    pulse_over_nxt;
  logic                    oc_period_r;
  logic                    oc_period_nxt;
  logic                    zc_wait_r;
  logic                    zc_wait_nxt;
  logic                    start_r;
  logic                    truncated_r;
  logic                    truncated_nxt;
  logic    [   MINT_W-1:0] short_carry_r;
  logic    [   MINT_W-1:0] short_carry_nxt;
  logic                    output_skip_r;
  logic                    dcm_r;
  logic                    dcm_nxt;
  logic                    carried_r;
  logic                    carried_nxt;
  logic                    skip_mode_r;

  duty_t                   next_dp_r;
  duty_t                   next_frac_r;
  period_t                 next_base_r;
  logic    [   MINT_W-1:0] next_min_on_r;
  period_t                 next_on_r;
  period_t                 next_on_carry_r;
  logic                    next_short_r;
  logic                    next_short_carry_r;

  // ---------------------------------------------------------------------------
  // Period start
  // ---------------------------------------------------------------------------
  logic                    is_high;
  logic                    off_done;
  logic                    spacing_done;
  logic                    start_go;

  assign is_high = (pwm_r == PWM_HIGH);
  assign off_done = !is_high && (low_count_r >= i_min_off);
  assign spacing_done = ((ELAPSED_W + 1)'(elapsed_r) + 1'b1) >=
                        ((ELAPSED_W + 1)'(on_count_r) + (ELAPSED_W + 1)'(i_min_off));
  assign start_go = i_start_hit && i_drive_ok && off_done && spacing_done;

  // ---------------------------------------------------------------------------
  // On-count with first-order dither
  // ---------------------------------------------------------------------------
  logic                 carry;
  duty_t                acc_sum;
  period_t              on_pick;
  logic                 short_pick;
  logic                 is_tri;
  logic                 rule_skip;
  logic    [MINT_W-1:0] short_on;
  logic    [  MINT_W:0] short_sum;
  logic                 short_fire;
  logic                 skip_pick;
  logic    [MINT_W-1:0] carry_pick;
  logic                 carry_clear;

  assign {carry, acc_sum} = {1'b0, dither_acc_r} + {1'b0, next_frac_r};
  assign on_pick          = carry ? next_on_carry_r : next_on_r;
  assign short_pick       = carry ? next_short_carry_r : next_short_r;

  // ---------------------------------------------------------------------------
  // Light-load pulses
  // ---------------------------------------------------------------------------
  // A short on-count is below MIN_ON, which is at most 255, so its low bits
  // are the whole count.
  assign is_tri           = (pwm_r == PWM_TRI);
  assign rule_skip        = i_rule_armed && is_tri;
  assign short_on         = MINT_W'(next_base_r + period_t'(carry));
  assign short_sum        = {1'b0, short_carry_r} + {1'b0, short_on};
  assign short_fire       = short_sum >= {1'b0, next_min_on_r};

  // Order within one period start
  always_comb begin
    skip_pick  = 1'b0;
    carry_pick = short_carry_r;
    if (i_oc_hold || i_open_skip) begin
      skip_pick = 1'b1;
    end else if (rule_skip) begin
      skip_pick  = 1'b1;
      carry_pick = '0;
    end else if (short_pick && short_fire) begin
      carry_pick = MINT_W'(short_sum - {1'b0, next_min_on_r});
    end else if (short_pick) begin
      skip_pick  = 1'b1;
      carry_pick = MINT_W'(short_sum);
    end
  end

  // Emulation release, rail off or leaving the set
  assign carry_clear = (skip_mode_r && !i_skip_mode) || i_rail_off || !i_member;

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  logic normal_high;
  logic fast_take;
  logic truncate_now;
  logic truncate_event;
  logic want_high;
  pwm_e off_level;

  always_comb begin
    elapsed_nxt     = (elapsed_r == '1) ? elapsed_r : elapsed_r + 1'b1;
    on_count_nxt    = on_count_r;
    dp_nxt          = dp_r;
    dither_acc_nxt  = i_member ? dither_acc_r : '0;
    short_carry_nxt = short_carry_r;
    dcm_nxt         = dcm_r;
    carried_nxt     = carried_r;
    skip_nxt        = skip_r;
    pulse_over_nxt  = pulse_over_r;
    oc_period_nxt   = oc_period_r;
    // A zero cross counts from the first cycle after a pulse, inside MIN_OFF too
    zc_wait_nxt     = is_high || (zc_wait_r && !i_zc);

    // Period bookkeeping
    if (start_go) begin
      elapsed_nxt     = '0;
      on_count_nxt    = skip_pick ? '0 : on_pick;
      dp_nxt          = next_dp_r;
      dither_acc_nxt  = acc_sum;
      skip_nxt        = skip_pick;
      pulse_over_nxt  = 1'b0;
      oc_period_nxt   = i_oc_hold;
      zc_wait_nxt     = 1'b0;
      short_carry_nxt = carry_pick;
      dcm_nxt         = is_tri;
      carried_nxt     = short_pick && !skip_pick;
    end
    if (carry_clear) begin
      short_carry_nxt = '0;
    end
    if (!i_member) begin
      dcm_nxt = 1'b0;
    end

    // After a withdrawn drive the phase stays TRI until it starts or is driven
    active_nxt     = i_drive_ok && (active_r || start_go || is_high);

    normal_high    = !pulse_over_nxt && ({1'b0, on_count_nxt} > elapsed_nxt);
    fast_take      = i_fast && i_member && !i_oc_hold && !i_truncate && !oc_period_nxt;
    truncate_now   = is_high && i_truncate;
    truncate_event = truncate_now && (high_count_r >= i_min_on);
    want_high      = !truncate_now && (fast_take || normal_high);

    // Level when not high
    if (!active_nxt) begin
      off_level = PWM_TRI;
    end else if (is_high || (low_count_r < i_min_off)) begin
      off_level = PWM_LOW;
    end else if (!i_member) begin
      off_level = PWM_TRI;
    end else if (i_skip_mode && !zc_wait_nxt) begin
      off_level = PWM_TRI;
    end else begin
      off_level = PWM_LOW;
    end

    // Output by priority
    if (i_force_low) begin
      pwm_nxt        = (is_high && (high_count_r < i_min_on)) ? PWM_HIGH : PWM_LOW;
      pulse_over_nxt = 1'b1;
    end else if (!i_drive_ok) begin
      pwm_nxt        = PWM_TRI;
      pulse_over_nxt = 1'b1;
    end else if (is_high) begin
      pwm_nxt = (want_high || (high_count_r < i_min_on)) ? PWM_HIGH : off_level;
    end else begin
      pwm_nxt = (want_high && (low_count_r >= i_min_off)) ? PWM_HIGH : off_level;
    end

    // A fast-path pulse or a truncation uses up the period
    if (!i_force_low && i_drive_ok && fast_take && (pwm_nxt == PWM_HIGH)) begin
      pulse_over_nxt = 1'b1;
    end
    truncated_nxt = (start_go && i_oc_hold) || (truncate_event && !oc_period_r);
    if (truncate_event) begin
      pulse_over_nxt = 1'b1;
      oc_period_nxt  = 1'b1;
    end

    // Run lengths
    if (pwm_nxt == PWM_HIGH) begin
      high_count_nxt = !is_high ? MINT_W'(1) : (high_count_r == '1) ? high_count_r : high_count_r + 1'b1;
      low_count_nxt = '0;
    end else begin
      high_count_nxt = '0;
      low_count_nxt = is_high ? MINT_W'(1) : (low_count_r == '1) ? low_count_r : low_count_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pwm_r              <= PWM_TRI;
      high_count_r       <= '0;
      low_count_r        <= '1;
      elapsed_r          <= '1;
      on_count_r         <= '0;
      dp_r               <= '0;
      dither_acc_r       <= '0;
      skip_r             <= 1'b0;
      active_r           <= 1'b0;
      pulse_over_r       <= 1'b1;
      oc_period_r        <= 1'b0;
      zc_wait_r          <= 1'b0;
      start_r            <= 1'b0;
      truncated_r        <= 1'b0;
      short_carry_r      <= '0;
      output_skip_r      <= 1'b0;
      dcm_r              <= 1'b0;
      carried_r          <= 1'b0;
      skip_mode_r        <= 1'b0;
      next_dp_r          <= '0;
      next_frac_r        <= '0;
      next_base_r        <= '0;
      next_min_on_r      <= '0;
      next_on_r          <= '0;
      next_on_carry_r    <= '0;
      next_short_r       <= 1'b0;
      next_short_carry_r <= 1'b0;
    end else begin
      pwm_r         <= pwm_nxt;
      high_count_r  <= high_count_nxt;
      low_count_r   <= low_count_nxt;
      elapsed_r     <= elapsed_nxt;
      on_count_r    <= on_count_nxt;
      dp_r          <= dp_nxt;
      dither_acc_r  <= dither_acc_nxt;
      skip_r        <= skip_nxt;
      active_r      <= active_nxt;
      pulse_over_r  <= pulse_over_nxt;
      oc_period_r   <= oc_period_nxt;
      zc_wait_r     <= zc_wait_nxt;
      start_r       <= start_go;
      truncated_r   <= truncated_nxt;
      short_carry_r <= short_carry_nxt;
      output_skip_r <= start_go && !i_oc_hold && !i_open_skip && rule_skip;
      dcm_r         <= dcm_nxt;
      carried_r     <= carried_nxt;
      skip_mode_r   <= i_skip_mode;
      if (i_next_load) begin
        next_dp_r          <= i_next_dp;
        next_frac_r        <= i_next_frac;
        next_base_r        <= i_next_base;
        next_min_on_r      <= i_next_min_on;
        next_on_r          <= i_next_on;
        next_on_carry_r    <= i_next_on_carry;
        next_short_r       <= i_next_short;
        next_short_carry_r <= i_next_short_carry;
      end
    end
  end

  assign o_pwm          = pwm_r;
  assign o_period_start = start_r;
  assign o_truncated    = truncated_r;
  assign o_output_skip  = output_skip_r;
  assign o_dcm          = dcm_r;
  assign o_dp           = dp_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_pwm_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (pwm_r == PWM_TRI) || (pwm_r == PWM_LOW) || (pwm_r == PWM_HIGH));

  a_min_on :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      is_high && (high_count_r < i_min_on) && (i_drive_ok || i_force_low) |=> (pwm_r == PWM_HIGH));

  a_min_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !is_high && (low_count_r < i_min_off) |=> (pwm_r != PWM_HIGH));

  a_rise_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !is_high && (!i_drive_ok || i_force_low) |=> (pwm_r != PWM_HIGH));

  a_drive_withdrawn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_drive_ok && !i_force_low |=> (pwm_r == PWM_TRI));

  a_force_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_force_low && !(is_high && (high_count_r < i_min_on)) |=> (pwm_r == PWM_LOW));

  a_truncate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) truncate_event |=> (pwm_r != PWM_HIGH));

  a_no_high_after_oc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !is_high && oc_period_r && !start_go |=> (pwm_r != PWM_HIGH));

  // Short-pulse carry
  a_carry_pulse_min :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start_go && short_pick && !skip_pick |-> (on_pick <= period_t'(next_min_on_r)));

  a_carry_pulse_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      is_high && carried_r && !i_fast && (high_count_r >= i_min_on) &&
      ({1'b0, elapsed_r} + 1'b1 >= (ELAPSED_W + 1)'(on_count_r)) |=> !is_high);

  a_carry_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) carry_clear |=> (short_carry_r == '0));

  a_carry_rule_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start_go && !i_oc_hold && !i_open_skip && rule_skip |=> (short_carry_r == '0));

  a_carry_below_min :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start_go && short_pick && skip_pick && !i_oc_hold && !i_open_skip && !rule_skip &&
      !carry_clear |=> (short_carry_r < $past(
      next_min_on_r
  )));

  a_carry_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) short_carry_r != '1);

  a_carry_off_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !start_go && !carry_clear |=> $stable(
      short_carry_r
  ));

  // Output rule
  a_rule_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_output_skip |-> o_period_start);

  a_rule_needs_tri :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start_go && !i_oc_hold && !i_open_skip && i_rule_armed && !is_tri |=> !o_output_skip);

  a_dcm_member :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_member |=> !dcm_r);
`endif

endmodule
