// =============================================================================
// fv_dpwm_chan.sv : DPWM phase pulse-width and overcurrent properties
// =============================================================================

module fv_dpwm_chan
  import mrm_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic    [MINT_W-1:0] i_min_on,
    input logic    [MINT_W-1:0] i_min_off,
    input logic                 i_skip_mode,
    input logic                 i_open_skip,
    input logic                 i_rule_armed,
    input logic                 i_rail_off,
    input logic                 i_fast,
    input logic                 i_member,
    input logic                 i_start_hit,
    input logic                 i_next_load,
    input duty_t                i_next_dp,
    input duty_t                i_next_frac,
    input period_t              i_next_base,
    input logic    [MINT_W-1:0] i_next_min_on,
    input period_t              i_next_on,
    input period_t              i_next_on_carry,
    input logic                 i_next_short,
    input logic                 i_next_short_carry,
    input logic                 i_drive_ok,
    input logic                 i_truncate,
    input logic                 i_oc_hold,
    input logic                 i_force_low,
    input logic                 i_zc
);

  localparam int RUN_W = MINT_W + 1;
  localparam int ELAPSED_W = PERIOD_W + 1;

  pwm_e pwm;
  logic period_start;
  logic truncated;
  logic output_skip;
  logic dcm;

  mrm_dpwm_chan u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_min_on          (i_min_on),
      .i_min_off         (i_min_off),
      .i_skip_mode       (i_skip_mode),
      .i_open_skip       (i_open_skip),
      .i_rule_armed      (i_rule_armed),
      .i_rail_off        (i_rail_off),
      .i_fast            (i_fast),
      .i_member          (i_member),
      .i_start_hit       (i_start_hit),
      .i_next_load       (i_next_load),
      .i_next_dp         (i_next_dp),
      .i_next_frac       (i_next_frac),
      .i_next_base       (i_next_base),
      .i_next_min_on     (i_next_min_on),
      .i_next_on         (i_next_on),
      .i_next_on_carry   (i_next_on_carry),
      .i_next_short      (i_next_short),
      .i_next_short_carry(i_next_short_carry),
      .i_drive_ok        (i_drive_ok),
      .i_truncate        (i_truncate),
      .i_oc_hold         (i_oc_hold),
      .i_force_low       (i_force_low),
      .i_zc              (i_zc),
      .o_pwm             (pwm),
      .o_period_start    (period_start),
      .o_truncated       (truncated),
      .o_output_skip     (output_skip),
      .o_dcm             (dcm)
  );

  // ---------------------------------------------------------------------------
  // Run lengths and overcurrent periods
  // ---------------------------------------------------------------------------
  // Both runs count the cycles before the present one. A reset leaves no
  // earlier pulse behind, so the off run restarts at its ceiling.
  logic [RUN_W-1:0] high_run_r;
  logic [RUN_W-1:0] off_run_r;
  logic             withdrawn_r;
  logic             truncate_r;
  logic             oc_hold_r;
  logic             oc_period_r;
  logic             is_high;
  logic             rise;
  logic             fall;
  logic             oc_end;

  assign is_high = (pwm == PWM_HIGH);
  assign rise    = is_high && (high_run_r == '0);
  assign fall    = !is_high && (high_run_r != '0);
  assign oc_end  = fall && truncate_r && (high_run_r >= RUN_W'(i_min_on));

  always_ff @(posedge i_clk) begin
    withdrawn_r <= !i_rst_n || !i_drive_ok;
    truncate_r  <= i_truncate;
    oc_hold_r   <= i_oc_hold;
    if (!i_rst_n) begin
      high_run_r  <= '0;
      off_run_r   <= '1;
      oc_period_r <= 1'b0;
    end else begin
      high_run_r <= !is_high ? '0 : (high_run_r == '1) ? high_run_r : high_run_r + 1'b1;
      off_run_r  <= is_high ? '0 : (off_run_r == '1) ? off_run_r : off_run_r + 1'b1;
      if (period_start) begin
        oc_period_r <= oc_hold_r;
      end else if (oc_end) begin
        oc_period_r <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic min_on_ok;
  logic min_off_ok;
  logic oc_ok;

  assign min_on_ok  = !fall || (high_run_r >= RUN_W'(i_min_on)) || withdrawn_r;
  assign min_off_ok = !rise || (off_run_r >= RUN_W'(i_min_off));
  assign oc_ok      = !rise || (!oc_hold_r && (period_start || !oc_period_r));

  // The run counters and the overcurrent flag of the phase trail the ones
  // kept here by a fixed step, a flagged period never starts a pulse of its
  // own, and a pulse that ended early is never resumed.
  logic              oc_seen_r;
  logic [MINT_W-1:0] high_expect;
  logic [MINT_W-1:0] low_expect;
  logic              helper_ok;

  always_ff @(posedge i_clk) begin
    oc_seen_r <= i_rst_n && u_dut.oc_period_r;
  end

  function automatic logic [MINT_W-1:0] count_of(input logic [RUN_W-1:0] run);
    return (run >= RUN_W'((1 << MINT_W) - 1)) ? '1 : MINT_W'(run + 1'b1);
  endfunction

  assign high_expect = is_high ? count_of(high_run_r) : '0;
  assign low_expect = is_high ? '0 : count_of(off_run_r);
  assign helper_ok   = (oc_period_r == oc_seen_r) &&
                       (!u_dut.oc_period_r || u_dut.pulse_over_r || u_dut.on_count_r == '0) &&
                       (is_high || u_dut.pulse_over_r ||
                        ELAPSED_W'(u_dut.on_count_r) <= u_dut.elapsed_r) &&
                       (u_dut.high_count_r == high_expect) && (u_dut.low_count_r == low_expect);

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // Limits are register values, steady while the phase runs
  always_ff @(posedge i_clk) begin
    if (!init_r) begin
      assume (i_min_on == $past(i_min_on) && i_min_off == $past(i_min_off));
    end
  end

  a_min_on :
  assert property (@(posedge i_clk) init_r || min_on_ok);
  a_min_off :
  assert property (@(posedge i_clk) init_r || min_off_ok);
  a_oc_period :
  assert property (@(posedge i_clk) init_r || oc_ok);
  a_helper :
  assert property (@(posedge i_clk) init_r || helper_ok);
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  int unsigned fails[4];
  int unsigned hits [4];

  // Run lengths count the cycles before the edge
  a_min_on :
  assert property ($fell(is_high) |-> high_run_r >= RUN_W'(i_min_on) || withdrawn_r)
  else fails[0]++;
  a_min_off :
  assert property ($rose(is_high) |-> off_run_r >= RUN_W'(i_min_off))
  else fails[1]++;
  a_oc_hold :
  assert property (i_oc_hold && !is_high |=> !is_high)
  else fails[2]++;
  a_oc_period :
  assert property (oc_end |-> !is_high until period_start)
  else fails[2]++;
  a_oc_skip :
  assert property (period_start && $past(i_oc_hold) |=> !is_high until period_start)
  else fails[2]++;
  a_helper :
  assert property (helper_ok)
  else fails[3]++;

  // Attempts of each property, for the summary of the run
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      hits[0] += 32'(fall);
      hits[1] += 32'(rise && off_run_r != '1);
      hits[2] += 32'(oc_end);
      hits[3] += 32'(oc_seen_r);
    end
  end
`endif

endmodule
