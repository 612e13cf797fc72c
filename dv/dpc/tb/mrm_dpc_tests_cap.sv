// =============================================================================
// mrm_dpc_tests_cap.sv : DPC telemetry and power-cap tests
// =============================================================================

module mrm_dpc_tests_cap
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

  // ---------------------------------------------------------------------------
  // Recommended settings
  // ---------------------------------------------------------------------------
  localparam int REC_K_SHORT = 4;
  localparam int REC_K_LONG = 10;
  localparam int REC_PL1_KP = 8192;
  localparam int REC_PL1_KI = 256;
  localparam int REC_PL2_KP = 4096;
  localparam int REC_PL2_KI = 8192;

  localparam int TLM_PERIOD = 360;
  localparam real PL1_WORKLOAD = 1.0;
  localparam real POWER_LSB_W = 1.0 / 256.0;

  function automatic bit own_test(input string name);
    return name inside {"tlm_hold", "tlm_stale", "icc", "limiter", "pl1", "pl2", "dp3", "dp4",
                        "dp5"};
  endfunction

  task automatic run(input string name);
    case (name)
      "tlm_hold":  tlm_hold();
      "tlm_stale": tlm_stale();
      "icc":       icc();
      "limiter":   limiter();
      "pl1":       pl1();
      "pl2":       pl2();
      "dp3":       dp3();
      "dp4":       dp4();
      "dp5":       dp5();
      default:     check(0, $sformatf("test %s not in this group", name));
    endcase
  endtask

  function automatic int power_of(input int volt, input int curr);
    return int'((longint'(volt) * longint'(curr)) >> POWER_SHIFT);
  endfunction

  // Wait for the commit of the next strobe update seen through UPDATES
  task automatic wait_updates(input int count, input longint limit, output bit reached);
    data_t  data;
    longint start;
    start   = tb_dpc.cycle;
    reached = 0;
    do begin
      tb_dpc.u_lib.rd(DA_UPDATES, data);
      if (int'(data[15:0]) >= count) reached = 1;
    end while (!reached && tb_dpc.cycle - start < limit);
  endtask

  // Cap levels split from one demand over the default map: all in class 0
  task automatic check_split(input int demand, input string what);
    int q;
    int r;
    int total;
    q = demand / NC;
    r = demand % NC;
    total = 0;
    for (int c = 0; c < NC; c++) begin
      int expected;
      expected = (c < r) ? q + 1 : q;
      total += tb_dpc.o_level[c];
      check(tb_dpc.o_level[c] == level_t'(expected), $sformatf(
            "%s: cluster %0d level %0d, expected %0d of demand %0d",
            what,
            c,
            tb_dpc.o_level[c],
            expected,
            demand
            ));
    end
  endtask

  // ===========================================================================
  // Holding register and overrun
  // ===========================================================================
  task automatic tlm_hold();
    bit reached;
    data_t data;
    int volt[3] = '{16'h1800, 16'h1900, 16'h1A00};
    int curr[3] = '{16'h0800, 16'h0900, 16'h0A00};
    int gaps[3];
    longint strobe_edge[3];

    tb_dpc.u_lib.results_start();

    // Three strobes inside one sequence: the second is held, the third
    // overwrites it
    gaps = '{0, random_range(2, 14), random_range(2, 14)};
    for (int k = 0; k < 3; k++) begin
      tb_dpc.u_lib.wait_cycles(gaps[k]);
      tb_dpc.u_drv.tlm_once(volt[k], curr[k]);
      do @(posedge i_clk); while (!tb_dpc.i_tlm_valid);
      strobe_edge[k] = tb_dpc.cycle;
    end
    wait_updates(2, 400, reached);
    check(reached, "two updates from three strobes");
    tb_dpc.u_lib.wait_cycles(100);
    tb_dpc.u_lib.rd_check(DA_UPDATES, 2, "UPDATES after an overrun");
    tb_dpc.u_lib.rd_check(DA_OVERRUNS, 1, "OVERRUNS");
    tb_dpc.u_lib.rd_check(DA_CAUSE, 32'h1 << CAUSE_OVERRUN, "OVERRUN cause");
    tb_dpc.u_lib.rd_check(DA_POWER, data_t'(power_of(volt[2], curr[2])), "POWER of the third");
    tb_dpc.u_lib.rd_check(DA_TLM_LAST, data_t'((curr[2] << 16) | volt[2]), "TLM_LAST");
    tb_dpc.u_lib.rd_check(DA_INTERVAL, data_t'(strobe_edge[2] - strobe_edge[1]), "INTERVAL");
    tb_dpc.u_lib.rd_check(DA_PEAK_CURR, data_t'(curr[2]), "PEAK_CURR");

    // Strobes 33 cycles apart never overrun, 16 apart always do
    tb_dpc.u_drv.tlm_periodic(33, 16'h1800, 16'h0400);
    tb_dpc.u_lib.wait_cycles(3000);
    tb_dpc.u_lib.rd_check(DA_OVERRUNS, 1, "no overrun at 33 cycles");
    tb_dpc.u_drv.tlm_periodic(16, 16'h1800, 16'h0300);
    tb_dpc.u_lib.wait_cycles(1000);
    tb_dpc.u_lib.rd(DA_OVERRUNS, data);
    check(data > 20, $sformatf("%0d overruns at 16 cycles", data));

    // Random spacing, every result compared with the model
    tb_dpc.u_drv.tlm_periodic(20, 16'h1800, 16'h0500, 60);
    tb_dpc.u_lib.wait_cycles(20000);
    tb_dpc.u_drv.tlm_periodic(0, 0, 0);
    tb_dpc.u_lib.wr(DA_PEAK_CURR, 0);
    tb_dpc.u_lib.rd_check(DA_PEAK_CURR, 0, "PEAK_CURR cleared by a write");
    tb_dpc.u_lib.results_stop();
    tb_dpc.u_lib.rd(DA_OVERRUNS, data);
    figure("tlm_hold", "overruns", $sformatf("%0d", data[15:0]));
    figure("tlm_hold", "updates_read", $sformatf("%0d", tb_dpc.u_lib.results_read));
  endtask

  // ===========================================================================
  // Telemetry stale and the safe demand
  // ===========================================================================
  task automatic tlm_stale();
    int timeout;
    int safe;
    bit reached;
    data_t data;

    timeout = random_range(500, 2000);
    safe    = random_range(100, 2000);
    tb_dpc.u_lib.release_setup(0, 256, 1);
    tb_dpc.u_lib.wr(DA_TLM_TIMEOUT, data_t'(timeout));
    tb_dpc.u_lib.wr(DA_SAFE_DEMAND, data_t'(safe));
    tb_dpc.u_lib.wr(DA_IRQ_EN, 32'h1 << CAUSE_TLM_STALE);
    tb_dpc.u_lib.wr(DA_CTRL, 32'h1D);
    tb_dpc.u_drv.tlm_periodic(TLM_PERIOD, 16'h1800, 16'h0800);
    tb_dpc.u_lib.results_start();
    tb_dpc.u_lib.wait_cycles(5 * TLM_PERIOD);
    check(tb_dpc.o_level == '0, "no cap while strobes arrive under the limits");
    tb_dpc.u_lib.rd_check(DA_STATUS, data_t'(DPC_ON), "STATUS with fresh telemetry");

    // Strobes stop: stale at the timeout, then split-only updates of SAFE_DEMAND
    tb_dpc.u_drv.tlm_periodic(0, 0, 0);
    tb_dpc.u_lib.wait_cycles(timeout + 3 * (SEQ_LEN + 1) + 10);
    tb_dpc.u_lib.rd_check(DA_STATUS, data_t'((1 << STATUS_TLM_STALE) | DPC_ON), "STATUS stale");
    tb_dpc.u_lib.rd_check(DA_CAUSE, 32'h1 << CAUSE_TLM_STALE, "TLM_STALE cause");
    check(tb_dpc.o_irq == 1, "interrupt from TLM_STALE");
    tb_dpc.u_lib.rd_check(DA_CAP_DEMAND, data_t'(safe), "CAP_DEMAND is SAFE_DEMAND");
    tb_dpc.u_lib.rd_check(DA_DMAX, 4096, "DMAX of the default map");
    check_split(safe, "safe demand");
    tb_dpc.u_lib.rd(DA_UPDATES, data);
    tb_dpc.u_lib.wait_cycles(500);
    tb_dpc.u_lib.rd_check(DA_UPDATES, data, "no strobe update while stale");

    // A new SAFE_DEMAND is used at the next split-only update, limited to DMAX
    safe = random_range(2100, 4096);
    tb_dpc.u_lib.wr(DA_SAFE_DEMAND, data_t'(safe));
    tb_dpc.u_lib.wait_cycles(3 * (SEQ_LEN + 1));
    check_split(safe, "new safe demand");
    tb_dpc.u_lib.wr(tb_dpc.u_lib.a_ceil(0), 128);
    tb_dpc.u_lib.wait_cycles(3 * (SEQ_LEN + 1));
    tb_dpc.u_lib.rd_check(DA_DMAX, 2048, "DMAX with CEIL0 at 128");
    tb_dpc.u_lib.rd_check(DA_CAP_DEMAND, 2048, "SAFE_DEMAND limited to DMAX");
    check_split(2048, "safe demand at DMAX");
    tb_dpc.u_lib.wr(tb_dpc.u_lib.a_ceil(0), 256);

    // Strobes resume: the stale flag falls and the limiters take over
    tb_dpc.u_drv.tlm_periodic(TLM_PERIOD, 16'h1800, 16'h0800);
    tb_dpc.u_lib.wait_cycles(TLM_PERIOD + 100);
    tb_dpc.u_lib.rd_check(DA_STATUS, data_t'(DPC_ON), "STATUS after strobes resume");
    tb_dpc.u_lib.rd_check(DA_CAP_DEMAND, 0, "CAP_DEMAND after strobes resume");
    tb_dpc.u_lib.wait_cycles(3000);
    check(tb_dpc.o_level == '0, "levels released after strobes resume");

    // Timeout 0 turns detection off
    tb_dpc.u_lib.wr(DA_TLM_TIMEOUT, 0);
    tb_dpc.u_drv.tlm_periodic(0, 0, 0);
    tb_dpc.u_lib.wait_cycles(3 * timeout);
    tb_dpc.u_lib.rd_check(DA_STATUS, data_t'(DPC_ON), "no stale with timeout 0");

    // The interval saturates after 65,535 cycles without a strobe
    tb_dpc.u_lib.wait_cycles(70000);
    tb_dpc.u_drv.tlm_once(16'h1800, 16'h0800);
    tb_dpc.u_lib.wait_cycles(60);
    tb_dpc.u_lib.rd_check(DA_INTERVAL, 32'hFFFF, "INTERVAL saturated");
    tb_dpc.u_lib.rd_check(DA_STATUS, data_t'(DPC_ON), "no stale with timeout 0 at saturation");
    tb_dpc.u_lib.results_stop();
    figure("tlm_stale", "timeout_and_safe_demand", $sformatf("%0d %0d", timeout, safe));
  endtask

  // ===========================================================================
  // Current limiter
  // ===========================================================================
  task automatic icc();
    int limit;
    int hyst;
    int step;
    int demand;
    int updates;
    bit reached;
    bit any_demand;
    data_t data;

    limit = random_range(2000, 6000);
    hyst  = random_range(0, 800);
    step  = random_range(1, 300);
    tb_dpc.u_lib.release_setup(0, 256, 1);
    tb_dpc.u_lib.wr(DA_ICC_LIMIT, data_t'(limit));
    tb_dpc.u_lib.wr(DA_ICC_HYST, data_t'(hyst));
    tb_dpc.u_lib.wr(DA_ICC_STEP, data_t'(step));
    tb_dpc.u_lib.wr(DA_CTRL, 32'h11);
    demand     = 0;
    updates    = 0;
    any_demand = 0;

    // One strobe at a time, each judged against the limiter rule
    repeat (60) begin
      int curr;
      case (random_below(
          4
      ))
        0: curr = limit + random_range(1, 500);
        1: curr = limit - hyst + random_range(0, hyst);
        2: curr = limit - hyst - random_range(1, 500);
        default: curr = limit + 1;
      endcase
      if (curr < 0) curr = 0;
      tb_dpc.u_drv.tlm_once(16'h1800, curr);
      updates++;
      wait_updates(updates, 300, reached);
      if (curr > limit) demand = (demand + step > 4096) ? 4096 : demand + step;
      else if (curr < limit - hyst) demand = (demand - step < 0) ? 0 : demand - step;
      if (demand > 0) any_demand = 1;
      tb_dpc.u_lib.rd_check(DA_ICC_DEMAND, data_t'(demand), $sformatf("ICC_DEMAND after %0d", curr
                            ));
      tb_dpc.u_lib.rd_check(DA_CAP_DEMAND, data_t'(demand), "CAP_DEMAND from the limiter");
      tb_dpc.u_lib.wait_cycles(4);
      check_split(demand, "current limit");
    end
    tb_dpc.u_lib.rd(DA_CAUSE, data);
    check(data[CAUSE_ICC] == any_demand, "ICC cause after a demand above 0");

    // Disable resets the demand to 0 at the next update
    tb_dpc.u_lib.wr(DA_CTRL, 32'h1);
    tb_dpc.u_drv.tlm_once(16'h1800, limit + 100);
    updates++;
    wait_updates(updates, 300, reached);
    tb_dpc.u_lib.rd_check(DA_ICC_DEMAND, 0, "ICC_DEMAND with the limiter disabled");
    tb_dpc.u_lib.wr(DA_CTRL, 32'h11);
    tb_dpc.u_drv.tlm_once(16'h1800, limit + 100);
    updates++;
    wait_updates(updates, 300, reached);
    tb_dpc.u_lib.rd_check(DA_ICC_DEMAND, data_t'(step), "ICC_DEMAND starts again from 0");

    // Hysteresis above the limit: the demand never falls
    tb_dpc.u_lib.wr(DA_ICC_HYST, data_t'(limit + 1));
    tb_dpc.u_drv.tlm_once(16'h1800, 0);
    updates++;
    wait_updates(updates, 300, reached);
    tb_dpc.u_lib.rd_check(DA_ICC_DEMAND, data_t'(step), "no fall with HYST above the limit");
    figure("icc", "limit_hyst_step", $sformatf("%0d %0d %0d", limit, hyst, step));
  endtask

  // ===========================================================================
  // Averages and PI limiters, one strobe at a time
  // ===========================================================================
  // The bench keeps its own averages, integrators and demands by the rules of
  // the specification and compares them after every update.
  typedef struct {
    longint avg;
    longint integ;
    int     demand;
  } limiter_state_t;

  function automatic void limiter_step(ref limiter_state_t st, input int power, input int k,
                                       input int limit, input int kp, input int ki, input int dmax);
    longint error;
    longint q0;
    longint q1;
    longint prop;
    longint pre;
    longint demand;
    st.avg = st.avg + ((longint'(power) <<< AVG_F) - st.avg >>> k);
    error  = (st.avg >>> AVG_F) - limit;
    if (error < -(1 <<< 17)) error = -(1 <<< 17);
    if (error > (1 <<< 17) - 1) error = (1 <<< 17) - 1;
    q0   = (st.integ < (longint'(dmax) <<< PI_F)) ? st.integ : (longint'(dmax) <<< PI_F);
    prop = (longint'(kp) * error) >>> KP_SHIFT;
    pre  = (q0 >>> PI_F) + prop;
    if ((pre >= dmax && error > 0) || (pre <= 0 && error < 0)) begin
      q1 = q0;
    end else begin
      q1 = q0 + longint'(ki) * error;
      if (q1 < 0) q1 = 0;
      if (q1 > (longint'(dmax) <<< PI_F)) q1 = longint'(dmax) <<< PI_F;
    end
    demand = (q1 >>> PI_F) + prop;
    if (demand < 0) demand = 0;
    if (demand > dmax) demand = dmax;
    st.integ  = q1;
    st.demand = int'(demand);
  endfunction

  task automatic limiter();
    limiter_state_t short_state;
    limiter_state_t long_state;
    int k_short;
    int k_long;
    int limit1;
    int limit2;
    int kp1;
    int ki1;
    int kp2;
    int ki2;
    int updates;
    int unsaturated;
    bit reached;

    k_short = random_range(0, 6);
    k_long  = random_range(0, 10);
    limit1  = random_range(8000, 20000);
    limit2  = (random_below(2) == 0) ? random_range(8000, 20000) : random_range(140000, 400000);
    kp1     = random_below(1 << random_range(4, 16));
    ki1     = random_below(1 << random_range(4, 16));
    kp2     = random_below(1 << random_range(4, 16));
    ki2     = random_below(1 << random_range(4, 16));
    tb_dpc.u_lib.wr(DA_AVG_K, data_t'((k_long << AVG_K_LONG_LO) | k_short));
    tb_dpc.u_lib.wr(DA_PL1_LIMIT, data_t'(limit1));
    tb_dpc.u_lib.wr(DA_PL1_KP, data_t'(kp1));
    tb_dpc.u_lib.wr(DA_PL1_KI, data_t'(ki1));
    tb_dpc.u_lib.wr(DA_PL2_LIMIT, data_t'(limit2));
    tb_dpc.u_lib.wr(DA_PL2_KP, data_t'(kp2));
    tb_dpc.u_lib.wr(DA_PL2_KI, data_t'(ki2));
    tb_dpc.u_lib.wr(DA_CTRL, 32'hD);
    short_state = '{0, 0, 0};
    long_state  = '{0, 0, 0};
    updates     = 0;
    unsaturated = 0;

    repeat (80) begin
      int volt;
      int curr;
      int power;
      // One strobe in eight at full scale drives the error past its upper clamp
      if (random_below(8) == 0) begin
        volt = 16'hFFFF;
        curr = random_range(16'hC000, 16'hFFFF);
      end else begin
        volt = random_range(16'h1400, 16'h1C00);
        curr = random_range(0, 16'h4000);
      end
      power = power_of(volt, curr);
      tb_dpc.u_drv.tlm_once(volt, curr);
      updates++;
      wait_updates(updates, 300, reached);
      limiter_step(short_state, power, k_short, limit2, kp2, ki2, DEMAND_MAX);
      limiter_step(long_state, power, k_long, limit1, kp1, ki1, DEMAND_MAX);
      if (short_state.demand > 0 && short_state.demand < DEMAND_MAX) unsaturated++;
      if (long_state.demand > 0 && long_state.demand < DEMAND_MAX) unsaturated++;
      tb_dpc.u_lib.rd_check(DA_POWER, data_t'(power), "POWER");
      tb_dpc.u_lib.rd_check(DA_AVG_SHORT, data_t'(short_state.avg >>> AVG_F), "AVG_SHORT");
      tb_dpc.u_lib.rd_check(DA_AVG_LONG, data_t'(long_state.avg >>> AVG_F), "AVG_LONG");
      tb_dpc.u_lib.rd_check(DA_PL2_DEMAND, data_t'(short_state.demand), "PL2_DEMAND");
      tb_dpc.u_lib.rd_check(DA_PL1_DEMAND, data_t'(long_state.demand), "PL1_DEMAND");
      tb_dpc.u_lib.rd_check(DA_CAP_DEMAND,
                            data_t'((short_state.demand > long_state.demand) ?
                                                   short_state.demand : long_state.demand),
                            "CAP_DEMAND");
    end
    figure("limiter", "k_short_k_long", $sformatf("%0d %0d", k_short, k_long));
    figure("limiter", "pl1_limit_kp_ki", $sformatf("%0d %0d %0d", limit1, kp1, ki1));
    figure("limiter", "pl2_limit_kp_ki", $sformatf("%0d %0d %0d", limit2, kp2, ki2));
    figure("limiter", "updates", $sformatf("%0d", updates));
    figure("limiter", "demands_between_0_and_dmax", $sformatf("%0d of %0d", unsaturated, 2 * updates
           ));
  endtask

  // ===========================================================================
  // Plant-driven power capping
  // ===========================================================================
  // Uncapped power of the present workloads, in power LSB
  task automatic plant_start(input real workload);
    for (int c = 0; c < NC; c++) dpc_plant_workload(c, workload);
    dpc_plant_set("settle", 0.0);
    tb_dpc.u_drv.plant_on = 1;
    tb_dpc.u_drv.tlm_from_plant = 1;
  endtask

  task automatic set_workload(input real workload);
    for (int c = 0; c < NC; c++) dpc_plant_workload(c, workload);
  endtask

  task automatic mean_power(input int updates, output real mean);
    data_t data;
    data_t count;
    data_t last;
    real sum;
    int seen;
    sum  = 0.0;
    seen = 0;
    tb_dpc.u_lib.rd(DA_UPDATES, last);
    while (seen < updates) begin
      tb_dpc.u_lib.wait_cycles(TLM_PERIOD / 4);
      tb_dpc.u_lib.rd(DA_UPDATES, count);
      if (count != last) begin
        last = count;
        tb_dpc.u_lib.rd(DA_POWER, data);
        sum += real'(data);
        seen++;
      end
    end
    mean = sum / real'(updates);
  endtask

  task automatic limiter_setup(input int pl1_limit, input int pl2_limit);
    tb_dpc.u_lib.wr(DA_AVG_K, data_t'((REC_K_LONG << AVG_K_LONG_LO) | REC_K_SHORT));
    tb_dpc.u_lib.wr(DA_PL1_LIMIT, data_t'(pl1_limit));
    tb_dpc.u_lib.wr(DA_PL1_KP, REC_PL1_KP);
    tb_dpc.u_lib.wr(DA_PL1_KI, REC_PL1_KI);
    tb_dpc.u_lib.wr(DA_PL2_LIMIT, data_t'(pl2_limit));
    tb_dpc.u_lib.wr(DA_PL2_KP, REC_PL2_KP);
    tb_dpc.u_lib.wr(DA_PL2_KI, REC_PL2_KI);
  endtask

  // Mean of AVG_LONG or AVG_SHORT over a number of updates
  task automatic mean_average(input addr_t addr, input int updates, output real mean,
                              output real peak);
    data_t data;
    real   sum;
    sum  = 0.0;
    peak = 0.0;
    for (int k = 0; k < updates; k++) begin
      tb_dpc.u_lib.wait_cycles(TLM_PERIOD);
      tb_dpc.u_lib.rd(addr, data);
      sum += real'(data);
      if (real'(data) > peak) peak = real'(data);
    end
    mean = sum / real'(updates);
  endtask

  // Offered load 30% over PL1, judged after five long time constants
  task automatic pl1_run(input string test, input string label, output real error_percent);
    real offered;
    real mean;
    real peak;
    int limit;
    longint tc_cycles;

    plant_start(PL1_WORKLOAD);
    tb_dpc.u_lib.wr(DA_CTRL, 32'h1);
    mean_power(16, offered);
    limit = int'(offered / 1.3);
    limiter_setup(limit, 21'h1F_FFFF);
    tb_dpc.u_lib.wr(DA_CTRL, 32'h5);
    tc_cycles = longint'(TLM_PERIOD) << REC_K_LONG;
    tb_dpc.u_lib.wait_cycles(5 * tc_cycles);
    mean_average(DA_AVG_LONG, 64, mean, peak);
    error_percent = 100.0 * (mean - real'(limit)) / real'(limit);
    figure(test, {label, "offered_w"}, $sformatf("%.2f", offered * POWER_LSB_W));
    figure(test, {label, "pl1_w"}, $sformatf("%.2f", real'(limit) * POWER_LSB_W));
    figure(test, {label, "avg_long_w"}, $sformatf("%.2f", mean * POWER_LSB_W));
    figure(test, {label, "avg_long_error_percent"}, $sformatf("%.3f", error_percent));
    check(error_percent <= 1.0 && error_percent >= -1.0, $sformatf(
          "%s long average %.3f%% from PL1", label, error_percent));
  endtask

  task automatic pl1();
    real error_percent;
    tb_dpc.u_lib.release_setup(0, 256, 1);
    tb_dpc.u_lib.results_start();
    pl1_run("pl1", "", error_percent);
    tb_dpc.u_lib.results_stop();
    figure("pl1", "updates_read", $sformatf("%0d", tb_dpc.u_lib.results_read));
  endtask

  // Burst 50% over PL2 from a light load, judged after three short time
  // constants
  task automatic pl2_run(input string test, input string label, output real over_percent);
    real light;
    real offered;
    real mean;
    real peak;
    real highest;
    int limit;
    longint tc_cycles;
    data_t data;

    plant_start(1.0);
    tb_dpc.u_lib.wr(DA_CTRL, 32'h1);
    mean_power(16, offered);
    limit = int'(offered / 1.5);
    set_workload(0.2);
    mean_power(16, light);
    limiter_setup(21'h1F_FFFF, limit);
    tb_dpc.u_lib.wr(DA_CTRL, 32'h9);
    tb_dpc.u_lib.wait_cycles(40 * TLM_PERIOD);

    // The burst, with the highest short average of its first three time
    // constants kept as a figure
    set_workload(1.0);
    tc_cycles = longint'(TLM_PERIOD) << REC_K_SHORT;
    highest   = 0.0;
    for (longint k = 0; k < 3 * tc_cycles / TLM_PERIOD; k++) begin
      tb_dpc.u_lib.wait_cycles(TLM_PERIOD);
      tb_dpc.u_lib.rd(DA_AVG_SHORT, data);
      if (real'(data) > highest) highest = real'(data);
    end
    mean_average(DA_AVG_SHORT, 200, mean, peak);
    over_percent = 100.0 * (peak - real'(limit)) / real'(limit);
    figure(test, {label, "light_w"}, $sformatf("%.2f", light * POWER_LSB_W));
    figure(test, {label, "offered_w"}, $sformatf("%.2f", offered * POWER_LSB_W));
    figure(test, {label, "pl2_w"}, $sformatf("%.2f", real'(limit) * POWER_LSB_W));
    figure(test, {label, "avg_short_highest_in_3_tc_w"}, $sformatf("%.2f", highest * POWER_LSB_W));
    figure(test, {label, "avg_short_mean_w"}, $sformatf("%.2f", mean * POWER_LSB_W));
    figure(test, {label, "avg_short_peak_over_percent"}, $sformatf("%.3f", over_percent));
    check(over_percent <= 2.0, $sformatf("%s short average %.3f%% over PL2", label, over_percent));
  endtask

  task automatic pl2();
    real over_percent;
    tb_dpc.u_lib.release_setup(0, 256, 1);
    tb_dpc.u_lib.results_start();
    pl2_run("pl2", "", over_percent);
    tb_dpc.u_lib.results_stop();
    figure("pl2", "updates_read", $sformatf("%0d", tb_dpc.u_lib.results_read));
  endtask

  // ===========================================================================
  // DP3: exponent writes while capped
  // ===========================================================================
  // The largest change of a demand between two updates, starting from a
  // given value or, with -1, from the first update seen
  task automatic demand_spread(input addr_t addr, input int updates, input int start,
                               output int largest, output int last);
    data_t data;
    data_t count;
    data_t seen;
    int previous;
    int change;
    largest  = 0;
    previous = start;
    tb_dpc.u_lib.rd(DA_UPDATES, seen);
    for (int k = 0; k < updates; k++) begin
      do begin
        tb_dpc.u_lib.wait_cycles(20);
        tb_dpc.u_lib.rd(DA_UPDATES, count);
      end while (count == seen);
      seen = count;
      tb_dpc.u_lib.rd(addr, data);
      if (previous >= 0) begin
        change = (int'(data) > previous) ? int'(data) - previous : previous - int'(data);
        if (change > largest) largest = change;
      end
      previous = int'(data);
    end
    last = previous;
  endtask

  // The demand change across the write is judged against its spread between
  // updates at the old and at the new exponent, because a shorter average
  // passes more telemetry noise to the demand on its own
  task automatic exponent_write(input string label, input addr_t avg_addr, input addr_t demand_addr,
                                input data_t avg_k);
    data_t before_avg;
    data_t after_avg;
    int normal_before;
    int normal_after;
    int last_demand;
    int crossing;
    int bound;
    real jump_percent;

    demand_spread(demand_addr, 8, -1, normal_before, last_demand);
    tb_dpc.u_lib.rd(avg_addr, before_avg);
    tb_dpc.u_lib.wr(DA_AVG_K, avg_k);
    demand_spread(demand_addr, 2, last_demand, crossing, last_demand);
    tb_dpc.u_lib.rd(avg_addr, after_avg);
    demand_spread(demand_addr, 8, -1, normal_after, last_demand);
    bound = 2 * ((normal_before > normal_after) ? normal_before : normal_after) + 8;
    jump_percent = 100.0 * (real'(after_avg) - real'(before_avg)) / real'(before_avg);
    figure("dp3", {label, "_avg_change_percent"}, $sformatf("%.3f", jump_percent));
    figure("dp3", {label, "_demand_change_at_write"}, $sformatf(
           "%0d (between updates %0d before, %0d after)", crossing, normal_before, normal_after));
    check(jump_percent < 3.0 && jump_percent > -3.0, $sformatf(
          "%s: average moved %.3f%% across the write", label, jump_percent));
    check(crossing <= bound, $sformatf(
          "%s: demand changed by %0d at the write, bound %0d", label, crossing, bound));
  endtask

  task automatic dp3();
    real offered;
    int  limit;

    tb_dpc.u_lib.release_setup(0, 256, 1);
    plant_start(1.0);
    tb_dpc.u_lib.wr(DA_CTRL, 32'h1);
    mean_power(16, offered);
    limit = int'(offered / 1.3);
    limiter_setup(limit, limit + limit / 20);
    tb_dpc.u_lib.wr(DA_CTRL, 32'hD);
    tb_dpc.u_lib.results_start();
    tb_dpc.u_lib.wait_cycles(4 * (longint'(TLM_PERIOD) << REC_K_LONG));

    exponent_write("long_up", DA_AVG_LONG, DA_PL1_DEMAND,
                   data_t'(((REC_K_LONG + 4) << AVG_K_LONG_LO) | REC_K_SHORT));
    tb_dpc.u_lib.wait_cycles(40 * TLM_PERIOD);
    exponent_write("long_down", DA_AVG_LONG, DA_PL1_DEMAND,
                   data_t'(((REC_K_LONG - 4) << AVG_K_LONG_LO) | REC_K_SHORT));
    tb_dpc.u_lib.wait_cycles(40 * TLM_PERIOD);
    exponent_write("long_back", DA_AVG_LONG, DA_PL1_DEMAND,
                   data_t'((REC_K_LONG << AVG_K_LONG_LO) | REC_K_SHORT));

    // PL2 below the PL1 operating point takes over the cap for the short writes
    tb_dpc.u_lib.wr(DA_PL2_LIMIT, data_t'(limit - limit / 10));
    tb_dpc.u_lib.wait_cycles(20 * (longint'(TLM_PERIOD) << REC_K_SHORT));
    exponent_write("short_up", DA_AVG_SHORT, DA_PL2_DEMAND,
                   data_t'((REC_K_LONG << AVG_K_LONG_LO) | (REC_K_SHORT + 4)));
    exponent_write("short_down", DA_AVG_SHORT, DA_PL2_DEMAND,
                   data_t'((REC_K_LONG << AVG_K_LONG_LO) | REC_K_SHORT));
    tb_dpc.u_lib.results_stop();
    figure("dp3", "updates_read", $sformatf("%0d", tb_dpc.u_lib.results_read));
  endtask

  // ===========================================================================
  // DP4: class-map and ceiling writes while capped
  // ===========================================================================
  // Total throttle is the sum of the levels, with release at once so that the
  // applied levels equal the cap levels
  function automatic int total_level();
    int total;
    total = 0;
    for (int c = 0; c < NC; c++) total += tb_dpc.o_level[c];
    return total;
  endfunction

  task automatic map_write(input string label, input addr_t addr, input data_t value);
    data_t demand;
    data_t count;
    data_t seen;
    int normal;
    int last_demand;
    int crossing;
    int after_total;

    demand_spread(DA_CAP_DEMAND, 8, -1, normal, last_demand);
    tb_dpc.u_lib.wr(addr, value);
    demand_spread(DA_CAP_DEMAND, 1, last_demand, crossing, last_demand);
    tb_dpc.u_lib.wait_cycles(4);
    after_total = total_level();
    tb_dpc.u_lib.rd(DA_CAP_DEMAND, demand);
    figure("dp4", {label, "_demand_change_at_write"}, $sformatf(
           "%0d (between updates %0d)", crossing, normal));
    check(after_total == int'(demand), $sformatf(
          "%s: total level %0d, demand %0d", label, after_total, demand));
    check(crossing <= 2 * normal + 8, $sformatf(
          "%s: demand changed by %0d at the write", label, crossing));
  endtask

  task automatic map_target(input string label, input data_t class_map);
    real error_percent;
    real over_percent;
    tb_dpc.u_lib.reset_dut(8);
    tb_dpc.u_lib.release_setup(0, 256, 1);
    tb_dpc.u_lib.wr(DA_CLASS_MAP, class_map);
    pl1_run("dp4", {label, "pl1_"}, error_percent);
    tb_dpc.u_lib.reset_dut(8);
    tb_dpc.u_lib.release_setup(0, 256, 1);
    tb_dpc.u_lib.wr(DA_CLASS_MAP, class_map);
    pl2_run("dp4", {label, "pl2_"}, over_percent);
  endtask

  task automatic dp4();
    real offered;
    int  limit;

    tb_dpc.u_lib.release_setup(0, 256, 1);
    plant_start(1.0);
    tb_dpc.u_lib.wr(DA_CTRL, 32'h1);
    mean_power(16, offered);
    limit = int'(offered / 1.3);
    limiter_setup(limit, 21'h1F_FFFF);
    tb_dpc.u_lib.wr(DA_CTRL, 32'h5);
    tb_dpc.u_lib.results_start();
    tb_dpc.u_lib.wait_cycles(3 * (longint'(TLM_PERIOD) << REC_K_LONG));

    // Writes while capped
    map_write("eight_to_class1", DA_CLASS_MAP, 32'h5555_0000);
    map_write("one_in_class0", DA_CLASS_MAP, 32'h5555_5554);
    map_write("ceil1_half", tb_dpc.u_lib.a_ceil(1), 128);
    map_write("empty_class1", DA_CLASS_MAP, 32'hAAAA_AA00);
    map_write("ceil0_zero", tb_dpc.u_lib.a_ceil(0), 0);
    map_write("ceil0_back", tb_dpc.u_lib.a_ceil(0), 256);
    map_write("back_to_class0", DA_CLASS_MAP, 32'h0);
    tb_dpc.u_lib.results_stop();

    // Targets with one coefficient set over several maps
    map_target("map_1_in_class0_", 32'h5555_5554);
    map_target("map_4_in_class0_", 32'h5555_5500);
    map_target("map_16_in_class0_", 32'h0);
    map_target("map_empty_class1_", 32'hFAFA_0000);
  endtask

  // ===========================================================================
  // DP5: 64-bit snapshot across a low-word carry
  // ===========================================================================
  // Full-scale strobes about 1,000 cycles apart add about 2^31 to the energy
  // each, so the low word carries every second update. The bench keeps its own
  // sum, and every snapshot read must equal the sum at some commit.
  // Shared by the two branches of the fork below, so kept in the module
  longint unsigned energy_sums  [$];
  longint unsigned energy_total;
  longint          last_strobe;

  task automatic dp5();
    longint unsigned base;
    longint unsigned value;
    int power;
    int carries;
    int reads;
    bit found;
    data_t low;
    data_t high;

    power = power_of(16'hFFFF, 16'hFFFF);
    tb_dpc.u_drv.tlm_periodic(1000, 16'hFFFF, 16'hFFFF, 200);
    do @(posedge i_clk); while (!tb_dpc.i_tlm_valid);
    last_strobe = tb_dpc.cycle;
    tb_dpc.u_lib.wait_cycles(100);
    tb_dpc.u_lib.rd64(DA_ENERGY_LO, base);
    energy_total = base;
    energy_sums.delete();
    energy_sums.push_back(energy_total);

    fork
      begin : strobes
        forever begin
          @(posedge i_clk);
          if (tb_dpc.i_tlm_valid) begin
            longint gap;
            gap = tb_dpc.cycle - last_strobe;
            if (gap > 65535) gap = 65535;
            energy_total += longint'(power) * gap;
            energy_sums.push_back(energy_total);
            last_strobe = tb_dpc.cycle;
          end
        end
      end
      begin
        carries = 0;
        reads   = 0;
        repeat (600) begin
          tb_dpc.u_lib.wait_cycles(random_below(400));
          tb_dpc.u_lib.rd(DA_ENERGY_LO, low);
          tb_dpc.u_lib.rd(DA_ENERGY_HI, high);
          value = {high, low};
          found = 0;
          foreach (energy_sums[k]) if (energy_sums[k] == value) found = 1;
          check(found, $sformatf("energy snapshot 0x%016h matches no committed sum", value));
          reads++;
        end
      end
    join_any
    disable strobes;
    tb_dpc.u_drv.tlm_periodic(0, 0, 0);
    foreach (energy_sums[k])
      if (k > 0 && (energy_sums[k] >> 32) != (energy_sums[k-1] >> 32)) carries++;
    figure("dp5", "energy_reads", $sformatf("%0d", reads));
    figure("dp5", "low_word_carries", $sformatf("%0d", carries));
    figure("dp5", "energy_final", $sformatf("0x%016h", energy_total));
    check(carries >= 50, $sformatf("%0d carries of the low word", carries));

    // Blocked count of a cluster at level 256 against the cycles elapsed
    tb_dpc.u_lib.wr(tb_dpc.u_lib.a_cluster(9), tb_dpc.u_lib.cluster_word(0, 256));
    tb_dpc.u_lib.wr(DA_CTRL, 32'h1);
    tb_dpc.u_lib.rd64(tb_dpc.u_lib.a_blocked_lo(9), base);
    tb_dpc.u_lib.wait_cycles(70000);
    tb_dpc.u_lib.rd64(tb_dpc.u_lib.a_blocked_lo(9), value);
    check(value - base >= 70000 && value - base <= 70100, $sformatf(
          "blocked count of cluster 9 grew by %0d in about 70,000 cycles", value - base));
  endtask

endmodule
