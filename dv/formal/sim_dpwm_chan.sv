// =============================================================================
// sim_dpwm_chan.sv : DPWM phase properties under random stimulus
// =============================================================================

module sim_dpwm_chan;
  import mrm_pkg::*;

  localparam int CYCLES = 400_000;
  localparam int NPROP = 4;
  localparam int NSET = 2;
  localparam string PROP_NAME[NPROP] = '{"a_min_on", "a_min_off", "a_oc_period", "a_helper"};
  localparam string SET_NAME[NSET] = '{"small", "reset"};

  logic                 clk;
  logic                 rst_n;
  logic                 skip_mode;
  logic                 open_skip;
  logic                 rule_armed;
  logic                 rail_off;
  logic                 fast;
  logic                 member;
  logic                 start_hit;
  logic                 next_load;
  duty_t                next_dp;
  duty_t                next_frac;
  period_t              next_on;
  period_t              next_on_carry;
  logic                 drive_ok;
  logic                 truncate;
  logic                 oc_hold;
  logic                 force_low;
  logic                 zc;
  logic    [MINT_W-1:0] min_on        [NSET];
  logic    [MINT_W-1:0] min_off       [NSET];

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // Small limits, and the reset values of MIN_TIME
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < NSET; s++) begin : g_set
    fv_dpwm_chan u_fv (
        .i_clk             (clk),
        .i_rst_n           (rst_n),
        .i_min_on          (min_on[s]),
        .i_min_off         (min_off[s]),
        .i_skip_mode       (skip_mode),
        .i_open_skip       (open_skip),
        .i_rule_armed      (rule_armed),
        .i_rail_off        (rail_off),
        .i_fast            (fast),
        .i_member          (member),
        .i_start_hit       (start_hit),
        .i_next_load       (next_load),
        .i_next_dp         (next_dp),
        .i_next_frac       (next_frac),
        .i_next_base       (next_on),
        .i_next_min_on     (min_on[s]),
        .i_next_on         (next_on),
        .i_next_on_carry   (next_on_carry),
        .i_next_short      (next_on < period_t'(min_on[s])),
        .i_next_short_carry(next_on_carry < period_t'(min_on[s])),
        .i_drive_ok        (drive_ok),
        .i_truncate        (truncate),
        .i_oc_hold         (oc_hold),
        .i_force_low       (force_low),
        .i_zc              (zc)
    );
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Each control line keeps its level for a while and flips with a small
  // chance, so that truncation, the fast path and lost drive overlap pulses.
  function automatic logic flip(input logic level, input int chance);
    return (($urandom % chance) == 0) ? !level : level;
  endfunction

  initial begin
    int period;
    int count;

    rst_n = 1'b0;
    min_on[0] = MINT_W'(1 + $urandom % 3);
    min_off[0] = MINT_W'(1 + $urandom % 3);
    min_on[1] = 8'd11;
    min_off[1] = 8'd18;
    {skip_mode, open_skip, rule_armed, rail_off, fast, start_hit, next_load, truncate, oc_hold,
     force_low, zc} = '0;
    member = 1'b1;
    drive_ok = 1'b1;
    next_dp = '0;
    next_frac = '0;
    next_on = '0;
    next_on_carry = '0;
    period = 24;
    count = 0;
    repeat (3) @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      rst_n     = ($urandom % 5000) != 0;
      count     = (count + 1 >= period) ? 0 : count + 1;
      start_hit = (count == 0) || (($urandom % 64) == 0);
      if (count == 0 && ($urandom % 16) == 0) begin
        period = 8 + $urandom % 56;
      end
      next_load = (count == period / 2);
      if (next_load) begin
        next_on       = period_t'($urandom % (period + 1));
        next_on_carry = next_on + 1'b1;
        next_dp       = duty_t'($urandom);
        next_frac     = duty_t'($urandom);
      end
      skip_mode  = flip(skip_mode, 400);
      open_skip  = flip(open_skip, open_skip ? 20 : 2000);
      rule_armed = flip(rule_armed, rule_armed ? 20 : 1000);
      rail_off   = flip(rail_off, rail_off ? 50 : 5000);
      fast       = flip(fast, fast ? 30 : 300);
      member     = flip(member, member ? 3000 : 100);
      drive_ok   = flip(drive_ok, drive_ok ? 1500 : 10);
      truncate   = flip(truncate, truncate ? 8 : 150);
      oc_hold    = flip(oc_hold, oc_hold ? 20 : 400);
      force_low  = flip(force_low, force_low ? 20 : 1500);
      zc         = ($urandom % 12) == 0;
      @(negedge clk);
    end
    rst_n = 1'b1;
    repeat (20) @(negedge clk);
    report();
  end

  // ---------------------------------------------------------------------------
  // Summary
  // ---------------------------------------------------------------------------
  task automatic report();
    int unsigned fails  [NSET][NPROP];
    int unsigned hits   [NSET][NPROP];
    int          passed;
    int          failed;

    for (int k = 0; k < NPROP; k++) begin
      fails[0][k] = g_set[0].u_fv.fails[k];
      hits[0][k]  = g_set[0].u_fv.hits[k];
      fails[1][k] = g_set[1].u_fv.fails[k];
      hits[1][k]  = g_set[1].u_fv.hits[k];
    end

    passed = 0;
    failed = 0;
    for (int s = 0; s < NSET; s++) begin
      for (int k = 0; k < NPROP; k++) begin
        if (fails[s][k] == 0 && hits[s][k] != 0) begin
          passed++;
          $display("PASS %s %s %0d attempts", SET_NAME[s], PROP_NAME[k], hits[s][k]);
        end else begin
          failed++;
          $display("FAIL %s %s %0d attempts, %0d failures", SET_NAME[s], PROP_NAME[k], hits[s][k],
                   fails[s][k]);
        end
      end
    end

    if (failed != 0) begin
      $fatal(1, "%0d passed, %0d failed", passed, failed);
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish(0);
  endtask

endmodule
