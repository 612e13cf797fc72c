// =============================================================================
// mrm_dpc_test_lib.sv : DPC register access, set-up and measurements
// =============================================================================

module mrm_dpc_test_lib
  import mrm_axil_pkg::*;
  import mrm_dpc_pkg::*;
  import mrm_dpc_reg_pkg::*;
  import mrm_dpc_tb_pkg::*;
#(
    parameter int NS = NS_MAX,
    parameter int NC = NC_MAX
) (
    input  logic i_clk,
    output logic o_rst_n
);

  longint cycle_r = 0;
  always @(posedge i_clk) cycle_r <= cycle_r + 1;

  initial o_rst_n = 1'b0;

  // ---------------------------------------------------------------------------
  // Time and reset
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(input longint count);
    repeat (count) @(posedge i_clk);
  endtask

  task automatic assert_reset();
    @(posedge i_clk);
    o_rst_n <= 1'b0;
  endtask

  // Returns the edge r at which the reset input is first sampled high
  task automatic release_reset(output longint release_edge);
    @(posedge i_clk);
    o_rst_n <= 1'b1;
    @(posedge i_clk);
    release_edge = cycle_r;
  endtask

  task automatic reset_dut(input int cycles = 8);
    longint release_edge;
    assert_reset();
    wait_cycles(cycles);
    release_reset(release_edge);
    wait_cycles(4);
  endtask

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  task automatic wr(input addr_t addr, input data_t data);
    tb_dpc.u_axi.write(addr, data, 4'hF, RESP_OKAY);
  endtask

  task automatic wr_expect(input addr_t addr, input data_t data, input logic [1:0] resp,
                           input logic [3:0] strb = 4'hF);
    tb_dpc.u_axi.write(addr, data, strb, resp);
  endtask

  task automatic rd(input addr_t addr, output data_t data);
    tb_dpc.u_axi.read(addr, RESP_OKAY, data);
  endtask

  task automatic rd_expect(input addr_t addr, input logic [1:0] resp, output data_t data);
    tb_dpc.u_axi.read(addr, resp, data);
  endtask

  task automatic rd_check(input addr_t addr, input data_t expected, input string what,
                          input data_t mask = '1);
    data_t data;
    tb_dpc.u_axi.read(addr, RESP_OKAY, data);
    check((data & mask) == (expected & mask), $sformatf(
          "%s (0x%03h) read 0x%08h, expected 0x%08h mask 0x%08h", what, addr, data, expected, mask
          ));
  endtask

  function automatic addr_t a_offset(input int sensor);
    return DA_OFFSET_BASE + addr_t'(4 * sensor);
  endfunction

  function automatic addr_t a_cluster(input int cluster);
    return DA_CLUSTER_BASE + addr_t'(4 * cluster);
  endfunction

  function automatic addr_t a_ceil(input int class_index);
    return DA_CEIL_BASE + addr_t'(4 * class_index);
  endfunction

  function automatic addr_t a_sns_stat(input int sensor);
    return DA_SNS_STAT_BASE + addr_t'(4 * sensor);
  endfunction

  function automatic addr_t a_level(input int cluster);
    return DA_LEVEL_BASE + addr_t'(4 * cluster);
  endfunction

  function automatic addr_t a_blocked_lo(input int cluster);
    return DA_BLOCKED_BASE + addr_t'(8 * cluster);
  endfunction

  function automatic data_t thresh_word(input int th1, input int th2, input int th3);
    return data_t'((th3 << 16) | (th2 << 8) | th1);
  endfunction

  function automatic data_t release_word(input int step, input int interval);
    return data_t'((interval << 16) | step);
  endfunction

  function automatic data_t cluster_word(input int mask, input int floor_level);
    return data_t'((floor_level << 16) | mask);
  endfunction

  task automatic rd64(input addr_t low_addr, output longint unsigned value);
    data_t low;
    data_t high;
    rd(low_addr, low);
    rd(low_addr + 4, high);
    value = {high, low};
  endtask

  // ---------------------------------------------------------------------------
  // Common set-ups
  // ---------------------------------------------------------------------------
  // Sensor of the region of a cluster, as the plant places them
  function automatic int region_sensor(input int cluster);
    return cluster * NS / NC;
  endfunction

  function automatic int region_cluster(input int sensor);
    return sensor * NC / NS;
  endfunction

  // Every sensor enabled, each cluster watching the sensor of its own region
  task automatic droop_setup(input int th1, input int th2, input int th3);
    wr(DA_SNS_EN, data_t'((1 << NS) - 1));
    wr(DA_THRESH, thresh_word(th1, th2, th3));
    for (int c = 0; c < NC; c++) wr(a_cluster(c), cluster_word(1 << region_sensor(c), 0));
  endtask

  task automatic release_setup(input int hold, input int step, input int interval);
    wr(DA_HOLD, data_t'(hold));
    wr(DA_RELEASE, release_word(step, interval));
  endtask

  // Levels of every cluster equal to the given value, or -1 when they differ
  function automatic int common_level();
    for (int c = 1; c < NC; c++) if (tb_dpc.o_level[c] != tb_dpc.o_level[0]) return -1;
    return int'(tb_dpc.o_level[0]);
  endfunction

  task automatic wait_level(input int cluster, input int level, input longint limit,
                            output bit reached);
    longint waited;
    waited  = 0;
    reached = 0;
    while (waited < limit) begin
      @(posedge i_clk);
      waited++;
      if (tb_dpc.o_level[cluster] == level_t'(level)) begin
        reached = 1;
        break;
      end
    end
  endtask

  task automatic wait_all_level(input int level, input longint limit, output bit reached);
    longint waited;
    waited  = 0;
    reached = 0;
    while (waited < limit) begin
      @(posedge i_clk);
      waited++;
      if (common_level() == level) begin
        reached = 1;
        break;
      end
    end
  endtask

  // Throttle state as STATUS reports it
  task automatic read_state(output int state);
    data_t data;
    rd(DA_STATUS, data);
    state = int'(data[STATUS_STATE_LO+:2]);
  endtask

  // ---------------------------------------------------------------------------
  // Results of every cap update, read over the bus
  // ---------------------------------------------------------------------------
  // Each read is compared with the model by the model checker, so reading the
  // results after every commit compares every committed update.
  bit results_on = 0;
  int results_read = 0;
  addr_t result_regs[] = '{
      DA_UPDATES,
      DA_POWER,
      DA_AVG_SHORT,
      DA_AVG_LONG,
      DA_CAP_DEMAND,
      DA_PL1_DEMAND,
      DA_PL2_DEMAND,
      DA_ICC_DEMAND,
      DA_DMAX,
      DA_ENERGY_LO,
      DA_ENERGY_HI
  };

  task automatic results_reader();
    int seen;
    data_t data;
    seen = tb_dpc.u_model.commits_seen;
    while (results_on) begin
      @(posedge i_clk);
      if (tb_dpc.u_model.commits_seen != seen) begin
        seen = tb_dpc.u_model.commits_seen;
        foreach (result_regs[r]) rd(result_regs[r], data);
        results_read++;
      end
    end
  endtask

  task automatic results_start();
    results_on = 1;
    fork
      results_reader();
    join_none
  endtask

  task automatic results_stop();
    results_on = 0;
    wait_cycles(200);
  endtask

endmodule
