// =============================================================================
// mrm_dpc_tests_cover.sv : DPC directed tests for cover points
// =============================================================================

module mrm_dpc_tests_cover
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

  // Sensor codes well above and well below the thresholds of the tests
  localparam int CODE_HIGH = 150;
  localparam int CODE_LOW = 90;
  localparam int SPLIT_TIMEOUT = 40;
  localparam int SPLIT_SETTLE = 120;
  localparam int CAP_VOLT = 16'h1800;
  localparam int CAP_CURR = 16'h1000;
  localparam int CAP_STROBE_GAP = 5;

  function automatic bit own_test(input string name);
    return name inside {"droop_off", "split", "cause_cap"};
  endfunction

  task automatic run(input string name);
    case (name)
      "droop_off": droop_off();
      "split":     split();
      "cause_cap": cause_cap();
      default:     check(0, $sformatf("test %s not in this group", name));
    endcase
  endtask

  // ===========================================================================
  // Samples of disabled sensors and of a disabled droop path
  // ===========================================================================
  task automatic droop_off();
    int sensor;
    int cluster;
    bit reached;

    tb_dpc.u_lib.droop_setup(140, 120, 100);
    tb_dpc.u_lib.release_setup(0, 256, 1);
    tb_dpc.u_drv.sensors_set(CODE_HIGH, 1);
    tb_dpc.u_lib.wr(DA_CTRL, 32'h1 << CTRL_EN);
    tb_dpc.u_lib.wait_cycles(8);

    // Droop path off: severity 0 everywhere and no SEV3 cause
    tb_dpc.u_drv.sensors_set(CODE_LOW, 1);
    tb_dpc.u_lib.wait_cycles(50);
    check(tb_dpc.o_level == '0, "no throttle with DROOP_EN clear");
    tb_dpc.u_lib.rd_check(DA_CAUSE, 0, "no SEV3 cause with DROOP_EN clear");

    // Droop path on with one sensor disabled: only the other clusters stop
    sensor = random_below(NS);
    tb_dpc.u_lib.wr(DA_SNS_EN, data_t'(((1 << NS) - 1) & ~(1 << sensor)));
    tb_dpc.u_lib.wr(DA_CTRL, (32'h1 << CTRL_EN) | (32'h1 << CTRL_DROOP_EN));
    tb_dpc.u_lib.wait_cycles(8);
    for (int c = 0; c < NC; c++) begin
      if (tb_dpc.u_lib.region_sensor(c) == sensor)
        check(tb_dpc.o_level[c] == 0, $sformatf(
              "cluster %0d of disabled sensor %0d at level %0d", c, sensor, tb_dpc.o_level[c]));
      else
        check(tb_dpc.o_level[c] == level_t'(LEVEL_MAX), $sformatf(
              "cluster %0d at level %0d, 256 expected", c, tb_dpc.o_level[c]));
    end
    tb_dpc.u_lib.rd_check(DA_CAUSE, 32'h1 << CAUSE_SEV3, "SEV3 cause from the enabled sensors");

    // Only the disabled sensor low: no throttle at all
    tb_dpc.u_drv.sensors_set(CODE_HIGH, 1);
    tb_dpc.u_drv.sensor_set(sensor, CODE_LOW, 1);
    cluster = tb_dpc.u_lib.region_cluster(sensor);
    tb_dpc.u_lib.wait_all_level(0, 20, reached);
    check(reached, "levels back to 0 with the enabled sensors high");
    tb_dpc.u_lib.wr(DA_CAUSE, 32'h1 << CAUSE_SEV3);
    tb_dpc.u_lib.wait_cycles(50);
    check(tb_dpc.o_level == '0, $sformatf("no throttle from disabled sensor %0d", sensor));
    tb_dpc.u_lib.rd_check(DA_CAUSE, 0, "no SEV3 cause from a disabled sensor");

    // Enabling it again throttles its own clusters
    tb_dpc.u_lib.wr(DA_SNS_EN, data_t'((1 << NS) - 1));
    tb_dpc.u_lib.wait_level(cluster, LEVEL_MAX, 10, reached);
    check(reached, $sformatf("cluster %0d stopped once sensor %0d is enabled", cluster, sensor));
    tb_dpc.u_drv.sensors_set(CODE_HIGH, 1);
    tb_dpc.u_lib.wait_cycles(20);
  endtask

  // ===========================================================================
  // Class split of the safe demand over maps with small and empty classes
  // ===========================================================================
  // Cap level of every cluster by the rule of the class split, with plain
  // division in place of the reciprocal
  function automatic void split_levels(input data_t class_map, input int ceil[NCLASS],
                                       input int safe_demand, output int levels[NC],
                                       output int dmax, output int demand);
    int count [NCLASS];
    int span  [NCLASS];
    int base  [NCLASS];
    int share;
    int taken;
    for (int k = 0; k < NCLASS; k++) count[k] = 0;
    for (int c = 0; c < NC; c++) count[class_map[2*c+:2]]++;
    dmax = 0;
    for (int k = 0; k < NCLASS; k++) begin
      span[k] = count[k] * ceil[k];
      base[k] = dmax;
      dmax += span[k];
    end
    demand = (safe_demand < dmax) ? safe_demand : dmax;
    for (int k = 0; k < NCLASS; k++) begin
      share = demand - base[k];
      if (share < 0) share = 0;
      if (share > span[k]) share = span[k];
      taken = 0;
      for (int c = 0; c < NC; c++) begin
        if (int'(class_map[2*c+:2]) != k) continue;
        levels[c] = share / count[k] + ((taken < share % count[k]) ? 1 : 0);
        taken++;
      end
    end
  endfunction

  task automatic split_case(input data_t class_map, input int ceil[NCLASS], input int safe_demand,
                            input string what);
    int levels [NC];
    int dmax;
    int demand;
    tb_dpc.u_lib.wr(DA_CLASS_MAP, class_map);
    for (int k = 0; k < NCLASS; k++) tb_dpc.u_lib.wr(tb_dpc.u_lib.a_ceil(k), data_t'(ceil[k]));
    tb_dpc.u_lib.wr(DA_SAFE_DEMAND, data_t'(safe_demand));

    // Two split-only updates, the first of which may have launched before
    // the writes
    tb_dpc.u_lib.wait_cycles(SPLIT_SETTLE);
    split_levels(class_map, ceil, safe_demand, levels, dmax, demand);
    tb_dpc.u_lib.rd_check(DA_DMAX, data_t'(dmax), {what, " DMAX"});
    tb_dpc.u_lib.rd_check(DA_CAP_DEMAND, data_t'(demand), {what, " CAP_DEMAND"});
    for (int c = 0; c < NC; c++)
      check(tb_dpc.o_level[c] == level_t'(levels[c]), $sformatf(
            "%s: cluster %0d level %0d, expected %0d of demand %0d",
            what,
            c,
            tb_dpc.o_level[c],
            levels[c],
            demand
            ));
  endtask

  task automatic split();
    int    ceil_full[NCLASS] = '{256, 256, 256, 256};
    int    ceil_mixed[NCLASS];
    data_t one_in_class0;
    data_t class1_empty;
    data_t one_each;
    int    lone;

    tb_dpc.u_lib.release_setup(0, LEVEL_MAX, 1);
    tb_dpc.u_lib.wr(DA_TLM_TIMEOUT, SPLIT_TIMEOUT);
    tb_dpc.u_lib.wr(DA_CTRL, 32'h1 << CTRL_EN);

    // One cluster alone in class 0 and the rest in class 1
    one_in_class0 = '0;
    for (int c = 1; c < NC; c++) one_in_class0[2*c+:2] = 2'd1;
    foreach (ceil_full[k]) ceil_mixed[k] = random_range(1, 256);
    split_case(one_in_class0, ceil_full, 1, "one in class 0, demand 1");
    split_case(one_in_class0, ceil_full, random_range(2, 255), "one in class 0, part");
    split_case(one_in_class0, ceil_full, 256, "one in class 0, full");
    split_case(one_in_class0, ceil_full, random_range(257, 4095), "one in class 0, into class 1");
    split_case(one_in_class0, ceil_mixed, random_range(1, 4096), "one in class 0, random ceilings");

    // A lone cluster at a random place in the top class
    lone = random_below(NC);
    one_each = '0;
    for (int c = 0; c < NC; c++) one_each[2*c+:2] = (c == lone) ? 2'd3 : 2'd0;
    split_case(one_each, ceil_full, 4096, "lone cluster in class 3, full");
    split_case(one_each, ceil_full, random_range(3841, 4095), "lone cluster in class 3, part");

    // Class 1 empty between class 0 and classes 2 and 3
    class1_empty = '0;
    for (int c = 0; c < NC; c++)
      class1_empty[2*c+:2] = (c < NC / 4) ? 2'd0 : (c < NC / 2) ? 2'd2 : 2'd3;
    split_case(class1_empty, ceil_full, random_range(NC * 64 + 1, NC * 128),
               "class 1 empty, into class 2");
    split_case(class1_empty, ceil_full, random_range(NC * 128 + 1, NC * 256),
               "class 1 empty, into class 3");
    split_case(class1_empty, ceil_mixed, random_range(1, 4096), "class 1 empty, random ceilings");

    // Random maps and ceilings
    repeat (12) begin
      data_t class_map;
      class_map = random32();
      foreach (ceil_mixed[k]) ceil_mixed[k] = random_range(0, 256);
      split_case(class_map, ceil_mixed, random_range(0, 4096), "random map");
    end
    tb_dpc.u_lib.wr(DA_TLM_TIMEOUT, 0);
  endtask

  // ===========================================================================
  // Causes of the telemetry and the limiters, latched and cleared one by one
  // ===========================================================================
  task automatic cause_cap();
    data_t expected;
    int    order   [5] = '{CAUSE_TLM_STALE, CAUSE_OVERRUN, CAUSE_PL1, CAUSE_PL2, CAUSE_ICC};

    // Every limit at 0 and both exponents 0, so that the averages equal the
    // power and every limiter gives a demand above 0 at each strobe update
    tb_dpc.u_lib.wr(DA_AVG_K, 0);
    tb_dpc.u_lib.wr(DA_PL1_LIMIT, 0);
    tb_dpc.u_lib.wr(DA_PL1_KP, 4096);
    tb_dpc.u_lib.wr(DA_PL1_KI, 256);
    tb_dpc.u_lib.wr(DA_PL2_LIMIT, 0);
    tb_dpc.u_lib.wr(DA_PL2_KP, 4096);
    tb_dpc.u_lib.wr(DA_ICC_LIMIT, 0);
    tb_dpc.u_lib.wr(DA_ICC_STEP, 64);
    tb_dpc.u_lib.wr(DA_CTRL,
                    (32'h1 << CTRL_EN) | (32'h1 << CTRL_PL1_EN) |
                    (32'h1 << CTRL_PL2_EN) | (32'h1 << CTRL_ICC_EN));

    // Three strobes inside one sequence: the third overwrites the held one
    repeat (3) begin
      tb_dpc.u_drv.tlm_once(CAP_VOLT, CAP_CURR);
      do @(posedge i_clk); while (!tb_dpc.i_tlm_valid);
      tb_dpc.u_lib.wait_cycles(CAP_STROBE_GAP);
    end
    tb_dpc.u_lib.wait_cycles(150);
    expected = (32'h1 << CAUSE_OVERRUN) | (32'h1 << CAUSE_PL1) | (32'h1 << CAUSE_PL2) |
        (32'h1 << CAUSE_ICC);
    tb_dpc.u_lib.rd_check(DA_CAUSE, expected, "OVERRUN, PL1, PL2 and ICC causes");
    tb_dpc.u_lib.rd_check(DA_OVERRUNS, 1, "one overrun");

    // Telemetry stale from the timeout on
    tb_dpc.u_lib.wr(DA_TLM_TIMEOUT, 100);
    tb_dpc.u_lib.wait_cycles(200);
    expected |= 32'h1 << CAUSE_TLM_STALE;
    tb_dpc.u_lib.rd_check(DA_CAUSE, expected, "TLM_STALE cause added");
    tb_dpc.u_lib.wr(DA_IRQ_EN, expected);
    tb_dpc.u_lib.wait_cycles(2);
    check(tb_dpc.o_irq == 1, "interrupt from the cap causes");

    // Split-only updates while stale latch none of them again
    foreach (order[k]) begin
      tb_dpc.u_lib.wr(DA_CAUSE, 32'h1 << order[k]);
      expected &= ~(32'h1 << order[k]);
      tb_dpc.u_lib.wait_cycles(random_range(1, 80));
      tb_dpc.u_lib.rd_check(DA_CAUSE, expected, $sformatf("cause bit %0d cleared", order[k]));
    end
    tb_dpc.u_lib.wait_cycles(2);
    check(tb_dpc.o_irq == 0, "interrupt low once every cap cause is cleared");
    tb_dpc.u_lib.wr(DA_TLM_TIMEOUT, 0);
    tb_dpc.u_lib.wr(DA_CTRL, 0);
  endtask

endmodule
