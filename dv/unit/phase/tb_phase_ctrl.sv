// =============================================================================
// tb_phase_ctrl.sv : directed testbench of the phase state machines
// =============================================================================

`timescale 1ns / 1ps

module tb_phase_ctrl;
  import mrm_pkg::*;
  import mrm_reg_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings used by every test
  // ---------------------------------------------------------------------------
  localparam int WAKE_TIMEOUT = 500;
  localparam int WAKE_DEFAULT = 1234;
  localparam int OFF_MIN = 60;
  localparam int STUCK_TIMEOUT = 300;
  localparam int DWELL = 400;
  localparam int HYST = 50;
  localparam int START_PERIOD = 40;
  localparam int EST_SPACING = 50;
  localparam logic [15:0] BANK_MAP = 16'hE4E4;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                       clk;
  logic                                       rst_n;
  cfg_t                                       cfg;
  logic        [     NPH-1:0]                 usable;
  logic        [     NPH-1:0]                 ready;
  logic                                       rail_run;
  logic        [     NPH-1:0]                 force_low;
  loop_state_e                                loop_state;
  logic                                       fast;
  logic                                       itot_valid;
  itot_t                                      itot;
  logic        [     NPH-1:0]                 period_start;
  logic        [     NPH-1:0]                 prearm;
  logic        [     NPH-1:0]                 hold;

  logic        [     NPH-1:0]                 phase_en;
  logic        [     NPH-1:0]                 switching;
  logic        [     NPH-1:0][  PH_IDX_W-1:0] slot;
  logic        [PH_CNT_W-1:0]                 n_switching;
  logic        [PH_CNT_W-1:0]                 n_target;
  trim_t       [     NPH-1:0]                 trim;
  logic        [    N8_W-1:0]                 n8;
  logic                                       phases_ready;
  bank_t                                      bank;
  logic                                       bank_change;
  logic        [     NPH-1:0][WAKE_LAT_W-1:0] rank_wake_lat;
  logic        [     NPH-1:0]                 rank_on_full;
  logic        [PH_CNT_W-1:0]                 usable_count;
  logic        [     NPH-1:0]                 evt_wake_timeout;
  logic        [     NPH-1:0]                 evt_ready_stuck;
  logic        [     NPH-1:0]                 evt_ready_lost;
  logic        [     NPH-1:0][           2:0] phase_state;
  logic        [     NPH-1:0][  WEIGHT_W-1:0] weight;
  logic        [     NPH-1:0][WAKE_LAT_W-1:0] wake_lat;
  itot_t                                      est;

  mrm_phase_mgr dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_usable          (usable),
      .i_ready_sync      (ready),
      .i_rail_run        (rail_run),
      .i_force_low       (force_low),
      .i_truncated       ('0),
      .i_loop_state      (loop_state),
      .i_fast            (fast),
      .i_itot_valid      (itot_valid),
      .i_itot            (itot),
      .i_avg             ('0),
      .i_share_valid     (1'b0),
      .i_share           ('0),
      .i_period_start    (period_start),
      .i_prearm          (prearm),
      .i_hold            (hold),
      .o_phase_en        (phase_en),
      .o_switching       (switching),
      .o_slot            (slot),
      .o_n_switching     (n_switching),
      .o_n_target        (n_target),
      .o_trim            (trim),
      .o_n8              (n8),
      .o_phases_ready    (phases_ready),
      .o_bank            (bank),
      .o_bank_change     (bank_change),
      .o_rank_wake_lat   (rank_wake_lat),
      .o_rank_on_full    (rank_on_full),
      .o_usable_count    (usable_count),
      .o_evt_wake_timeout(evt_wake_timeout),
      .o_evt_ready_stuck (evt_ready_stuck),
      .o_evt_ready_lost  (evt_ready_lost),
      .o_phase_state     (phase_state),
      .o_ramp            (),
      .o_weight          (weight),
      .o_wake_lat        (wake_lat),
      .o_est             (est)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  int passed;
  int failed;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("[%0t] %s", $time, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Power-stage ready models
  // ---------------------------------------------------------------------------
  // Ready rises wake_delay cycles after the enable and falls off_delay cycles
  // after it, so a correct wake measurement reads exactly wake_delay.
  int wake_delay [NPH];
  int off_delay  [NPH];
  bit never_ready[NPH];
  bit stuck      [NPH];
  bit kill_ready [NPH];
  bit raise_ready[NPH];
  int high_count [NPH];
  int low_count  [NPH];

  always @(posedge clk) begin
    for (int p = 0; p < NPH; p++) begin
      if (!rst_n) begin
        high_count[p] = 0;
        low_count[p]  = 0;
        ready[p] <= 1'b0;
      end else begin
        if (phase_en[p]) begin
          high_count[p]++;
          low_count[p] = 0;
          if (high_count[p] >= wake_delay[p] && !never_ready[p]) ready[p] <= 1'b1;
        end else begin
          low_count[p]++;
          high_count[p] = 0;
          if (low_count[p] >= off_delay[p] && !stuck[p]) ready[p] <= 1'b0;
        end
        if (kill_ready[p]) ready[p] <= 1'b0;
        if (raise_ready[p]) ready[p] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // READY_STUCK causes and the usable set
  // ---------------------------------------------------------------------------
  // A set in the cycle of a clear keeps the cause (Block Specification,
  // section 11.3). The model drives the usable set only while cause_model is
  // set.
  bit             cause_model;
  logic [NPH-1:0] stuck_cause;
  logic [NPH-1:0] cause_clear;

  always @(posedge clk) begin
    if (!rst_n) begin
      stuck_cause <= '0;
    end else if (cause_model) begin
      for (int p = 0; p < NPH; p++) begin
        logic cause;
        cause = (stuck_cause[p] && !cause_clear[p]) || evt_ready_stuck[p];
        stuck_cause[p] <= cause;
        usable[p]      <= !cause;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Period starts, automatic or by hand
  // ---------------------------------------------------------------------------
  bit             auto_starts;
  logic [NPH-1:0] manual_start;
  int             start_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_count = 0;
      period_start <= '0;
    end else begin
      logic [NPH-1:0] starts;
      start_count = (start_count + 1) % START_PERIOD;
      starts = manual_start;
      if (auto_starts) begin
        for (int p = 0; p < NPH; p++) begin
          if (switching[p] && start_count == (p * 5) % START_PERIOD) starts[p] = 1'b1;
        end
      end
      period_start <= starts;
    end
  end

  // ---------------------------------------------------------------------------
  // Monitors, sampled at the end of each cycle
  // ---------------------------------------------------------------------------
  int                  cycle;
  int                  rise_cycle          [NPH];
  int                  fall_cycle          [NPH];
  int                  fall_total          [NPH];
  int                  timeout_cycle       [NPH];
  int                  timeout_total       [NPH];
  int                  stuck_cycle         [NPH];
  int                  stuck_first         [NPH];
  int                  stuck_total         [NPH];
  int                  lost_total          [NPH];
  int                  ready_fall_cycle    [NPH];
  int                  bank_changes;
  int                  monitor_errors;
  int                  target_change_cycle;
  logic [     NPH-1:0] enable_prev;
  logic [     NPH-1:0] ready_prev;
  logic [PH_CNT_W-1:0] count_prev;
  logic [PH_CNT_W-1:0] target_prev;

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_prev = '0;
      ready_prev  = '0;
      count_prev  = '0;
      target_prev = '0;
    end else begin
      int expect_n8;
      int position;

      for (int p = 0; p < NPH; p++) begin
        if (phase_en[p] && !enable_prev[p]) rise_cycle[p] = cycle;
        if (!phase_en[p] && enable_prev[p]) begin
          fall_cycle[p] = cycle;
          fall_total[p]++;
        end
        if (evt_wake_timeout[p]) begin
          timeout_cycle[p] = cycle;
          timeout_total[p]++;
        end
        if (evt_ready_stuck[p]) begin
          if (stuck_total[p] == 0) stuck_first[p] = cycle;
          stuck_cycle[p] = cycle;
          stuck_total[p]++;
        end
        if (evt_ready_lost[p]) lost_total[p]++;
        if (!ready[p] && ready_prev[p]) ready_fall_cycle[p] = cycle;
      end
      enable_prev = phase_en;
      ready_prev  = ready;

      // Bank select follows the switching count
      if (n_switching != count_prev) begin
        bank_t field;
        field = BANK_MAP[2*((n_switching==0)?0 : n_switching-1)+:2];
        bank_changes++;
        if (!bank_change || bank != field) begin
          monitor_errors++;
          $error("[%0t] bank change to count %0d gave pulse %b bank %0d", $time, n_switching,
                 bank_change, bank);
        end
      end else if (bank_change) begin
        monitor_errors++;
        $error("[%0t] bank change without a count change", $time);
      end
      count_prev = n_switching;

      if (n_target != target_prev) target_change_cycle = cycle;
      target_prev = n_target;

      // Slots, counts and weights follow the switching set
      expect_n8 = 0;
      position = 0;
      for (int p = 0; p < NPH; p++) begin
        if (switching[p]) begin
          if (slot[p] != PH_IDX_W'(position)) begin
            monitor_errors++;
            $error("[%0t] phase %0d slot %0d, expected %0d", $time, p, slot[p], position);
          end
          position++;
          expect_n8 += int'(weight[p]);
        end
      end
      if (int'(n_switching) != position || int'(n8) != expect_n8) begin
        monitor_errors++;
        $error("[%0t] count %0d n8 %0d, expected %0d and %0d", $time, n_switching, n8, position,
               expect_n8);
      end
    end
    cycle++;
  end

  // ---------------------------------------------------------------------------
  // Load estimate reference
  // ---------------------------------------------------------------------------
  longint est_acc;

  task automatic est_update(input int sample);
    if (longint'(sample) > (est_acc >>> 16)) est_acc = longint'(sample) <<< 16;
    else est_acc = est_acc + (((longint'(sample) <<< 16) - est_acc) >>> int'(cfg.est_k));
    itot       = itot_t'(sample);
    itot_valid = 1'b1;
    @(negedge clk);
    itot_valid = 1'b0;
    repeat (3) @(negedge clk);
    check(longint'(est) == (est_acc >>> 16), $sformatf(
          "estimate %0d, expected %0d", est, est_acc >>> 16));
  endtask

  // Repeated updates at one sample, one per master period
  task automatic est_hold(input int sample, input int cycles);
    int start;
    start = cycle;
    while (cycle - start < cycles) begin
      itot       = itot_t'(sample);
      itot_valid = 1'b1;
      if (!(longint'(sample) > (est_acc >>> 16))) begin
        est_acc = est_acc + (((longint'(sample) <<< 16) - est_acc) >>> int'(cfg.est_k));
      end else begin
        est_acc = longint'(sample) <<< 16;
      end
      @(negedge clk);
      itot_valid = 1'b0;
      repeat (EST_SPACING - 1) @(negedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  task automatic tick(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_cycle(input int target);
    while (cycle < target) @(negedge clk);
  endtask

  function automatic phase_state_e state_of(input int p);
    return phase_state_e'(phase_state[p]);
  endfunction

  // Wait until phase p is in the state, at most limit cycles
  task automatic wait_state(input int p, input phase_state_e state, input int limit,
                            input string what);
    int waited;
    waited = 0;
    while (phase_state[p] != state && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(phase_state[p] == state, $sformatf(
          "%s: phase %0d in state %s, expected %s", what, p, state_of(p).name(), state.name()));
  endtask

  task automatic wait_target(input int value, input int limit, input string what);
    int waited;
    waited = 0;
    while (int'(n_target) != value && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(int'(n_target) == value, $sformatf("%s: target %0d, expected %0d", what, n_target, value
          ));
  endtask

  task automatic pulse_start(input int p);
    manual_start[p] = 1'b1;
    @(negedge clk);
    manual_start[p] = 1'b0;
    tick(2);
  endtask

  function automatic cfg_t default_cfg();
    cfg_t c;
    c               = '0;
    c.auto_mode     = 1'b0;
    c.n_cfg         = 4'd2;
    c.n_min         = RST_N_MIN;
    c.populated     = RST_POPULATED;
    c.bank_map      = BANK_MAP;
    c.est_k         = 5'd6;
    c.hyst          = 16'(HYST);
    c.dwell         = timer_t'(DWELL);
    c.wake_timeout  = timer_t'(WAKE_TIMEOUT);
    c.wake_default  = WAKE_LAT_W'(WAKE_DEFAULT);
    c.off_min       = timer_t'(OFF_MIN);
    c.stuck_timeout = timer_t'(STUCK_TIMEOUT);
    for (int n = 0; n < NPH - 1; n++) c.add_th[n] = 16'(100 * (n + 1));
    return c;
  endfunction

  task automatic restart(input int delay_base);
    rst_n        = 1'b0;
    cfg          = default_cfg();
    usable       = '1;
    rail_run     = 1'b0;
    force_low    = '0;
    loop_state   = LOOP_OFF;
    fast         = 1'b0;
    itot_valid   = 1'b0;
    itot         = '0;
    prearm       = '0;
    hold         = '0;
    auto_starts  = 1'b0;
    manual_start = '0;
    cause_model  = 1'b0;
    cause_clear  = '0;
    est_acc      = 0;
    for (int p = 0; p < NPH; p++) begin
      wake_delay[p]       = delay_base + 16 * p + 5;
      off_delay[p]        = 10;
      never_ready[p]      = 1'b0;
      stuck[p]            = 1'b0;
      kill_ready[p]       = 1'b0;
      raise_ready[p]      = 1'b0;
      fall_total[p]       = 0;
      timeout_total[p]    = 0;
      stuck_total[p]      = 0;
      lost_total[p]       = 0;
      rise_cycle[p]       = -1;
      fall_cycle[p]       = -1;
      stuck_first[p]      = -1;
      stuck_cycle[p]      = -1;
      ready_fall_cycle[p] = -1;
    end
    tick(3);
    rst_n = 1'b1;
    tick(2);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  // Reset state, wake measurement, direct ON while the loop is open
  task automatic test_wake();
    restart(30);
    check(phase_en == '0 && switching == '0, "enables or switching set after reset");
    for (int p = 0; p < NPH; p++) begin
      check(wake_lat[p] == WAKE_LAT_W'(WAKE_DEFAULT), "wake latency is not the default");
    end
    check(usable_count == 4'd8 && n_target == 4'd2, "usable count or target after reset");
    tick(20);
    check(phase_en == '0, "phase woke while the rail is stopped");

    rail_run = 1'b1;
    tick(3);
    check(phase_en == 8'b0000_0011, $sformatf("enables %b, expected ranks 0 and 1", phase_en));
    check(state_of(0) == PH_WAKING && state_of(1) == PH_WAKING, "ranks 0 and 1 not WAKING");
    check(!phases_ready, "phases ready while waking");
    wait_state(0, PH_ON, 200, "wake");
    check(weight[0] == 4'd8, "direct wake is not at full weight");
    check(wake_lat[0] == WAKE_LAT_W'(wake_delay[0]), $sformatf(
          "phase 0 wake latency %0d, expected %0d", wake_lat[0], wake_delay[0]));
    check(wake_lat[1] == WAKE_LAT_W'(WAKE_DEFAULT), "phase 1 latency changed before its edge");
    wait_state(1, PH_ON, 200, "wake");
    check(wake_lat[1] == WAKE_LAT_W'(wake_delay[1]), $sformatf(
          "phase 1 wake latency %0d, expected %0d", wake_lat[1], wake_delay[1]));
    tick(3);
    check(phases_ready, "phases not ready with both ranks ON");
    check(switching == 8'b0000_0011 && n_switching == 4'd2 && n8 == 7'd16,
          "switching set, count or n8 after wake");
    check(slot[0] == 3'd0 && slot[1] == 3'd1, "slots after wake");
    check(bank == 2'd1, "bank for two phases");
    check(
        rank_wake_lat[0] == WAKE_LAT_W'(wake_delay[0]) &&
          rank_wake_lat[1] == WAKE_LAT_W'(wake_delay[1]) &&
          rank_wake_lat[2] == WAKE_LAT_W'(WAKE_DEFAULT),
        "per-rank wake latencies");
    check(rank_on_full == 8'b0000_0011, "per-rank ON flags");
    check(lost_total[0] == 0 && timeout_total[0] == 0, "reports during a clean wake");
  endtask

  // Ramp in, ramp out, reversal and re-add right after the enable falls
  task automatic test_ramps();
    int fall;
    int rise;
    restart(30);
    rail_run = 1'b1;
    wait_state(1, PH_ON, 300, "ramp setup");

    // Ramp in over own period starts
    loop_state = LOOP_CLOSED;
    cfg.n_cfg  = 4'd3;
    wait_state(2, PH_RAMP_IN, 300, "ramp in");
    check(weight[2] == 4'd1, "ramp in does not start at weight 1");
    check(!phases_ready, "phases ready during ramp in");
    pulse_start(0);
    pulse_start(1);
    check(weight[2] == 4'd1, "weight moved on another phase's period start");
    for (int w = 2; w <= 8; w++) begin
      pulse_start(2);
      check(weight[2] == WEIGHT_W'(w), $sformatf("ramp in weight %0d, expected %0d", weight[2], w));
      check(int'(n8) == 16 + w, "n8 during ramp in");
    end
    check(state_of(2) == PH_ON, "not ON after seven period starts at weight 8");
    tick(3);
    check(phases_ready && n_switching == 4'd3 && bank == 2'd2, "ready, count or bank after ramp");

    // Ramp out, reversed at weight 5 without dropping the enable
    cfg.n_cfg = 4'd2;
    wait_state(2, PH_RAMP_OUT, 10, "ramp out");
    check(weight[2] == 4'd8 && phase_en[2], "ramp out start");
    for (int w = 7; w >= 5; w--) begin
      pulse_start(2);
      check(weight[2] == WEIGHT_W'(w), $sformatf("ramp out weight %0d, expected %0d", weight[2], w
            ));
    end
    cfg.n_cfg = 4'd3;
    wait_state(2, PH_RAMP_IN, 10, "reversal");
    check(weight[2] == 4'd5, "reversal did not keep the weight");
    for (int w = 6; w <= 8; w++) pulse_start(2);
    check(state_of(2) == PH_ON && fall_total[2] == 0, "reversal dropped the enable");

    // Reversal at full weight returns to ON
    cfg.n_cfg = 4'd2;
    tick(3);
    check(state_of(2) == PH_RAMP_OUT, "no ramp out");
    cfg.n_cfg = 4'd3;
    tick(3);
    check(state_of(2) == PH_ON && weight[2] == 4'd8, "reversal at full weight");

    // Full ramp out: the enable falls at weight 0
    cfg.n_cfg = 4'd2;
    tick(3);
    for (int w = 7; w >= 1; w--) pulse_start(2);
    check(phase_en[2] && weight[2] == 4'd1, "enable fell before weight 0");
    manual_start[2] = 1'b1;
    @(negedge clk);
    manual_start[2] = 1'b0;
    @(negedge clk);
    tick(1);
    check(phase_en[2] && state_of(2) == PH_RAMP_OUT && weight[2] == 4'd0,
          "enable fell at weight 0 before the last pulse could end");
    check(!switching[2], "phase still switching at weight 0");
    fall = cycle;
    wait_state(2, PH_OFF_WAIT, int'(cfg.period) + 10, "end of the last period");
    check(!phase_en[2] && cycle - fall >= int'(cfg.period) - 2, $sformatf(
          "enable fell %0d cycles after weight 0, period %0d", cycle - fall, cfg.period));

    // Re-add at once while ready is still high from the last wake
    off_delay[2]  = 150;
    wake_delay[2] = 77;
    cfg.n_cfg     = 4'd3;
    tick(1);
    fall = fall_cycle[2];
    wait_state(2, PH_WAKING, 400, "re-add");
    tick(1);
    rise = rise_cycle[2];
    check(rise - fall >= off_delay[2] && rise - fall >= OFF_MIN, $sformatf(
          "re-add after %0d cycles, before ready fell (%0d)", rise - fall, off_delay[2]));
    check(rise - fall <= off_delay[2] + 4, $sformatf("re-add late, %0d cycles", rise - fall));
    wait_state(2, PH_RAMP_IN, 200, "re-add wake");
    check(wake_lat[2] == WAKE_LAT_W'(77), $sformatf(
          "re-add wake latency %0d, expected 77", wake_lat[2]));

    // Ready falls fast, so OFF_MIN sets the re-add time
    for (int w = 2; w <= 8; w++) pulse_start(2);
    cfg.n_cfg = 4'd2;
    tick(3);
    off_delay[2] = 3;
    for (int w = 7; w >= 0; w--) pulse_start(2);
    wait_state(2, PH_OFF_WAIT, int'(cfg.period) + 10, "end of the last period");
    tick(1);
    fall = fall_cycle[2];
    cfg.n_cfg = 4'd3;
    wait_state(2, PH_WAKING, 400, "re-add after OFF_MIN");
    tick(1);
    rise = rise_cycle[2];
    check(rise - fall >= OFF_MIN && rise - fall <= OFF_MIN + 3, $sformatf(
          "re-add %0d cycles after the fall, OFF_MIN is %0d", rise - fall, OFF_MIN));
    check(lost_total[2] == 0 && stuck_total[2] == 0, "false reports on ramps");
  endtask

  // Wake timeout at the limit, edge one tick before the limit accepted
  task automatic test_wake_timeout();
    int start;
    restart(30);
    rail_run       = 1'b1;
    cfg.n_cfg      = 4'd1;
    never_ready[0] = 1'b1;
    wait_state(0, PH_WAKING, 10, "timeout setup");
    tick(1);
    start = rise_cycle[0];
    tick(WAKE_TIMEOUT - 10);
    check(timeout_total[0] == 0, "wake timeout reported early");
    tick(20);
    check(timeout_total[0] == 1, $sformatf("%0d wake timeouts, expected 1", timeout_total[0]));
    check(timeout_cycle[0] - start >= WAKE_TIMEOUT && timeout_cycle[0] - start <= WAKE_TIMEOUT + 2,
          $sformatf("wake timeout after %0d ticks", timeout_cycle[0] - start));

    // A late edge is not taken and the phase waits for protection
    never_ready[0] = 1'b0;
    tick(10);
    check(state_of(0) == PH_WAKING && wake_lat[0] == WAKE_LAT_W'(WAKE_DEFAULT),
          "edge taken after the timeout");
    usable[0] = 1'b0;
    tick(2);
    check(!phase_en[0] && state_of(0) == PH_OFF_WAIT, "faulted phase kept its enable");
    tick(4);
    check(phase_en[1], "rank 0 not re-mapped to phase 1");
    check(timeout_total[0] == 1, "wake timeout reported twice");

    // Boundary: an edge at WAKE_TIMEOUT - 1 ticks is a wake, at WAKE_TIMEOUT a timeout
    restart(0);
    rail_run      = 1'b1;
    cfg.n_cfg     = 4'd2;
    wake_delay[0] = WAKE_TIMEOUT - 1;
    wake_delay[1] = WAKE_TIMEOUT;
    tick(WAKE_TIMEOUT + 20);
    check(state_of(0) == PH_ON && wake_lat[0] == WAKE_LAT_W'(WAKE_TIMEOUT - 1),
          "edge one tick before the timeout rejected");
    check(timeout_total[0] == 0, "timeout with the edge in time");
    check(timeout_total[1] == 1 && state_of(1) == PH_WAKING, "edge at the timeout accepted");
  endtask

  // Ready stuck after the enable falls, and ready lost while switching
  task automatic test_ready_reports();
    restart(20);
    rail_run  = 1'b1;
    cfg.n_cfg = 4'd3;
    wait_state(2, PH_ON, 300, "report setup");

    // Ready lost
    kill_ready[1] = 1'b1;
    tick(4);
    check(lost_total[1] == 1, $sformatf("%0d ready lost reports, expected 1", lost_total[1]));
    usable[1] = 1'b0;
    tick(2);
    check(!phase_en[1] && state_of(1) == PH_OFF_WAIT, "lost phase kept its enable");
    kill_ready[1] = 1'b0;

    // Ready stuck: reported from the limit on, in every cycle
    stuck[0] = 1'b1;
    usable[0] = 1'b0;
    tick(2);
    check(state_of(0) == PH_OFF_WAIT, "unusable phase not in OFF_WAIT");
    tick(STUCK_TIMEOUT - 10);
    check(stuck_total[0] == 0, "ready stuck reported early");
    tick(20);
    check(stuck_total[0] > 0, "no ready stuck report after the limit");
    check(
        stuck_first[0] - fall_cycle[0] >= STUCK_TIMEOUT &&
          stuck_first[0] - fall_cycle[0] <= STUCK_TIMEOUT + 2,
        $sformatf("ready stuck after %0d ticks", stuck_first[0] - fall_cycle[0]));
    tick(200);
    check(state_of(0) == PH_OFF_WAIT, "stuck phase left OFF_WAIT");
    check(stuck_cycle[0] == cycle - 1 && stuck_total[0] == stuck_cycle[0] - stuck_first[0] + 1,
          $sformatf(
          "ready stuck reported in %0d of %0d cycles", stuck_total[0], cycle - stuck_first[0]));
    stuck[0] = 1'b0;
    tick(20);
    check(state_of(0) == PH_OFF, "phase stayed in OFF_WAIT after ready fell");

    // Ready low exactly at the stuck limit: no report
    off_delay[2] = STUCK_TIMEOUT;
    usable[2] = 1'b0;
    tick(STUCK_TIMEOUT + 20);
    check(stuck_total[2] == 0 && state_of(2) == PH_OFF, "stuck reported for a ready in time");

    // Ready still high at the stuck limit: reported
    wait_state(3, PH_ON, 300, "stuck boundary setup");
    off_delay[3] = STUCK_TIMEOUT + 1;
    usable[3] = 1'b0;
    tick(STUCK_TIMEOUT + 20);
    check(stuck_total[3] == 1 && state_of(3) == PH_OFF, "ready high at the stuck limit");
  endtask

  // Ready stuck is reported in every cycle from the timeout until ready is
  // first seen low, so a clear in that time leaves the cause set
  task automatic test_ready_stuck_held();
    int                     fall;
    int                     fall_unusable;
    int                     low;
    int                     waited;
    logic         [NPH-1:0] enables;
    phase_state_e           seen;

    // Phases 0 and 1 keep ready high after the rail stops
    restart(20);
    rail_run  = 1'b1;
    cfg.n_cfg = 4'd3;
    for (int p = 0; p < 3; p++) wait_state(p, PH_ON, 300, "held report setup");
    cause_model = 1'b1;
    stuck[0]    = 1'b1;
    stuck[1]    = 1'b1;
    rail_run    = 1'b0;
    tick(2);
    check(state_of(0) == PH_OFF_WAIT && state_of(1) == PH_OFF_WAIT,
          "stuck phases not in OFF_WAIT after the rail stopped");
    fall = fall_cycle[0];
    check(fall_cycle[1] == fall, "enables of phases 0 and 1 fell in different cycles");
    wait_cycle(fall + STUCK_TIMEOUT);
    check(stuck_total[0] == 0 && stuck_total[1] == 0, "ready stuck reported before the limit");
    wait_cycle(fall + STUCK_TIMEOUT + 100);
    for (int p = 0; p < 2; p++) begin
      check(stuck_first[p] - fall >= STUCK_TIMEOUT && stuck_first[p] - fall <= STUCK_TIMEOUT + 1,
            $sformatf(
            "phase %0d first ready stuck %0d ticks after the fall", p, stuck_first[p] - fall));
      check(stuck_cycle[p] == cycle - 1 && stuck_total[p] == cycle - stuck_first[p], $sformatf(
            "phase %0d ready stuck in %0d of %0d cycles", p, stuck_total[p], cycle - stuck_first[p]
            ));
    end
    check(stuck_cause[1:0] == 2'b11 && usable == 8'b1111_1100, "causes of phases 0 and 1");

    // The rail starts on the other phases, and a clear changes nothing
    rail_run = 1'b1;
    for (int p = 2; p < 5; p++) wait_state(p, PH_ON, 300, "start without the stuck phases");
    tick(3);
    check(phases_ready && phase_en == 8'b0001_1100, $sformatf(
          "enables %b after the start, expected phases 2 to 4", phase_en));
    enables     = phase_en;
    cause_clear = 8'b0000_0011;
    @(negedge clk);
    cause_clear = '0;
    tick(50);
    check(stuck_cause[1:0] == 2'b11 && usable == 8'b1111_1100,
          "clear of READY_STUCK took effect while ready was high");
    check(phases_ready && phase_en == enables && n_target == 4'd3,
          "ranks of the other phases changed after the clear");
    check(state_of(0) == PH_OFF_WAIT && state_of(1) == PH_OFF_WAIT,
          "stuck phases left OFF_WAIT with ready high");
    check(stuck_cycle[0] == cycle - 1 && stuck_cycle[1] == cycle - 1,
          "ready stuck ended while ready was high");

    // The last report is in the first cycle with ready low. A clear in that
    // cycle leaves the cause set, and one a cycle later clears it.
    stuck[0] = 1'b0;
    stuck[1] = 1'b0;
    waited   = 0;
    while ((ready[0] || ready[1]) && waited < 50) begin
      @(negedge clk);
      waited++;
    end
    check(!ready[0] && !ready[1], "ready of phases 0 and 1 did not fall together");
    low            = cycle;
    cause_clear[0] = 1'b1;
    @(negedge clk);
    cause_clear[0] = 1'b0;
    cause_clear[1] = 1'b1;
    @(negedge clk);
    cause_clear[1] = 1'b0;
    tick(20);
    for (int p = 0; p < 2; p++) begin
      check(stuck_cycle[p] == low, $sformatf(
            "phase %0d last ready stuck %0d cycles after the first cycle with ready low",
            p,
            stuck_cycle[p] - low
            ));
      check(
          stuck_total[p] == low - stuck_first[p] + 1, $sformatf(
          "phase %0d ready stuck in %0d of %0d cycles", p, stuck_total[p], low - stuck_first[p] + 1
          ));
    end
    check(stuck_cause[0], "clear in the first cycle with ready low cleared READY_STUCK");
    check(!stuck_cause[1], "clear a cycle after the last report left READY_STUCK set");
    check(state_of(0) == PH_OFF && !phase_en[0], "phase 0 not in OFF while its cause is set");
    check(phase_en[1], "phase 1 not woken after its cause was cleared");

    // A STUCK_TIMEOUT of zero reports from the fall of the enable
    restart(20);
    rail_run  = 1'b1;
    cfg.n_cfg = 4'd1;
    wait_state(0, PH_ON, 300, "zero timeout setup");
    cfg.stuck_timeout = '0;
    off_delay[0]      = 25;
    tick(2);
    usable[0] = 1'b0;
    tick(2);
    fall = fall_cycle[0];
    check(state_of(0) == PH_OFF_WAIT, "unusable phase not in OFF_WAIT");
    tick(off_delay[0] + 20);
    check(ready_fall_cycle[0] > fall, "ready did not fall after the enable");
    check(stuck_first[0] >= fall && stuck_first[0] - fall <= 1, $sformatf(
          "first ready stuck %0d ticks after the fall with a zero timeout", stuck_first[0] - fall));
    check(stuck_cycle[0] == ready_fall_cycle[0], $sformatf(
          "last ready stuck %0d cycles after the first cycle with ready low",
          stuck_cycle[0] - ready_fall_cycle[0]
          ));
    check(stuck_total[0] == stuck_cycle[0] - stuck_first[0] + 1, $sformatf(
          "ready stuck in %0d of %0d cycles", stuck_total[0], stuck_cycle[0] - stuck_first[0] + 1));

    // OFF_WAIT keeps its count and its record of ready seen low when the
    // phase becomes unusable or the rail stops
    restart(20);
    rail_run  = 1'b1;
    cfg.n_cfg = 4'd3;
    for (int p = 0; p < 3; p++) wait_state(p, PH_ON, 300, "kept count setup");
    stuck[0]  = 1'b1;
    stuck[2]  = 1'b1;
    usable[2] = 1'b0;
    tick(2);
    check(state_of(2) == PH_OFF_WAIT, "unusable phase 2 not in OFF_WAIT");
    fall_unusable = fall_cycle[2];
    wait_cycle(fall_unusable + 30);
    rail_run = 1'b0;
    tick(2);
    check(state_of(0) == PH_OFF_WAIT && state_of(1) == PH_OFF_WAIT,
          "phases 0 and 1 not in OFF_WAIT after the rail stopped");
    fall = fall_cycle[0];
    check(fall_cycle[1] == fall, "enables of phases 0 and 1 fell in different cycles");
    wait_cycle(fall + 30);
    check(ready_fall_cycle[1] > fall && !ready[1], "ready of phase 1 did not fall");
    usable[0]      = 1'b0;
    usable[1]      = 1'b0;
    raise_ready[1] = 1'b1;
    wait_cycle(fall + OFF_MIN - 2);
    check(state_of(1) == PH_OFF_WAIT, "phase 1 left OFF_WAIT before OFF_MIN");
    wait_cycle(fall + OFF_MIN + 3);
    seen = state_of(1);
    check(seen == PH_OFF && ready[1], $sformatf(
          "phase 1 in %s with ready %b at OFF_MIN, count or record of ready low lost",
          seen.name(),
          ready[1]
          ));
    wait_cycle(fall + STUCK_TIMEOUT + 20);
    check(
        stuck_first[2] - fall_unusable >= STUCK_TIMEOUT &&
          stuck_first[2] - fall_unusable <= STUCK_TIMEOUT + 1,
        $sformatf(
        "phase 2 first ready stuck %0d ticks after the fall, rail stopped in OFF_WAIT",
        stuck_first[2] - fall_unusable
        ));
    check(stuck_first[0] - fall >= STUCK_TIMEOUT && stuck_first[0] - fall <= STUCK_TIMEOUT + 1,
          $sformatf(
          "phase 0 first ready stuck %0d ticks after the fall, unusable in OFF_WAIT",
          stuck_first[0] - fall
          ));
    for (int p = 0; p < 3; p += 2) begin
      check(stuck_cycle[p] == cycle - 1 && stuck_total[p] == cycle - stuck_first[p], $sformatf(
            "phase %0d ready stuck in %0d of %0d cycles", p, stuck_total[p], cycle - stuck_first[p]
            ));
    end
    check(stuck_total[1] == 0 && state_of(1) == PH_OFF,
          "ready stuck reported after ready was seen low");
  endtask

  // Rank re-map after a usable phase is lost
  task automatic test_remap();
    restart(20);
    rail_run  = 1'b1;
    cfg.n_cfg = 4'd4;
    for (int p = 0; p < 4; p++) wait_state(p, PH_ON, 300, "remap setup");
    tick(3);
    check(switching == 8'h0F && phases_ready, "four phases not ON");

    usable[1] = 1'b0;
    @(negedge clk);
    check(!phase_en[1], "lost phase kept its enable for more than one cycle");
    tick(3);
    check(phase_en[4] && state_of(4) == PH_WAKING, "phase 4 did not take rank 3");
    check(usable_count == 4'd7 && n_target == 4'd4, "usable count or target after the loss");
    check(switching == 8'b0000_1101 && slot[0] == 0 && slot[2] == 1 && slot[3] == 2,
          "slots after the loss");
    check(
        rank_wake_lat[1] == wake_lat[2] && rank_wake_lat[2] == wake_lat[3] &&
          rank_wake_lat[3] == wake_lat[4],
        "per-rank latencies not re-mapped");
    check(!phases_ready, "phases ready while rank 3 wakes");
    wait_state(4, PH_ON, 300, "remap wake");
    tick(3);
    check(switching == 8'b0001_1101 && slot[4] == 3 && rank_on_full == 8'h0F && phases_ready,
          "set after the new rank 3 is ON");
    check(phase_en[5] == 1'b0, "phase 5 woke");

    // Recovery puts phase 1 back at rank 1 and sheds phase 4
    auto_starts = 1'b1;
    usable[1]   = 1'b1;
    wait_state(1, PH_WAKING, 200, "recovery");
    check(state_of(4) == PH_RAMP_OUT, "phase 4 not shed on recovery");
    wait_state(4, PH_OFF, 800, "recovery shed");
  endtask

  // Overvoltage hold keeps the enable of a forced phase
  task automatic test_force_low();
    restart(20);
    rail_run  = 1'b1;
    cfg.n_cfg = 4'd3;
    for (int p = 0; p < 3; p++) wait_state(p, PH_ON, 300, "force setup");
    force_low[0] = 1'b1;
    rail_run     = 1'b0;
    tick(2);
    check(phase_en[0] && state_of(0) == PH_ON, "forced phase lost its enable");
    check(!phase_en[1] && !phase_en[2], "unforced phases kept their enables");
    tick(20);
    check(phase_en[0], "forced phase lost its enable while held");
    force_low[0] = 1'b0;
    tick(2);
    check(!phase_en[0] && state_of(0) == PH_OFF_WAIT, "enable kept after the hold ended");
    check(lost_total[0] == 0, "ready lost reported on a rail stop");
  endtask

  // A rank no longer wanted while waking drops its enable
  task automatic test_wake_cancel();
    restart(100);
    rail_run  = 1'b1;
    cfg.n_cfg = 4'd5;
    wait_state(4, PH_WAKING, 10, "cancel setup");
    tick(40);
    cfg.n_cfg = 4'd4;
    tick(3);
    check(!phase_en[4] && state_of(4) == PH_OFF_WAIT, "cancelled wake kept its enable");
    tick(300);
    check(wake_lat[4] == WAKE_LAT_W'(WAKE_DEFAULT), "cancelled wake measured a latency");
    check(state_of(4) == PH_OFF, "cancelled phase not back in OFF");
  endtask

  // Automatic count: several adds at once, dwell, hysteresis, fast path, holds
  task automatic test_auto();
    int added;
    int shed;
    restart(20);
    cfg.n_cfg   = 4'd1;
    loop_state  = LOOP_CLOSED;
    auto_starts = 1'b1;
    tick(3);
    rail_run      = 1'b1;
    cfg.auto_mode = 1'b1;
    cfg.n_cfg     = 4'd8;
    tick(5);
    check(n_target == 4'd1, "automatic mode did not keep the count");

    // 350 crosses ADD_TH[2..4], so three phases are added at once
    est_update(350);
    tick(2);
    check(n_target == 4'd4, $sformatf("target %0d after the step, expected 4", n_target));
    added = target_change_cycle;
    tick(3);
    check(phase_en == 8'h0F, $sformatf("enables %b, three phases not woken together", phase_en));

    // Estimate falls below ADD_TH[4] - HYST at once, shed waits for the dwell
    est_update(350 - 150 * 64);
    check(est == 200, "estimate set-up");
    while (cycle - added < DWELL - EST_SPACING - 10) begin
      est_hold(200, EST_SPACING);
      check(n_target == 4'd4, "shed before the dwell");
    end
    est_hold(200, 2 * EST_SPACING + 20);
    check(n_target == 4'd3, $sformatf("target %0d after the dwell, expected 3", n_target));
    shed = target_change_cycle;
    check(shed - added >= DWELL && shed - added <= DWELL + EST_SPACING + 5, $sformatf(
          "shed %0d ticks after the add", shed - added));
    tick(2);
    check(state_of(3) == PH_RAMP_OUT && state_of(2) != PH_RAMP_OUT, "shed is not the top rank");

    // Inside the hysteresis band nothing moves
    est_update(200 - 40 * 64);
    check(est == 160, "estimate set-up in the band");
    est_hold(160, 2 * DWELL);
    check(n_target == 4'd3, "shed inside the hysteresis band");
    est_update(160 - 11 * 64);
    check(est == 149, "estimate set-up below the band");
    tick(3);
    check(n_target == 4'd2, "no shed below the band after the dwell");

    // Fast path blocks shedding while active and for a dwell after it
    wait_state(2, PH_OFF, 2000, "shed ramp");
    fast = 1'b1;
    est_update(-20000);
    est_hold(0, 2 * DWELL);
    check(est == 0, "estimate set-up at zero");
    check(n_target == 4'd2, "shed during the fast path");
    fast  = 1'b0;
    added = cycle;
    while (cycle - added < DWELL - EST_SPACING - 10) begin
      est_hold(0, EST_SPACING);
      check(n_target == 4'd2, "shed within the dwell after the fast path");
    end
    est_hold(0, 2 * EST_SPACING + 20);
    check(n_target == 4'd1, "no shed after the fast path dwell");

    // A hint hold adds nothing but blocks the shed of its rank
    wait_state(1, PH_OFF, 2000, "second shed ramp");
    hold[2] = 1'b1;
    tick(4);
    check(n_target == 4'd1, $sformatf("target %0d with rank 2 held alone, expected 1", n_target));
    prearm[2] = 1'b1;
    tick(4);
    check(n_target == 4'd3, "pre-activation of rank 2 did not raise the count");
    prearm[2] = 1'b0;
    est_hold(0, 3 * DWELL);
    check(n_target == 4'd3, "held rank shed");
    hold[2] = 1'b0;
    est_hold(0, 2 * EST_SPACING);
    check(n_target == 4'd2, "release did not allow the shed");

    // Pre-activation raises the count at once and the count then decays one by one
    wait_state(2, PH_OFF, 2000, "third shed ramp");
    est_hold(0, DWELL);
    check(n_target == 4'd1, "target not back at 1");
    prearm[3] = 1'b1;
    tick(4);
    check(n_target == 4'd4, $sformatf("target %0d with rank 3 pre-activated", n_target));
    tick(2);
    check(phase_en[3] && phase_en[2], "pre-activated ranks not woken");
    prearm[3] = 1'b0;
    tick(4);
    check(n_target == 4'd4, "count fell at once when the pre-activation ended");
    est_hold(0, DWELL + 2 * EST_SPACING);
    check(n_target == 4'd3, "no shed a dwell after the pre-activation");

    // N_MIN holds the floor
    cfg.n_min = 4'd3;
    est_hold(0, 3 * DWELL);
    check(n_target == 4'd3, "shed below N_MIN");
  endtask


  // Shed during ramp in, faults during ramps, force low while waking
  task automatic test_ramp_faults();
    restart(20);
    rail_run = 1'b1;
    wait_state(1, PH_ON, 300, "ramp fault setup");
    loop_state = LOOP_CLOSED;

    // A rank shed during ramp in ramps out from its present weight
    cfg.n_cfg  = 4'd3;
    wait_state(2, PH_RAMP_IN, 300, "ramp in before shed");
    pulse_start(2);
    pulse_start(2);
    check(weight[2] == 4'd3, "ramp in weight before the shed");
    cfg.n_cfg = 4'd2;
    tick(3);
    check(state_of(2) == PH_RAMP_OUT && weight[2] == 4'd3 && phase_en[2],
          "shed during ramp in did not ramp out from weight 3");
    for (int w = 2; w >= 0; w--) pulse_start(2);
    wait_state(2, PH_OFF_WAIT, int'(cfg.period) + 10, "end of the last period");
    check(state_of(2) == PH_OFF_WAIT && !phase_en[2], "ramp out from weight 3 did not end");

    // A fault during ramp in or ramp out drops the enable at once
    cfg.n_cfg = 4'd3;
    wait_state(2, PH_RAMP_IN, 400, "ramp in before fault");
    pulse_start(2);
    usable[2] = 1'b0;
    @(negedge clk);
    check(!phase_en[2] && state_of(2) == PH_OFF_WAIT, "fault during ramp in kept the enable");
    wait_state(3, PH_RAMP_IN, 400, "re-ranked ramp in");
    for (int w = 2; w <= 8; w++) pulse_start(3);
    cfg.n_cfg = 4'd2;
    tick(3);
    pulse_start(3);
    check(state_of(3) == PH_RAMP_OUT && weight[3] == 4'd7, "ramp out before fault");
    usable[3] = 1'b0;
    @(negedge clk);
    check(!phase_en[3] && state_of(3) == PH_OFF_WAIT, "fault during ramp out kept the enable");

    // Force low holds a waking phase when the rail stops
    never_ready[4] = 1'b1;
    cfg.n_cfg      = 4'd3;
    wait_state(4, PH_WAKING, 400, "force setup");
    force_low[4] = 1'b1;
    rail_run     = 1'b0;
    tick(10);
    check(phase_en[4] && state_of(4) == PH_WAKING && !phase_en[0] && !phase_en[1],
          "force low while waking");
    force_low[4] = 1'b0;
    tick(2);
    check(!phase_en[4] && state_of(4) == PH_OFF_WAIT, "enable kept after the hold while waking");
  endtask

  // Entry to automatic mode keeps the count, which then falls one phase at a
  // time, the dwell counted from the last change of the count
  task automatic test_auto_entry();
    int shed;
    restart(20);
    cfg.n_cfg   = 4'd6;
    loop_state  = LOOP_CLOSED;
    auto_starts = 1'b1;
    tick(3);
    rail_run = 1'b1;
    est_hold(0, DWELL + 2 * EST_SPACING);
    check(n_target == 4'd6, $sformatf("target %0d in fixed mode, expected N_CFG 6", n_target));
    cfg.auto_mode = 1'b1;
    tick(EST_SPACING);
    check(n_target == 4'd6, "automatic mode did not keep the count at entry");

    // The count has not changed for a dwell, so the first update sheds one
    est_update(0);
    tick(2);
    check(n_target == 4'd5, $sformatf("target %0d after the first update, expected 5", n_target));
    shed = target_change_cycle;
    while (cycle - shed < DWELL - EST_SPACING - 10) begin
      est_hold(0, EST_SPACING);
      check(n_target == 4'd5, "second shed within the dwell");
    end
    est_hold(0, 2 * EST_SPACING + 20);
    check(n_target == 4'd4, $sformatf(
          "target %0d a dwell after the first shed, expected 4", n_target));
  endtask

  // Automatic count within N_CFG and the usable count
  task automatic test_auto_limits();
    restart(20);
    cfg.n_cfg   = 4'd1;
    loop_state  = LOOP_CLOSED;
    auto_starts = 1'b1;
    tick(3);
    rail_run      = 1'b1;
    cfg.auto_mode = 1'b1;
    cfg.n_cfg     = 4'd5;
    est_update(1000);
    tick(2);
    check(n_target == 4'd5, $sformatf("target %0d, expected N_CFG 5", n_target));
    usable = 8'b1100_0011;
    tick(3);
    check(n_target == 4'd4 && usable_count == 4'd4, "target above the usable count");
    usable = 8'hFF;
    tick(3);
    check(n_target == 4'd4, "target rose without an estimate update");
    est_update(1000);
    tick(2);
    check(n_target == 4'd5, "target did not rise at the next estimate update");
    prearm[6] = 1'b1;
    tick(4);
    check(n_target == 4'd7, "pre-activation above N_CFG not honoured");
    usable = 8'b0001_1111;
    tick(3);
    check(n_target == 4'd5, "pre-activation above the usable count");
  endtask

  // Overvoltage hold during a ramp keeps the enable until it ends
  task automatic test_force_low_ramps();
    restart(20);
    rail_run = 1'b1;
    wait_state(1, PH_ON, 300, "ramp hold setup");
    loop_state = LOOP_CLOSED;
    cfg.n_cfg  = 4'd3;
    wait_state(2, PH_RAMP_IN, 300, "ramp in before the hold");
    pulse_start(2);
    force_low[2] = 1'b1;
    rail_run     = 1'b0;
    tick(10);
    check(phase_en[2:0] == 3'b100, $sformatf("hold during ramp in: enables %b", phase_en[2:0]));
    force_low[2] = 1'b0;
    tick(2);
    check(!phase_en[2] && state_of(2) == PH_OFF_WAIT, "enable kept after the hold in ramp in");

    restart(20);
    rail_run  = 1'b1;
    cfg.n_cfg = 4'd3;
    for (int p = 0; p < 3; p++) wait_state(p, PH_ON, 300, "ramp out hold setup");
    loop_state = LOOP_CLOSED;
    cfg.n_cfg  = 4'd2;
    wait_state(2, PH_RAMP_OUT, 10, "ramp out before the hold");
    pulse_start(2);
    force_low[2] = 1'b1;
    rail_run     = 1'b0;
    tick(10);
    check(phase_en[2:0] == 3'b100, $sformatf("hold during ramp out: enables %b", phase_en[2:0]));
    force_low[2] = 1'b0;
    tick(2);
    check(!phase_en[2] && state_of(2) == PH_OFF_WAIT, "enable kept after the hold in ramp out");
  endtask

  // A wake longer than 2^20 ticks reads back the saturated latency
  task automatic test_wake_saturation();
    restart(20);
    cfg.n_cfg        = 4'd1;
    cfg.wake_timeout = timer_t'(1 << 21);
    wake_delay[0]    = (1 << WAKE_LAT_W) + 100;
    rail_run         = 1'b1;
    wait_state(0, PH_ON, (1 << WAKE_LAT_W) + 400, "long wake");
    check(wake_lat[0] == '1, $sformatf(
          "wake latency %0d after a wake of %0d ticks, expected %0d",
          wake_lat[0],
          wake_delay[0],
          (1 << WAKE_LAT_W) - 1
          ));
    check(timeout_total[0] == 0, "wake timeout reported before WAKE_TIMEOUT");
    tick(2);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    passed         = 0;
    failed         = 0;
    cycle          = 0;
    bank_changes   = 0;
    monitor_errors = 0;

    test_wake();
    test_ramps();
    test_wake_timeout();
    test_ready_reports();
    test_ready_stuck_held();
    test_remap();
    test_force_low();
    test_wake_cancel();
    test_auto();
    test_auto_entry();
    test_ramp_faults();
    test_auto_limits();
    test_force_low_ramps();
    test_wake_saturation();

    check(bank_changes > 10, $sformatf("only %0d bank changes seen", bank_changes));
    check(monitor_errors == 0, $sformatf("%0d monitor errors", monitor_errors));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_phase_ctrl failed");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  logic [NPH-1:0][2:0] state_prev_r;

  always_ff @(posedge clk) state_prev_r <= phase_state;

  for (genvar p = 0; p < NPH; p++) begin : g_cover
    c_ramp_in_to_out :
    cover property (@(posedge clk) disable iff (!rst_n)
        state_prev_r[p] == PH_RAMP_IN && phase_state[p] == PH_RAMP_OUT);
    c_hold_in_ramp :
    cover property (@(posedge clk) disable iff (!rst_n)
        !rail_run && force_low[p] && phase_en[p] &&
        (phase_state[p] == PH_RAMP_IN || phase_state[p] == PH_RAMP_OUT));
    c_wake_saturated :
    cover property (@(posedge clk) disable iff (!rst_n) phase_state[p] == PH_ON && wake_lat[p] == '1);
  end

endmodule
