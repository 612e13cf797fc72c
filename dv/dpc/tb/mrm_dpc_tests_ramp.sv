// =============================================================================
// mrm_dpc_tests_ramp.sv : DPC first droop of a ramped load
// =============================================================================

module mrm_dpc_tests_ramp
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

  // Thresholds 1 code apart, TH1 two codes above the lowest sensor code of the
  // first droop without the droop path, and a hold that covers the ring-down
  localparam int RAMP_DEPTH = 2;
  localparam int RAMP_STEP = 1;
  localparam int RAMP_HOLD = 200;
  localparam int IDLE_CYCLES = 2000;
  localparam int TAIL_CYCLES = 100;
  localparam int LOADED_CYCLES = 20000;
  localparam real CLOCK_PERIOD = 1.0 / 360.0e6;

  typedef struct {
    real vidle;
    real vmin;
    int  min_step;
    int  low_code;
    int  cross_step;
    int  block_step;
    int  blocked_cycles;
    real vrun_min;
    real vloaded;
  } burst_t;

  function automatic bit own_test(input string name);
    return name inside {"load_ramp"};
  endfunction

  task automatic run(input string name);
    case (name)
      "load_ramp": load_ramp();
      default:     check(0, $sformatf("test %s not in this group", name));
    endcase
  endtask

  // ===========================================================================
  // One all-cluster burst from idle
  // ===========================================================================
  // The plant is read between edges and timed by its own step count. A low
  // issue enable seen after step k is drawn by step k + 1, so that is the
  // step given as the first blocked cycle.
  task automatic ramp_burst(input real rise, input bit droop_on, input int th1,
                            output burst_t result);
    real v;
    real start_step;
    int  steps;
    int  window;

    tb_dpc.u_lib.reset_dut(8);
    dpc_plant_set("workload_ramp", 0.0);
    for (int c = 0; c < NC; c++) dpc_plant_workload(c, 0.0);
    dpc_plant_set("settle", 0.0);
    dpc_plant_set("workload_ramp", rise);
    tb_dpc.u_drv.plant_on = 1;
    tb_dpc.u_drv.sensors_plant(1);

    tb_dpc.u_lib.wr(DA_SNS_EN, data_t'((1 << NS) - 1));
    for (int c = 0; c < NC; c++)
      tb_dpc.u_lib.wr(tb_dpc.u_lib.a_cluster(c), tb_dpc.u_lib.cluster_word(
                      1 << tb_dpc.u_lib.region_sensor(c), 0));
    if (droop_on)
      tb_dpc.u_lib.wr(DA_THRESH, tb_dpc.u_lib.thresh_word(th1, th1 - RAMP_STEP, th1 - 2 * RAMP_STEP
                      ));
    tb_dpc.u_lib.release_setup(RAMP_HOLD, 8, 16);
    tb_dpc.u_lib.wr(DA_CTRL, droop_on ? 32'h3 : 32'h1);
    tb_dpc.u_lib.wait_cycles(IDLE_CYCLES);
    check(tb_dpc.o_issue_en == '1, "every cluster issuing at idle");
    result.vidle = dpc_plant_get("v_die");

    // Ramp of every cluster from no work to full work
    window = int'(rise / CLOCK_PERIOD) + 1 + TAIL_CYCLES;
    @(negedge i_clk);
    dpc_plant_set("v_die_min", 10.0);
    for (int c = 0; c < NC; c++) dpc_plant_workload(c, 1.0);
    start_step            = dpc_plant_get("cycle");
    result.vmin           = 10.0;
    result.min_step       = 0;
    result.low_code       = 256;
    result.cross_step     = -1;
    result.block_step     = -1;
    result.blocked_cycles = 0;
    for (int k = 0; k < window + LOADED_CYCLES; k++) begin
      @(negedge i_clk);
      steps = int'(dpc_plant_get("cycle") - start_step);
      if (k < window) begin
        v = dpc_plant_get("v_die");
        if (v < result.vmin) begin
          result.vmin     = v;
          result.min_step = steps;
        end
        for (int s = 0; s < NS; s++) begin
          if (tb_dpc.i_sns_valid[s] && int'(tb_dpc.i_sns_code[s]) < result.low_code)
            result.low_code = int'(tb_dpc.i_sns_code[s]);
          if (droop_on && result.cross_step < 0 && tb_dpc.i_sns_valid[s] &&
              int'(tb_dpc.i_sns_code[s]) <= th1)
            result.cross_step = steps;
        end
      end
      if (tb_dpc.o_issue_en != '1) begin
        result.blocked_cycles++;
        if (result.block_step < 0) result.block_step = steps + 1;
      end
    end
    result.vrun_min = dpc_plant_get("v_die_min");
    result.vloaded  = dpc_plant_get("v_die");

    for (int c = 0; c < NC; c++) dpc_plant_workload(c, 0.0);
    dpc_plant_set("workload_ramp", 0.0);
    tb_dpc.u_drv.plant_on = 0;
    tb_dpc.u_drv.sensors_plant(0);
  endtask

  // ===========================================================================
  // First-droop minimum with and without the droop path
  // ===========================================================================
  // The first droop is the lowest die voltage from the start of the ramp to
  // TAIL_CYCLES after its end. The droop path acts before the minimum when its
  // first blocked cycle is drawn no later than the step of the minimum of the
  // run without it, and only then must it raise the minimum.
  task automatic load_ramp();
    int     rise_ns;
    real    rise;
    burst_t without;
    burst_t with_droop;
    int     th1;
    string  name;

    if (!$value$plusargs("RISE_NS=%d", rise_ns)) begin
      check(0, "load_ramp needs +RISE_NS");
      return;
    end
    rise = real'(rise_ns) * 1.0e-9;
    name = $sformatf("load_ramp_%0dns", rise_ns);

    ramp_burst(rise, 0, 0, without);
    check(without.blocked_cycles == 0, "no blocked cycle without the droop path");
    check(without.low_code < 256, "sensor samples in the first droop");
    th1 = without.low_code + RAMP_DEPTH;
    ramp_burst(rise, 1, th1, with_droop);

    figure(name, "rise_ns", $sformatf("%0d", rise_ns));
    figure(name, "idle_die_v", $sformatf("%.4f", without.vidle));
    figure(name, "loaded_die_v_without", $sformatf("%.4f", without.vloaded));
    figure(name, "thresholds_codes", $sformatf(
           "%0d %0d %0d", th1, th1 - RAMP_STEP, th1 - 2 * RAMP_STEP));
    figure(name, "first_droop_min_without_v", $sformatf(
           "%.4f at step %0d", without.vmin, without.min_step));
    figure(name, "first_droop_min_with_v", $sformatf(
           "%.4f at step %0d", with_droop.vmin, with_droop.min_step));
    figure(name, "first_droop_gain_mv", $sformatf("%.2f", 1000.0 * (with_droop.vmin - without.vmin)
           ));
    figure(name, "threshold_crossed_step", $sformatf("%0d", with_droop.cross_step));
    figure(name, "first_blocked_step", $sformatf("%0d", with_droop.block_step));
    figure(name, "blocked_cycles_with", $sformatf("%0d", with_droop.blocked_cycles));
    figure(name, "run_min_v", $sformatf(
           "%.4f without, %.4f with", without.vrun_min, with_droop.vrun_min));

    check(with_droop.vidle == without.vidle, "same idle die voltage in both runs");
    check(without.vmin < without.vidle, "the ramp lowers the die voltage");
    if (with_droop.block_step >= 0 && with_droop.block_step <= without.min_step) begin
      figure(name, "response_before_minimum", "yes");
      check(with_droop.vmin > without.vmin, $sformatf(
            "first-droop minimum %.4f V with the droop path, %.4f V without",
            with_droop.vmin,
            without.vmin
            ));
    end else begin
      // Until the first blocked cycle both runs draw the same load, so the
      // minimum without the droop path is also reached with it
      figure(name, "response_before_minimum", "no");
      check(with_droop.vmin <= without.vmin, $sformatf(
            "first-droop minimum %.4f V with a late response, %.4f V without",
            with_droop.vmin,
            without.vmin
            ));
    end
  endtask

endmodule
