// =============================================================================
// mrm_dpc_tests_droop.sv : DPC droop path tests
// =============================================================================

module mrm_dpc_tests_droop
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

  // First-droop burst: thresholds 2 codes apart from 2 codes under the loaded
  // rail, and a hold that covers the ring-down
  localparam int BURST_MARGIN = 2;
  localparam int BURST_STEP = 2;
  localparam int BURST_HOLD = 200;
  localparam int BURST_CYCLES = 20000;

  function automatic bit own_test(input string name);
    return name inside {"droop_latency", "stale", "severity", "first_droop"};
  endfunction

  task automatic run(input string name);
    case (name)
      "droop_latency": droop_latency();
      "stale":         stale();
      "severity":      severity();
      "first_droop":   first_droop();
      default:         check(0, $sformatf("test %s not in this group", name));
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Severity of a raw code, from the thresholds and the offset
  // ---------------------------------------------------------------------------
  function automatic int severity_of(input int code, input int offset, input int th1, input int th2,
                                     input int th3);
    if (code <= th3 - offset) return 3;
    if (code <= th2 - offset) return 2;
    if (code <= th1 - offset) return 1;
    return 0;
  endfunction

  // ===========================================================================
  // Sample to level and to the first blocked cycle
  // ===========================================================================
  task automatic droop_latency();
    int levels[3] = '{64, 128, 256};
    int codes[3];
    int worst_level_edges;
    int worst_block_edges;
    int worst_partial_cycles[3];
    int trials;

    tb_dpc.u_lib.droop_setup(140, 120, 100);
    tb_dpc.u_lib.release_setup(0, 256, 1);
    tb_dpc.u_lib.wr(DA_CTRL, 32'h3);
    tb_dpc.u_drv.sensors_set(150, 1);
    tb_dpc.u_lib.wait_cycles(10);

    worst_level_edges = 0;
    worst_block_edges = 0;
    worst_partial_cycles = '{0, 0, 0};
    trials = 0;
    repeat (60) begin
      int sensor;
      int cluster;
      int sev;
      int code;
      longint take_edge;
      longint level_edge;
      longint block_edge;
      bit level_seen;
      bit block_seen;

      sensor  = random_below(NS);
      cluster = tb_dpc.u_lib.region_cluster(sensor);
      sev     = random_range(1, 3);
      case (sev)
        1: code = random_range(121, 140);
        2: code = random_range(101, 120);
        default: code = random_range(0, 100);
      endcase

      // The sample reaches the port at a random cycle of the pattern
      tb_dpc.u_lib.wait_cycles(random_range(1, 300));
      tb_dpc.u_drv.sensor_set(sensor, code, 1);
      do @(posedge i_clk); while (tb_dpc.i_sns_code[sensor] != code_t'(code));
      take_edge  = tb_dpc.cycle;
      level_seen = 0;
      block_seen = 0;
      for (int wait_edge = 0; wait_edge < 1100 && !block_seen; wait_edge++) begin
        @(posedge i_clk);
        if (!level_seen && tb_dpc.o_level[cluster] == level_t'(levels[sev-1])) begin
          level_seen = 1;
          level_edge = tb_dpc.cycle - 1;
        end
        if (level_seen && !tb_dpc.o_issue_en[cluster]) begin
          block_seen = 1;
          block_edge = tb_dpc.cycle - 1;
        end
      end
      check(level_seen, $sformatf(
            "sensor %0d code %0d: level %0d never applied", sensor, code, levels[sev-1]));
      if (level_seen) begin
        int edges;
        edges = int'(level_edge - take_edge) + 1;
        if (edges > worst_level_edges) worst_level_edges = edges;
        check(edges <= 3, $sformatf(
              "sensor %0d code %0d: level after %0d edges", sensor, code, edges));
      end
      if (level_seen && block_seen) begin
        if (sev == 3) begin
          int edges;
          edges = int'(block_edge - take_edge) + 1;
          if (edges > worst_block_edges) worst_block_edges = edges;
          check(edges <= 3, $sformatf(
                "sensor %0d: first blocked cycle after %0d edges", sensor, edges));
        end else begin
          int cycles;
          cycles = int'(block_edge - level_edge);
          if (cycles > worst_partial_cycles[sev-1]) worst_partial_cycles[sev-1] = cycles;
          check(cycles <= 768 / levels[sev-1], $sformatf(
                "sensor %0d level %0d: first blocked cycle %0d cycles after the level",
                sensor,
                levels[sev-1],
                cycles
                ));
        end
      end else begin
        check(0, $sformatf("sensor %0d code %0d: no blocked cycle", sensor, code));
      end
      trials++;

      // The other clusters of that sensor follow at the same edge
      for (int c = 0; c < NC; c++)
      if (tb_dpc.u_lib.region_sensor(c) == sensor)
        check(tb_dpc.o_level[c] == tb_dpc.o_level[cluster], $sformatf(
              "cluster %0d differs from cluster %0d on one sensor", c, cluster));

      tb_dpc.u_lib.wait_cycles(random_range(0, 20));
      tb_dpc.u_drv.sensor_set(sensor, 150, 1);
      tb_dpc.u_lib.wait_cycles(20);
    end

    figure("droop_latency", "trials", $sformatf("%0d", trials));
    figure("droop_latency", "sample_to_level_edges_max", $sformatf("%0d", worst_level_edges));
    figure("droop_latency", "sample_to_first_block_edges_max_at_256", $sformatf(
           "%0d", worst_block_edges));
    figure("droop_latency", "level_to_first_block_cycles_max_at_64", $sformatf(
           "%0d", worst_partial_cycles[0]));
    figure("droop_latency", "level_to_first_block_cycles_max_at_128", $sformatf(
           "%0d", worst_partial_cycles[1]));
  endtask

  // ===========================================================================
  // Stale sensors
  // ===========================================================================
  task automatic stale();
    int timeout;
    longint drop_edge;
    longint stale_edge;
    bit reached;
    data_t status;

    timeout = random_range(20, 200);
    tb_dpc.u_lib.droop_setup(140, 120, 100);
    tb_dpc.u_lib.release_setup(0, 256, 1);
    tb_dpc.u_lib.wr(DA_STALE_CFG, data_t'((2 << STALE_SEV_LO) | timeout));
    tb_dpc.u_lib.wr(DA_CTRL, 32'h3);
    tb_dpc.u_drv.sensors_set(150, 1);
    tb_dpc.u_lib.wait_cycles(10);

    // Sensor 3 falls silent: stale after the timeout, at the stale severity
    tb_dpc.u_drv.sensor_set(3, 150, 0);
    do @(posedge i_clk); while (tb_dpc.i_sns_valid[3]);
    drop_edge = tb_dpc.cycle;
    tb_dpc.u_lib.wait_level(tb_dpc.u_lib.region_cluster(3), RST_LVL2, timeout + 20, reached);
    stale_edge = tb_dpc.cycle;
    check(reached, "stale sensor 3 gives SEV_LEVEL2");
    check(stale_edge - drop_edge >= timeout, $sformatf(
          "stale level after %0d silent cycles, timeout %0d", stale_edge - drop_edge, timeout));
    figure("stale", "silent_cycles_to_stale_level", $sformatf(
           "%0d for timeout %0d", stale_edge - drop_edge, timeout));
    check(tb_dpc.o_level[tb_dpc.u_lib.region_cluster(3)+1] == level_t'(RST_LVL2),
          "second cluster of sensor 3");
    check(tb_dpc.o_level[0] == 0, "cluster 0 untouched");
    tb_dpc.u_lib.rd_check(DA_STATUS, data_t'((1 << (STATUS_SNS_STALE + 3)) | DPC_ON),
                          "STATUS with sensor 3 stale");
    tb_dpc.u_lib.rd_check(DA_CAUSE, 32'h8, "SNS_STALE3 cause");

    // A valid sample ends the stale severity
    tb_dpc.u_drv.sensor_set(3, 150, 1);
    tb_dpc.u_lib.wait_level(tb_dpc.u_lib.region_cluster(3), 0, 20, reached);
    check(reached, "sensor 3 back from stale");

    // A stale sensor keeps the severity of the stale setting, not its last sample
    tb_dpc.u_lib.wr(DA_STALE_CFG, data_t'((1 << STALE_SEV_LO) | timeout));
    tb_dpc.u_drv.sensor_set(5, 90, 1);
    tb_dpc.u_lib.wait_cycles(4);
    check(tb_dpc.o_level[tb_dpc.u_lib.region_cluster(5)] == level_t'(RST_LVL3),
          "sensor 5 at severity 3");
    tb_dpc.u_drv.sensor_set(5, 90, 0);
    tb_dpc.u_lib.wait_cycles(timeout / 2);
    check(tb_dpc.o_level[tb_dpc.u_lib.region_cluster(5)] == level_t'(RST_LVL3),
          "sensor 5 holds its last severity");
    tb_dpc.u_lib.wait_level(tb_dpc.u_lib.region_cluster(5), RST_LVL1, timeout + 20, reached);
    check(reached, "stale sensor 5 at STALE_CFG.SEV 1");
    tb_dpc.u_drv.sensor_set(5, 150, 1);
    tb_dpc.u_lib.wait_cycles(10);

    // Timeout 0 turns detection off, and a disabled sensor is never stale
    tb_dpc.u_lib.wr(DA_STALE_CFG, data_t'(2 << STALE_SEV_LO));
    tb_dpc.u_drv.sensor_set(6, 150, 0);
    tb_dpc.u_lib.wait_cycles(1000);
    check(tb_dpc.o_level[tb_dpc.u_lib.region_cluster(6)] == 0, "no stale sensor with timeout 0");

    // The largest timeout, reached by a counter that then saturates
    tb_dpc.u_lib.wr(DA_STALE_CFG, data_t'((2 << STALE_SEV_LO) | 16'hFFFF));
    tb_dpc.u_lib.wait_cycles(60000);
    check(tb_dpc.o_level[tb_dpc.u_lib.region_cluster(6)] == 0, "sensor 6 not stale before 65,535");
    tb_dpc.u_lib.wait_level(tb_dpc.u_lib.region_cluster(6), RST_LVL2, 10000, reached);
    check(reached, "sensor 6 stale at the timeout of 65,535");
    tb_dpc.u_lib.wait_cycles(10000);
    check(tb_dpc.o_level[tb_dpc.u_lib.region_cluster(6)] == level_t'(RST_LVL2),
          "sensor 6 still stale with its counter saturated");
    tb_dpc.u_lib.wr(DA_STALE_CFG, data_t'(2 << STALE_SEV_LO));
    tb_dpc.u_lib.wait_level(tb_dpc.u_lib.region_cluster(6), 0, 100, reached);
    check(reached, "stale flag gone with timeout 0");
    tb_dpc.u_lib.wr(DA_STALE_CFG, data_t'((3 << STALE_SEV_LO) | 50));
    tb_dpc.u_lib.wr(DA_SNS_EN, 32'h0000_00BF);
    tb_dpc.u_lib.wait_cycles(200);
    check(tb_dpc.o_level[tb_dpc.u_lib.region_cluster(6)] == 0, "disabled sensor 6 never stale");
    tb_dpc.u_lib.rd(DA_STATUS, status);
    check(status[STATUS_SNS_STALE+6] == 0, "STATUS.SNS_STALE6 clear while disabled");
    tb_dpc.u_lib.wr(DA_SNS_EN, 32'h0000_00FF);
    tb_dpc.u_lib.wait_level(tb_dpc.u_lib.region_cluster(6), RST_LVL3, 80, reached);
    check(reached, "sensor 6 stale once enabled");

    // Droop path off: no stale severity reaches the clusters
    tb_dpc.u_lib.wr(DA_CTRL, 32'h1);
    tb_dpc.u_lib.wait_level(tb_dpc.u_lib.region_cluster(6), 0, 100, reached);
    check(reached, "stale severity gone with DROOP_EN clear");
    tb_dpc.u_drv.sensor_set(6, 150, 1);
  endtask

  // ===========================================================================
  // Severity map, masks and offsets
  // ===========================================================================
  task automatic severity();
    int th[3];
    int offset[NS];
    int mask[NC];
    int level[4];
    int code[NS];
    int rounds;
    int matched;

    tb_dpc.u_lib.release_setup(0, 256, 1);
    tb_dpc.u_lib.wr(DA_SNS_EN, 32'h0000_00FF);
    tb_dpc.u_lib.wr(DA_CTRL, 32'h3);
    tb_dpc.u_drv.sensors_set(200, 1);
    rounds  = 0;
    matched = 0;

    repeat (40) begin
      th[0] = random_range(60, 200);
      th[1] = random_range(40, th[0]);
      th[2] = random_range(20, th[1]);
      level[0] = 0;
      for (int k = 1; k < 4; k++) level[k] = random_range(0, 256);
      tb_dpc.u_lib.wr(DA_THRESH, tb_dpc.u_lib.thresh_word(th[0], th[1], th[2]));
      tb_dpc.u_lib.wr(DA_SEV_LEVEL1, data_t'(level[1]));
      tb_dpc.u_lib.wr(DA_SEV_LEVEL2, data_t'(level[2]));
      tb_dpc.u_lib.wr(DA_SEV_LEVEL3, data_t'(level[3]));
      for (int s = 0; s < NS; s++) begin
        offset[s] = random_range(-40, 40);
        tb_dpc.u_lib.wr(tb_dpc.u_lib.a_offset(s), data_t'(offset[s] & 8'hFF));
      end
      for (int c = 0; c < NC; c++) begin
        mask[c] = (random_below(8) == 0) ? 0 : random_below(256);
        tb_dpc.u_lib.wr(tb_dpc.u_lib.a_cluster(c), tb_dpc.u_lib.cluster_word(mask[c], 0));
      end

      // Codes near the thresholds, set together at one edge
      for (int s = 0; s < NS; s++) begin
        code[s] = th[random_below(3)] - offset[s] + random_range(-2, 2);
        if (code[s] < 0) code[s] = 0;
        if (code[s] > 255) code[s] = 255;
        tb_dpc.u_drv.sensor_set(s, code[s], 1);
      end
      tb_dpc.u_lib.wait_cycles(6);

      for (int c = 0; c < NC; c++) begin
        int worst;
        worst = 0;
        for (int s = 0; s < NS; s++)
        if (mask[c][s]) begin
          int sev;
          sev = severity_of(code[s], offset[s], th[0], th[1], th[2]);
          if (sev > worst) worst = sev;
        end
        check(tb_dpc.o_level[c] == level_t'(level[worst]), $sformatf(
              "round %0d cluster %0d mask %02h: level %0d, expected %0d (severity %0d)",
              rounds,
              c,
              mask[c],
              tb_dpc.o_level[c],
              level[worst],
              worst
              ));
        if (tb_dpc.o_level[c] == level_t'(level[worst])) matched++;
      end
      tb_dpc.u_drv.sensors_set(255, 1);
      tb_dpc.u_lib.wait_cycles(6);
      rounds++;
    end
    figure("severity", "cluster_levels_matched", $sformatf("%0d of %0d", matched, rounds * NC));
  endtask

  // ===========================================================================
  // First-droop minimum of an all-cluster burst from idle
  // ===========================================================================
  function automatic int code_of(input real volts);
    return int'((volts - 0.5) / 0.002);
  endfunction

  task automatic burst(input bit droop_on, input int th1, output real vidle, output real vmin,
                       output real vloaded, output int min_cycle);
    real v;
    real step_count;
    tb_dpc.u_lib.reset_dut(8);
    for (int c = 0; c < NC; c++) dpc_plant_workload(c, 0.0);
    dpc_plant_set("settle", 0.0);
    tb_dpc.u_drv.plant_on = 1;
    tb_dpc.u_drv.sensors_plant(1);
    tb_dpc.u_lib.wr(DA_SNS_EN, data_t'((1 << NS) - 1));
    for (int c = 0; c < NC; c++)
      tb_dpc.u_lib.wr(tb_dpc.u_lib.a_cluster(c), tb_dpc.u_lib.cluster_word(
                      1 << tb_dpc.u_lib.region_sensor(c), 0));
    if (droop_on)
      tb_dpc.u_lib.wr(DA_THRESH, tb_dpc.u_lib.thresh_word(
                      th1, th1 - BURST_STEP, th1 - 2 * BURST_STEP));
    tb_dpc.u_lib.release_setup(BURST_HOLD, 8, 16);
    tb_dpc.u_lib.wr(DA_CTRL, droop_on ? 32'h3 : 32'h1);
    tb_dpc.u_lib.wait_cycles(2000);
    vidle = dpc_plant_get("v_die");

    // Every cluster from no work to full work at one edge. The plant is read
    // between edges and timed by its own step count, so that the order of the
    // processes at an edge does not matter.
    @(negedge i_clk);
    dpc_plant_set("v_die_min", 10.0);
    for (int c = 0; c < NC; c++) dpc_plant_workload(c, 1.0);
    step_count = dpc_plant_get("cycle");
    vmin       = 10.0;
    min_cycle  = 0;
    repeat (200) begin
      @(negedge i_clk);
      v = dpc_plant_get("v_die");
      if (v < vmin) begin
        vmin      = v;
        min_cycle = int'(dpc_plant_get("cycle") - step_count);
      end
    end
    tb_dpc.u_lib.wait_cycles(BURST_CYCLES);
    vmin    = dpc_plant_get("v_die_min");
    vloaded = dpc_plant_get("v_die");
    for (int c = 0; c < NC; c++) dpc_plant_workload(c, 0.0);
    tb_dpc.u_drv.plant_on = 0;
    tb_dpc.u_drv.sensors_plant(0);
  endtask

  // The thresholds sit a few codes under the loaded rail of the run without
  // the droop path, so that only the first droop crosses them
  task automatic first_droop();
    real idle;
    real without_droop;
    real with_droop;
    real loaded;
    real loaded_with;
    int  th1;
    int  min_cycle;
    int  min_cycle_with;
    burst(0, 0, idle, without_droop, loaded, min_cycle);
    th1 = code_of(loaded) - BURST_MARGIN;
    burst(1, th1, idle, with_droop, loaded_with, min_cycle_with);
    figure("first_droop", "minimum_plant_steps_after_step", $sformatf(
           "%0d without, %0d with", min_cycle, min_cycle_with));
    figure("first_droop", "idle_die_v", $sformatf("%.4f", idle));
    figure("first_droop", "loaded_die_v", $sformatf("%.4f", loaded));
    figure("first_droop", "thresholds_codes", $sformatf(
           "%0d %0d %0d", th1, th1 - BURST_STEP, th1 - 2 * BURST_STEP));
    figure("first_droop", "minimum_without_droop_path_v", $sformatf("%.4f", without_droop));
    figure("first_droop", "minimum_with_droop_path_v", $sformatf("%.4f", with_droop));
    figure("first_droop", "undershoot_below_loaded_without_mv", $sformatf(
           "%.1f", 1000.0 * (loaded - without_droop)));
    figure("first_droop", "undershoot_below_loaded_with_mv", $sformatf(
           "%.1f", 1000.0 * (loaded - with_droop)));
    check(without_droop < loaded, "the burst undershoots the loaded rail");
    check(with_droop > 0.5 && without_droop > 0.5, "die voltage inside the sensor range");
  endtask

endmodule
