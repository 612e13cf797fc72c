// =============================================================================
// tb_dpc_throttle.sv : unit testbench of the DPC throttle and pattern
// =============================================================================

module tb_dpc_throttle;

  import mrm_dpc_pkg::*;
  import mrm_dpc_reg_pkg::*;

  parameter int NC = NC_MAX;

  localparam int SPAN = 256;
  localparam int CLUSTER_STEP = SPAN / NC;
  localparam int REPORT_MAX = 10;

  localparam int ST_OFF = 0;
  localparam int ST_ON = 1;
  localparam int ST_DRAIN = 2;

  // ---------------------------------------------------------------------------
  // Checks and coverage items
  // ---------------------------------------------------------------------------
  typedef enum int {
    E_LEVEL,
    E_ENABLE,
    E_STATE,
    E_ALERT_SET,
    E_BLOCKED,
    E_WINDOW,
    E_SPREAD,
    E_FALL,
    E_FIRST_BLOCK,
    E_N
  } check_e;

  typedef enum int {
    C_ATTACK,
    C_FALL,
    C_FALL_TO_TARGET,
    C_HOLD_RESTART,
    C_DRAIN,
    C_DRAIN_DROOP,
    C_DRAIN_TO_ON,
    C_DRAIN_TO_OFF,
    C_ALERT,
    C_CARRY,
    C_WINDOW,
    C_SPREAD,
    C_RESET,
    C_FIRST_BLOCK,
    C_N
  } cover_e;

  string check_name[E_N] = '{
      "applied level",
      "issue enable",
      "state",
      "alert rise",
      "blocked count",
      "enables in 256 cycles",
      "enabled clusters in a cycle",
      "release step",
      "first blocked cycle"
  };

  string cover_name[C_N] = '{
      "attacks",
      "falls",
      "falls stopped by the target",
      "hold restarted before a fall",
      "drains",
      "droop attacks during a drain",
      "drains back to ON",
      "drains to OFF",
      "alert rises",
      "blocked low-word carries",
      "256-cycle windows counted",
      "equal-level cycles counted",
      "resets in traffic",
      "first-block trials"
  };

  int err_count[E_N];
  int cover_count[C_N];
  int cyc;

  function automatic void fail(check_e check, int cluster, string msg);
    if (err_count[check] < REPORT_MAX) begin
      $display("ERROR cycle %0d cluster %0d %s: %s", cyc, cluster, check_name[check], msg);
    end
    err_count[check]++;
  endfunction

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                clk;
  logic                running;
  logic                rst_n;
  thr_cfg_t            cfg;
  sev_t       [NC-1:0] cluster_sev;
  level_t     [NC-1:0] cap_level;
  logic                alert;
  dpc_state_e          state;
  logic                alert_set;
  level_t     [NC-1:0] level;
  logic       [NC-1:0] issue_en;
  blocked_t   [NC-1:0] blocked;

  // The clock stops after the summary, so that it is the last line printed
  initial begin
    clk     = 1'b0;
    running = 1'b1;
    while (running) #5 clk = ~clk;
  end

  mrm_dpc_throttle #(
      .NC(NC)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_cluster_sev(cluster_sev),
      .i_cap_level  (cap_level),
      .i_alert      (alert),
      .o_state      (state),
      .o_alert_set  (alert_set),
      .o_level      (level),
      .o_issue_en   (issue_en),
      .o_blocked    (blocked)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  int          m_state;
  int          m_level      [NC];
  int          m_hold       [NC];
  int          m_gap        [NC];
  int          m_target     [NC];
  int          m_count;
  logic        m_en         [NC];
  logic [63:0] m_blocked    [NC];
  logic        m_pending    [NC];
  logic        m_alert_prev;

  function automatic int bit_reverse(int value);
    int result = 0;
    for (int b = 0; b < 8; b++) begin
      if (value[b]) result |= 1 << (7 - b);
    end
    return result;
  endfunction

  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int droop_of(int c);
    case (cluster_sev[c])
      2'd1: return int'(cfg.lvl1);
      2'd2: return int'(cfg.lvl2);
      2'd3: return int'(cfg.lvl3);
      default: return 0;
    endcase
  endfunction

  function automatic void model_reset();
    m_state      = ST_OFF;
    m_count      = 0;
    m_alert_prev = 1'b0;
    for (int c = 0; c < NC; c++) begin
      m_level[c]   = 0;
      m_hold[c]    = 0;
      m_gap[c]     = 0;
      m_en[c]      = 1'b1;
      m_blocked[c] = '0;
      m_pending[c] = 1'b0;
    end
  endfunction

  // Targets of the present cycle, from the inputs and the state
  function automatic void model_targets();
    int alert_level;
    alert_level = (alert && cfg.alert_en) ? int'(cfg.alert_level) : 0;
    for (int c = 0; c < NC; c++) begin
      if (m_state == ST_ON) begin
        m_target[c] = max2(max2(droop_of(c), int'(cap_level[c])),
                           max2(alert_level, int'(cfg.floor_level[c])));
      end else if (m_state == ST_DRAIN) begin
        m_target[c] = droop_of(c);
      end else begin
        m_target[c] = 0;
      end
    end
  endfunction

  // One edge
  function automatic void model_step();
    int   reload;
    int   next_level[NC];
    logic all_clear;

    reload    = int'(cfg.release_interval) - 1;
    all_clear = 1'b1;

    for (int c = 0; c < NC; c++) begin
      next_level[c] = m_level[c];
      if (m_target[c] >= m_level[c]) begin
        if (m_target[c] > m_level[c]) cover_count[C_ATTACK]++;
        if ((m_hold[c] != int'(cfg.hold)) && (m_level[c] != 0)) cover_count[C_HOLD_RESTART]++;
        next_level[c] = m_target[c];
        m_hold[c]     = int'(cfg.hold);
        m_gap[c]      = reload;
      end else if (m_hold[c] > 0) begin
        m_hold[c]--;
        m_gap[c] = reload;
      end else if (m_gap[c] > 0) begin
        m_gap[c]--;
      end else begin
        next_level[c] = max2(m_level[c] - int'(cfg.release_step), m_target[c]);
        m_gap[c]      = reload;
        cover_count[C_FALL]++;
        if (next_level[c] == m_target[c]) cover_count[C_FALL_TO_TARGET]++;
      end
      if ((m_level[c] != 0) || (droop_of(c) != 0)) all_clear = 1'b0;
    end

    case (m_state)
      ST_ON: begin
        if (!cfg.en) begin
          m_state = ST_DRAIN;
          cover_count[C_DRAIN]++;
        end
      end
      ST_DRAIN: begin
        for (int c = 0; c < NC; c++) begin
          if (m_target[c] > m_level[c]) cover_count[C_DRAIN_DROOP]++;
        end
        if (cfg.en) begin
          m_state = ST_ON;
          cover_count[C_DRAIN_TO_ON]++;
        end else if (all_clear) begin
          m_state = ST_OFF;
          cover_count[C_DRAIN_TO_OFF]++;
        end
      end
      default: begin
        if (cfg.en) m_state = ST_ON;
      end
    endcase

    for (int c = 0; c < NC; c++) begin
      m_blocked[c] = m_blocked[c] + 64'(m_pending[c]);
      m_pending[c] = !m_en[c];
      m_en[c]      = ((bit_reverse(m_count) + c * CLUSTER_STEP) % SPAN) >= next_level[c];
      m_level[c]   = next_level[c];
    end
    m_count      = (m_count + 1) % SPAN;
    m_alert_prev = alert;
  endfunction

  // ---------------------------------------------------------------------------
  // Output checks against the model
  // ---------------------------------------------------------------------------
  function automatic void check_outputs();
    if (int'(state) != m_state) begin
      fail(E_STATE, 0, $sformatf("state %0d, expected %0d", state, m_state));
    end
    if (alert_set != (alert && !m_alert_prev)) begin
      fail(E_ALERT_SET, 0, $sformatf(
           "rise %0b with alert %0b after %0b", alert_set, alert, m_alert_prev));
    end
    if (alert && !m_alert_prev) cover_count[C_ALERT]++;
    for (int c = 0; c < NC; c++) begin
      if (int'(level[c]) != m_level[c]) begin
        fail(E_LEVEL, c, $sformatf("%0d, expected %0d", level[c], m_level[c]));
      end
      if (issue_en[c] != m_en[c]) begin
        fail(E_ENABLE, c, $sformatf(
             "%0b, expected %0b at level %0d", issue_en[c], m_en[c], m_level[c]));
      end
      if (blocked[c] != m_blocked[c]) begin
        fail(E_BLOCKED, c, $sformatf("%0d, expected %0d", blocked[c], m_blocked[c]));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Pattern and release rules, measured at the ports
  // ---------------------------------------------------------------------------
  logic [SPAN-1:0] window      [NC];
  int              window_ones [NC];
  int              steady      [NC];
  int              last_level  [NC];
  int              since_change[NC];
  int              release_age;

  function automatic void measure_reset();
    for (int c = 0; c < NC; c++) begin
      window[c]       = '1;
      window_ones[c]  = SPAN;
      steady[c]       = 0;
      last_level[c]   = 0;
      since_change[c] = 0;
    end
  endfunction

  // A window is judged once the level has been the same in this cycle and
  // the 256 before it
  function automatic void measure();
    int   enabled;
    logic equal;

    enabled = 0;
    equal   = 1'b1;
    for (int c = 0; c < NC; c++) begin
      if (steady[c] >= SPAN) begin
        cover_count[C_WINDOW]++;
        if (window_ones[c] != SPAN - last_level[c]) begin
          fail(E_WINDOW, c, $sformatf("%0d enabled at level %0d", window_ones[c], last_level[c]));
        end
      end

      // Falls at the port: at most one step, and at most one per interval,
      // judged only where the release settings were not written meanwhile
      if ((int'(level[c]) < last_level[c]) && (release_age > since_change[c] + 1)) begin
        if (last_level[c] - int'(level[c]) > int'(cfg.release_step)) begin
          fail(E_FALL, c, $sformatf(
               "fell from %0d to %0d with step %0d", last_level[c], level[c], cfg.release_step));
        end
        if ((cfg.release_interval > 1) && (since_change[c] < int'(cfg.release_interval))) begin
          fail(E_FALL, c, $sformatf("fell %0d cycles after the last change", since_change[c]));
        end
      end

      window_ones[c] += int'(issue_en[c]) - int'(window[c][SPAN-1]);
      window[c] = {window[c][SPAN-2:0], issue_en[c]};
      if (int'(level[c]) == last_level[c]) begin
        steady[c]++;
        since_change[c]++;
      end else begin
        steady[c]       = 1;
        since_change[c] = 1;
      end
      last_level[c] = int'(level[c]);

      enabled += int'(issue_en[c]);
      if (level[c] != level[0]) equal = 1'b0;
    end

    release_age++;
    if (equal) begin
      cover_count[C_SPREAD]++;
      if ((enabled * SPAN - NC * (SPAN - int'(level[0])) > SPAN) ||
          (NC * (SPAN - int'(level[0])) - enabled * SPAN > SPAN)) begin
        fail(E_SPREAD, 0, $sformatf("%0d enabled at level %0d", enabled, level[0]));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle loop: inputs change after the falling edge, outputs are compared
  // before the rising edge
  // ---------------------------------------------------------------------------
  logic model_valid;

  task automatic cycle();
    @(posedge clk);
    if (!rst_n) begin
      model_reset();
      measure_reset();
      model_valid = 1'b1;
    end else if (model_valid) begin
      model_step();
    end
    @(negedge clk);
    cyc++;
  endtask

  // Called after the inputs of a cycle are set
  task automatic settle_and_check();
    #1;
    if (model_valid && rst_n) begin
      model_targets();
      check_outputs();
      measure();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic level_t random_level();
    case ($urandom_range(
        5
    ))
      0: return '0;
      1: return level_t'(LEVEL_MAX);
      2: return level_t'($urandom_range(16));
      3: return level_t'(LEVEL_MAX - $urandom_range(16));
      default: return level_t'($urandom_range(LEVEL_MAX));
    endcase
  endfunction

  task automatic random_release(int hold_max, int interval_max);
    release_age          = 0;
    cfg.hold             = HOLD_W'($urandom_range(hold_max));
    cfg.release_interval = INTERVAL_CNT_W'($urandom_range(interval_max, 1));
    cfg.release_step     = level_t'($urandom_range(64, 1));
  endtask

  task automatic random_levels();
    cfg.lvl1        = random_level();
    cfg.lvl2        = random_level();
    cfg.lvl3        = random_level();
    cfg.alert_level = random_level();
    for (int c = 0; c < NC; c++)
      cfg.floor_level[c] = ($urandom_range(3) == 0) ? random_level() : '0;
  endtask

  // Per-cycle change rates are in parts per 10,000
  task automatic run_random(string name, int cycles, int p_sev, int p_cap, int p_alert,
                            int p_enable, int p_release, int p_levels, int p_reset);
    int start_errors;
    start_errors = 0;
    foreach (err_count[e]) start_errors += err_count[e];

    for (int t = 0; t < cycles; t++) begin
      for (int c = 0; c < NC; c++) begin
        if ($urandom_range(9999) < p_sev) cluster_sev[c] = sev_t'($urandom_range(3));
        if ($urandom_range(9999) < p_cap) cap_level[c] = random_level();
      end
      if ($urandom_range(9999) < p_alert) alert = !alert;
      if ($urandom_range(9999) < p_alert) cfg.alert_en = !cfg.alert_en;
      if ($urandom_range(9999) < p_enable) cfg.en = !cfg.en;
      if ($urandom_range(9999) < p_release) random_release(40, 12);
      if ($urandom_range(9999) < p_levels) random_levels();
      if ($urandom_range(9999) < p_reset) begin
        rst_n = 1'b0;
        cover_count[C_RESET]++;
        repeat ($urandom_range(3, 1)) cycle();
        rst_n = 1'b1;
      end
      settle_and_check();
      cycle();
    end

    foreach (err_count[e]) start_errors -= err_count[e];
    $display("scenario %s: %0d cycles, %0d errors", name, cycles, -start_errors);
  endtask

  // Constant levels long enough for whole windows, with every cluster at one
  // level in half of the runs
  task automatic run_steady(int runs);
    for (int r = 0; r < runs; r++) begin
      level_t common;
      common               = random_level();
      release_age          = 0;
      cfg.hold             = '0;
      cfg.release_interval = 16'd1;
      cfg.release_step     = level_t'(LEVEL_MAX);
      cfg.en               = 1'b1;
      cluster_sev          = '0;
      cap_level            = '0;
      alert                = 1'b0;
      for (int c = 0; c < NC; c++) begin
        cfg.floor_level[c] = r[0] ? common : random_level();
      end
      for (int t = 0; t < 3 * SPAN; t++) begin
        settle_and_check();
        cycle();
      end
    end
    $display("scenario steady levels: %0d runs", runs);
  endtask

  // Disable while every cluster is stopped, with a droop part way through
  task automatic run_drain();
    int late_droop;
    cfg.en               = 1'b1;
    cfg.lvl3             = level_t'(LEVEL_MAX);
    cfg.hold             = 16'd20;
    cfg.release_step     = 9'd8;
    cfg.release_interval = 16'd4;
    cfg.lvl2             = 9'd100;
    release_age          = 0;
    cluster_sev          = {NC{2'd3}};
    repeat (40) begin
      settle_and_check();
      cycle();
    end
    // A second droop lands in the first cycle with every level at 0, which
    // must keep the block in DRAIN
    cfg.en      = 1'b0;
    cluster_sev = '0;
    late_droop  = -1;
    for (int t = 0; t < 900; t++) begin
      if (t == 100) cluster_sev[1] = 2'd2;
      if (t == 160) cluster_sev[1] = 2'd0;
      if ((t > 160) && (late_droop < 0) && (state == DPC_DRAIN) && (level == '0)) begin
        late_droop     = t;
        cluster_sev[3] = 2'd3;
      end
      if ((late_droop >= 0) && (t == late_droop + 10)) cluster_sev[3] = 2'd0;
      settle_and_check();
      cycle();
    end
    if (late_droop < 0) fail(E_STATE, 0, "drain never reached level 0 before the second droop");
    if (state != DPC_OFF) fail(E_STATE, 0, "drain did not reach OFF within 900 cycles");
    $display("scenario drain: 940 cycles, second droop at drain cycle %0d", late_droop);
  endtask

  // Every level from 1 to 255 applied at once to every cluster, at a random
  // counter phase: the first blocked cycle must follow within 768 / L cycles
  task automatic run_first_block();
    int worst_ratio_x1000;
    cfg.en               = 1'b1;
    cfg.hold             = '0;
    cfg.release_interval = 16'd1;
    cfg.release_step     = level_t'(LEVEL_MAX);
    cluster_sev          = '0;
    cap_level            = '0;
    alert                = 1'b0;
    worst_ratio_x1000    = 0;
    settle_and_check();
    cycle();
    for (int lvl = 1; lvl < LEVEL_MAX; lvl++) begin
      int wait_cycles[NC];
      bit done[NC];
      repeat (2 + $urandom_range(255)) begin
        for (int c = 0; c < NC; c++) cfg.floor_level[c] = '0;
        settle_and_check();
        cycle();
      end
      for (int c = 0; c < NC; c++) begin
        cfg.floor_level[c] = level_t'(lvl);
        wait_cycles[c]     = 0;
        done[c]            = 1'b0;
      end
      settle_and_check();
      cycle();
      for (int k = 0; k < 800; k++) begin
        for (int c = 0; c < NC; c++) begin
          if (!done[c]) begin
            wait_cycles[c]++;
            if (!issue_en[c]) begin
              done[c] = 1'b1;
              cover_count[C_FIRST_BLOCK]++;
              if (wait_cycles[c] * lvl * 1000 / 256 > worst_ratio_x1000)
                worst_ratio_x1000 = wait_cycles[c] * lvl * 1000 / 256;
              if (wait_cycles[c] > 768 / lvl)
                fail(E_FIRST_BLOCK, c, $sformatf(
                     "level %0d first blocked after %0d cycles, bound %0d", lvl, wait_cycles[c],
                     768 / lvl));
            end
          end
        end
        settle_and_check();
        cycle();
      end
      for (int c = 0; c < NC; c++)
        if (!done[c]) fail(E_FIRST_BLOCK, c, $sformatf("level %0d never blocked", lvl));
    end
    for (int c = 0; c < NC; c++) cfg.floor_level[c] = '0;
    settle_and_check();
    cycle();
    $display("scenario first block: worst wait x L / 256 = %0d.%03d", worst_ratio_x1000 / 1000,
             worst_ratio_x1000 % 1000);
  endtask

  // Start every low word close to its carry, then block every cluster
  task automatic run_carry();
    cfg.en      = 1'b0;
    cluster_sev = '0;
    alert       = 1'b0;

    // Bound the wait for OFF as the drain scenario does, so that a block stuck
    // in DRAIN fails here instead of running into the runner's time-out
    for (int t = 0; state != DPC_OFF; t++) begin
      if (t == 900) begin
        fail(E_STATE, 0, "carry setup: drain did not reach OFF within 900 cycles");
        break;
      end
      settle_and_check();
      cycle();
    end
    repeat (4) begin
      settle_and_check();
      cycle();
    end
    // The jump of the low words breaks the count assertion of the unit for
    // this one cycle, so assertions are off across it
    $assertoff(0);
    force dut.blocked_lo_r = {NC{32'hFFFF_FFF0}};
    for (int c = 0; c < NC; c++) m_blocked[c][31:0] = 32'hFFFF_FFF0;
    settle_and_check();
    cycle();
    release dut.blocked_lo_r;
    settle_and_check();
    cycle();
    $asserton(0);
    cfg.en = 1'b1;
    for (int c = 0; c < NC; c++) cfg.floor_level[c] = level_t'(LEVEL_MAX - 8 * c);
    for (int t = 0; t < 300; t++) begin
      settle_and_check();
      cycle();
    end
    for (int c = 0; c < NC; c++) begin
      if (blocked[c][63:32] != 0) cover_count[C_CARRY]++;
    end
    $display("scenario blocked carry: 300 cycles");
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    int cycles;
    int errors;
    int missed;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
    void'($urandom(seed));
    $display("clusters %0d, seed %0d, %0d cycles per random scenario", NC, seed, cycles);

    cyc                  = 0;
    release_age          = 0;
    model_valid          = 1'b0;
    rst_n                = 1'b0;
    cfg                  = '0;
    cluster_sev          = '0;
    cap_level            = '0;
    alert                = 1'b0;
    cfg.lvl1             = RST_LVL1;
    cfg.lvl2             = RST_LVL2;
    cfg.lvl3             = RST_LVL3;
    cfg.alert_level      = RST_ALERT_LEVEL;
    cfg.hold             = RST_HOLD;
    cfg.release_step     = RST_RELEASE_STEP;
    cfg.release_interval = RST_RELEASE_INT;
    @(negedge clk);
    repeat (3) cycle();
    rst_n = 1'b1;

    // Droop input while the block is off has no effect
    run_random("off", 2000, 200, 100, 0, 0, 0, 50, 0);

    random_release(8, 4);
    cfg.en = 1'b1;
    run_random("droop", cycles, 30, 0, 0, 0, 5, 5, 0);
    run_random("droop and cap", cycles, 30, 20, 5, 0, 5, 5, 0);
    run_random("enable toggles", cycles, 30, 20, 5, 10, 5, 5, 0);
    run_random("fast release", cycles / 2, 60, 40, 10, 10, 50, 20, 0);
    run_random("resets", cycles / 2, 30, 20, 5, 10, 5, 5, 5);
    run_steady(24);
    run_drain();
    run_first_block();
    run_carry();

    errors = 0;
    foreach (err_count[e]) begin
      errors += err_count[e];
      $display("check %s: %0d errors", check_name[e], err_count[e]);
    end
    missed = 0;
    foreach (cover_count[k]) begin
      $display("cover %s: %0d", cover_name[k], cover_count[k]);
      if (cover_count[k] == 0) begin
        $display("ERROR cover item never reached: %s", cover_name[k]);
        missed++;
      end
    end
    if (errors + missed != 0) $fatal(1, "%0d passed, %0d failed", 0, 1);
    $display("%0d passed, %0d failed", 1, 0);
    running = 1'b0;
  end

endmodule
