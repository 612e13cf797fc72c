// =============================================================================
// mrm_dpc_tests_throttle.sv : DPC throttle, alert, floor and drain tests
// =============================================================================

module mrm_dpc_tests_throttle
  import mrm_axil_pkg::*;
  import mrm_dpc_pkg::*;
  import mrm_dpc_reg_pkg::*;
  import mrm_dpc_dpi_pkg::*;
  import mrm_dpc_tb_pkg::*;
#(
    parameter int NS = NS_MAX,
    parameter int NC = NC_MAX
) (
    input logic i_clk
);

  function automatic bit own_test(input string name);
    return name inside {"release", "alert", "floor", "drain", "dp1"};
  endfunction

  task automatic run(input string name);
    case (name)
      "release": release_rate();
      "alert":   alert();
      "floor":   floor_levels();
      "drain":   drain();
      "dp1":     dp1();
      default:   check(0, $sformatf("test %s not in this group", name));
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Level changes of every cluster, with the edge that made them
  // ---------------------------------------------------------------------------
  typedef struct {
    longint at_edge;
    int     cluster;
    int     level;
  } change_t;

  change_t changes      [ $];
  level_t  traced       [NC];
  bit      trace_on = 0;

  always @(posedge i_clk) begin
    for (int c = 0; c < NC; c++) begin
      if (trace_on && tb_dpc.o_level[c] != traced[c])
        changes.push_back('{tb_dpc.cycle - 1, c, int'(tb_dpc.o_level[c])});
      traced[c] = tb_dpc.o_level[c];
    end
  end

  // Falls of one cluster after a write that lowered its target. The write
  // takes effect one edge before its response rises, so the target was last
  // at or above the level two edges before the response was seen.
  task automatic check_release(input int cluster, input int from_level, input int to_level,
                               input int hold, input int step, input int interval,
                               input longint origin, input string what);
    longint last_edge;
    int previous;
    int falls;
    previous  = from_level;
    last_edge = origin;
    falls     = 0;
    foreach (changes[k]) begin
      if (changes[k].cluster != cluster || changes[k].at_edge <= origin) continue;
      check(changes[k].at_edge - last_edge == ((falls == 0) ? hold + interval : interval),
            $sformatf(
            "%s: fall %0d %0d edges after the last, expected %0d",
            what,
            falls,
            changes[k].at_edge - last_edge,
            (falls == 0) ? hold + interval : interval
            ));
      check(changes[k].level == ((previous - step > to_level) ? previous - step : to_level),
            $sformatf("%s: fell from %0d to %0d", what, previous, changes[k].level));
      previous  = changes[k].level;
      last_edge = changes[k].at_edge;
      falls++;
    end
    check(previous == to_level, $sformatf("%s: ended at %0d", what, previous));
  endtask

  // ===========================================================================
  // Attack, hold and release
  // ===========================================================================
  task automatic release_rate();
    tb_dpc.u_lib.wr(DA_CTRL, 32'h1);
    repeat (12) begin
      int hold;
      int step;
      int interval;
      int high;
      int low;
      int cluster;
      longint origin;

      hold     = random_range(0, 300);
      step     = random_range(1, 64);
      interval = random_range(1, 40);
      high     = random_range(1, 256);
      low      = random_range(0, high - 1);
      cluster  = random_below(NC);
      tb_dpc.u_lib.release_setup(hold, step, interval);
      tb_dpc.u_lib.wr(tb_dpc.u_lib.a_cluster(cluster), tb_dpc.u_lib.cluster_word(0, high));
      tb_dpc.u_lib.wait_cycles(4);
      check(tb_dpc.o_level[cluster] == level_t'(high), "floor applied at once");

      changes.delete();
      trace_on = 1;
      tb_dpc.u_lib.wr(tb_dpc.u_lib.a_cluster(cluster), tb_dpc.u_lib.cluster_word(0, low));
      origin = tb_dpc.u_axi.b_rise_edge - 1;
      tb_dpc.u_lib.wait_cycles(hold + interval * ((high - low) / step + 2) + 10);
      trace_on = 0;
      check_release(cluster, high, low, hold, step, interval, origin, $sformatf(
                    "cluster %0d %0d to %0d hold %0d step %0d interval %0d",
                    cluster,
                    high,
                    low,
                    hold,
                    step,
                    interval
                    ));
      tb_dpc.u_lib.wr(tb_dpc.u_lib.a_cluster(cluster), 0);
      tb_dpc.u_lib.wait_cycles(hold + 257 * interval);
    end
  endtask

  // ===========================================================================
  // Alert
  // ===========================================================================
  task automatic alert();
    bit reached;
    int level;

    level = random_range(1, 256);
    tb_dpc.u_lib.release_setup(10, 256, 1);
    tb_dpc.u_lib.wr(DA_ALERT_LEVEL, data_t'(level));
    tb_dpc.u_lib.wr(DA_CTRL, 32'h21);

    // Two synchronizer stages, then the target, then the applied level
    tb_dpc.u_drv.alert_set(1);
    tb_dpc.u_lib.wait_all_level(level, 6, reached);
    check(reached, $sformatf("every cluster at ALERT_LEVEL %0d", level));
    tb_dpc.u_lib.rd_check(DA_CAUSE, 32'h1 << CAUSE_ALERT, "ALERT cause");
    tb_dpc.u_drv.alert_set(0);
    tb_dpc.u_lib.wait_all_level(0, 40, reached);
    check(reached, "levels released after the alert");

    // A glitch of one cycle still passes the synchronizer
    tb_dpc.u_lib.wr(DA_CAUSE, 32'h7FFF);
    tb_dpc.u_drv.alert_set(1);
    tb_dpc.u_drv.alert_set(0);
    tb_dpc.u_lib.wait_cycles(6);
    tb_dpc.u_lib.rd_check(DA_CAUSE, 32'h1 << CAUSE_ALERT, "ALERT cause from a one-cycle pulse");

    // ALERT_EN clear: cause but no throttle
    tb_dpc.u_lib.wr(DA_CAUSE, 32'h7FFF);
    tb_dpc.u_lib.wr(DA_CTRL, 32'h1);
    tb_dpc.u_drv.alert_set(1);
    tb_dpc.u_lib.wait_cycles(20);
    check(tb_dpc.o_level == '0, "no throttle with ALERT_EN clear");
    tb_dpc.u_lib.rd_check(DA_CAUSE, 32'h1 << CAUSE_ALERT, "ALERT cause with ALERT_EN clear");

    // Enabling while the alert is high throttles at once, with no new cause
    tb_dpc.u_lib.wr(DA_CAUSE, 32'h7FFF);
    tb_dpc.u_lib.wr(DA_CTRL, 32'h21);
    tb_dpc.u_lib.wait_all_level(level, 4, reached);
    check(reached, "ALERT_EN set while the alert is high");
    tb_dpc.u_lib.rd_check(DA_CAUSE, 0, "no cause without a rise");

    // ALERT_LEVEL written while the alert is high
    tb_dpc.u_lib.wr(DA_ALERT_LEVEL, 256);
    tb_dpc.u_lib.wait_all_level(256, 4, reached);
    check(reached, "new ALERT_LEVEL while the alert is high");
    check(tb_dpc.o_issue_en == '0, "every cluster stopped at 256");
    tb_dpc.u_drv.alert_set(0);
    tb_dpc.u_lib.wait_all_level(0, 40, reached);

    // Random alert pulses against the model
    repeat (100) begin
      tb_dpc.u_drv.alert_set(random_below(2));
      tb_dpc.u_lib.wait_cycles(random_range(0, 30));
    end
    tb_dpc.u_drv.alert_set(0);
  endtask

  // ===========================================================================
  // Software floor
  // ===========================================================================
  task automatic floor_levels();
    int floors[NC];
    tb_dpc.u_lib.release_setup(0, 256, 1);
    tb_dpc.u_lib.wr(DA_CTRL, 32'h1);
    repeat (10) begin
      for (int c = 0; c < NC; c++) begin
        floors[c] = (random_below(4) == 0) ? 0 : random_range(0, 256);
        tb_dpc.u_lib.wr(tb_dpc.u_lib.a_cluster(c), tb_dpc.u_lib.cluster_word(0, floors[c]));
      end
      tb_dpc.u_lib.wait_cycles(4);
      for (int c = 0; c < NC; c++) begin
        check(tb_dpc.o_level[c] == level_t'(floors[c]), $sformatf(
              "cluster %0d level %0d, floor %0d", c, tb_dpc.o_level[c], floors[c]));
        tb_dpc.u_lib.rd_check(tb_dpc.u_lib.a_level(c), data_t'(floors[c]), "LEVEL register");
      end
      tb_dpc.u_lib.wait_cycles(600);
    end

    // Floors have no effect while the block is OFF
    tb_dpc.u_lib.wr(DA_CTRL, 32'h0);
    tb_dpc.u_lib.wait_cycles(20000);
    check(tb_dpc.o_level == '0, "no floor once drained to OFF");
    tb_dpc.u_lib.rd_check(DA_STATUS, data_t'(DPC_OFF), "STATUS OFF after the drain");
  endtask

  // ===========================================================================
  // DP2: drain on disable
  // ===========================================================================
  // Falls of at most one step, and no faster than one step per interval over
  // the whole drain
  task automatic drain_watch(input int step, input int interval, input string what);
    longint start_edge;
    longint first_fall;
    bit stepped;
    int falls_needed;
    start_edge = tb_dpc.cycle;
    first_fall = -1;
    stepped    = 0;
    while (tb_dpc.o_level != '0 && tb_dpc.cycle - start_edge < 400 * interval + 1000) begin
      level_t level_before[NC];
      for (int c = 0; c < NC; c++) level_before[c] = tb_dpc.o_level[c];
      @(posedge i_clk);
      for (int c = 0; c < NC; c++) begin
        if (int'(level_before[c]) - int'(tb_dpc.o_level[c]) > step) stepped = 1;
        if (tb_dpc.o_level[c] < level_before[c] && first_fall < 0) first_fall = tb_dpc.cycle;
      end
    end
    falls_needed = (256 + step - 1) / step;
    check(!stepped, $sformatf("%s: a level fell by more than RELEASE.STEP", what));
    check(tb_dpc.o_level == '0, $sformatf("%s: drained to 0", what));
    check(first_fall >= 0 && tb_dpc.cycle - first_fall >= (falls_needed - 1) * interval, $sformatf(
          "%s: drained %0d edges after the first fall, at least %0d expected",
          what,
          tb_dpc.cycle - first_fall,
          (falls_needed - 1) * interval
          ));
    figure("drain", {what, "_first_fall_to_zero_cycles"}, $sformatf(
           "%0d for %0d steps of %0d", tb_dpc.cycle - first_fall, falls_needed, interval));
  endtask

  task automatic drain();
    int hold;
    int step;
    int interval;
    int state;
    bit reached;

    hold     = random_range(50, 300);
    step     = random_range(4, 32);
    interval = random_range(4, 32);
    tb_dpc.u_lib.droop_setup(140, 120, 100);
    tb_dpc.u_lib.release_setup(hold, step, interval);
    tb_dpc.u_drv.sensors_set(150, 1);
    tb_dpc.u_lib.wr(DA_CTRL, 32'h3);

    // Severity 3 on every sensor holds every cluster at 256, then disable
    tb_dpc.u_drv.sensors_set(90, 1);
    tb_dpc.u_lib.wait_all_level(256, 10, reached);
    check(reached, "every cluster at 256 from the droop");
    tb_dpc.u_lib.wr(DA_CTRL, 32'h2);
    tb_dpc.u_lib.read_state(state);
    check(state == DPC_DRAIN, $sformatf("state %0d after disable at 256", state));
    tb_dpc.u_lib.wait_cycles(hold + 10 * interval);
    check(tb_dpc.o_level == {NC{level_t'(256)}}, "the droop still holds every cluster in DRAIN");
    tb_dpc.u_drv.sensors_set(150, 1);
    drain_watch(step, interval, "droop_256");
    tb_dpc.u_lib.wait_cycles(4);
    tb_dpc.u_lib.read_state(state);
    check(state == DPC_OFF, $sformatf("state %0d after the drain", state));

    // Capped by the safe demand, then disabled, then a droop during the drain
    tb_dpc.u_lib.wr(DA_TLM_TIMEOUT, 100);
    tb_dpc.u_lib.wr(DA_SAFE_DEMAND, 4096);
    tb_dpc.u_lib.wr(DA_CTRL, 32'h3);
    tb_dpc.u_lib.wait_all_level(256, 2000, reached);
    check(reached, "every cluster at 256 from the safe demand");
    tb_dpc.u_lib.wr(DA_CTRL, 32'h2);
    tb_dpc.u_lib.wait_cycles(hold + interval * ((256 / step) / 2 + 1));
    check(tb_dpc.o_level[6] < 256 && tb_dpc.o_level[6] > 0, $sformatf(
          "capped level %0d falling in DRAIN", tb_dpc.o_level[6]));
    tb_dpc.u_drv.sensor_set(3, 90, 1);
    tb_dpc.u_lib.wait_cycles(4);
    check(tb_dpc.o_level[6] == 256 && tb_dpc.o_level[7] == 256,
          "a droop during the drain throttles");
    check(!tb_dpc.o_issue_en[6], "cluster 6 stopped by the droop in DRAIN");
    tb_dpc.u_drv.sensor_set(3, 150, 1);
    drain_watch(step, interval, "capped");
    tb_dpc.u_lib.wait_cycles(4);
    tb_dpc.u_lib.read_state(state);
    check(state == DPC_OFF, $sformatf("state %0d after the second drain", state));

    // In OFF the droop path has no effect
    tb_dpc.u_drv.sensors_set(90, 1);
    tb_dpc.u_lib.wait_cycles(10);
    check(tb_dpc.o_level == '0, "no droop response in OFF");

    // Enable again during a drain returns to ON
    tb_dpc.u_lib.wr(DA_CTRL, 32'h3);
    tb_dpc.u_lib.wait_all_level(256, 10, reached);
    tb_dpc.u_lib.wr(DA_CTRL, 32'h2);
    tb_dpc.u_drv.sensors_set(150, 1);
    tb_dpc.u_lib.wait_cycles(hold + 2 * interval);
    tb_dpc.u_lib.wr(DA_CTRL, 32'h3);
    tb_dpc.u_lib.read_state(state);
    check(state == DPC_ON, $sformatf("state %0d after enable in DRAIN", state));
  endtask

  // ===========================================================================
  // DP1: common level after different histories
  // ===========================================================================
  int dp1_cycles = 0;
  int dp1_worst = 0;
  bit dp1_on = 0;

  always @(posedge i_clk) begin
    int level;
    int enabled;
    int deviation;
    if (dp1_on) begin
      level = tb_dpc.u_lib.common_level();
      if (level >= 0) begin
        enabled = 0;
        for (int c = 0; c < NC; c++) enabled += tb_dpc.o_issue_en[c];
        deviation = 256 * enabled - NC * (256 - level);
        if (deviation < 0) deviation = -deviation;
        if (deviation > dp1_worst) dp1_worst = deviation;
        dp1_cycles++;
      end
    end
  end

  task automatic dp1();
    int common;
    int counts [NC];
    tb_dpc.u_lib.droop_setup(140, 120, 100);
    tb_dpc.u_lib.release_setup(0, 256, 1);
    tb_dpc.u_lib.wr(DA_SEV_LEVEL1, 64);
    tb_dpc.u_drv.sensors_set(150, 1);
    dp1_on = 1;

    repeat (6) begin
      // Different levels from classes (safe demand), masks and floors
      tb_dpc.u_lib.wr(DA_CTRL, 32'h3);
      tb_dpc.u_lib.wr(DA_CLASS_MAP, random32());
      tb_dpc.u_lib.wr(DA_TLM_TIMEOUT, 50);
      tb_dpc.u_lib.wr(DA_SAFE_DEMAND, data_t'(random_range(100, 2000)));
      for (int c = 0; c < NC; c++)
      tb_dpc.u_lib.wr(tb_dpc.u_lib.a_cluster(c), tb_dpc.u_lib.cluster_word(
                      random_below(256), (random_below(3) == 0) ? random_range(0, 256) : 0));
      for (int s = 0; s < NS; s++) tb_dpc.u_drv.sensor_set(s, random_range(110, 150), 1);
      tb_dpc.u_lib.wait_cycles(random_range(2, 3000));

      // Then one common level from the floors alone
      common = random_range(1, 255);
      tb_dpc.u_drv.sensors_set(150, 1);
      tb_dpc.u_lib.wr(DA_TLM_TIMEOUT, 0);
      tb_dpc.u_lib.wr(DA_SAFE_DEMAND, 0);
      tb_dpc.u_lib.wr(DA_CLASS_MAP, 0);
      for (int c = 0; c < NC; c++)
      tb_dpc.u_lib.wr(tb_dpc.u_lib.a_cluster(c), tb_dpc.u_lib.cluster_word(0, common));
      tb_dpc.u_drv.tlm_once(16'h1800, 16'h0400);
      tb_dpc.u_lib.wait_cycles(100);
      check(tb_dpc.u_lib.common_level() == common, $sformatf("common level %0d reached", common));

      // Exactly 256 - L enabled cycles of every cluster over 256 cycles
      for (int c = 0; c < NC; c++) counts[c] = 0;
      repeat (256) begin
        @(posedge i_clk);
        for (int c = 0; c < NC; c++) counts[c] += tb_dpc.o_issue_en[c];
      end
      for (int c = 0; c < NC; c++)
      check(counts[c] == 256 - common, $sformatf(
            "cluster %0d: %0d enabled of 256 at level %0d", c, counts[c], common));
      figure("dp1", "common_level", $sformatf("%0d", common));
    end
    dp1_on = 0;
    figure("dp1", "common_level_cycles", $sformatf("%0d", dp1_cycles));
    figure("dp1", "worst_deviation_in_clusters", $sformatf("%.3f", real'(dp1_worst) / 256.0));
    check(dp1_cycles > 1000, "enough cycles at a common level");
    check(dp1_worst <= 256, $sformatf(
          "enabled clusters %.3f from the mean", real'(dp1_worst) / 256.0));
  endtask

endmodule
