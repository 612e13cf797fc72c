// =============================================================================
// mrm_dpc_tests_random.sv : DPC random traffic and mode changes
// =============================================================================

module mrm_dpc_tests_random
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
  localparam int RUN_CYCLES = 300_000;

  function automatic bit own_test(input string name);
    return name == "random";
  endfunction

  task automatic run(input string name);
    random_run();
  endtask

  // ---------------------------------------------------------------------------
  // Random configuration writes, mostly in range
  // ---------------------------------------------------------------------------
  task automatic random_write();
    addr_t addr;
    data_t data;
    logic [1:0] resp;
    bit aborted;
    int th1;
    int th2;

    case (random_below(
        16
    ))
      0: begin
        addr = DA_CTRL;
        data = data_t'(random_below(64) | (random_below(4) != 0));
      end
      1: begin
        th1  = random_range(60, 150);
        th2  = random_range(40, th1);
        addr = DA_THRESH;
        data = tb_dpc.u_lib.thresh_word(th1, th2, random_range(20, th2));
      end
      2: begin
        addr = DA_CLASS_MAP;
        data = random32();
      end
      3: begin
        addr = DA_AVG_K;
        data = data_t'((random_range(0, 20) << AVG_K_LONG_LO) | random_range(0, 20));
      end
      4: begin
        addr = DA_CEIL_BASE + addr_t'(4 * random_below(NCLASS));
        data = data_t'(random_range(0, 256));
      end
      5: begin
        addr = tb_dpc.u_lib.a_cluster(random_below(NC));
        data = tb_dpc.u_lib.cluster_word(random_below(256),
                                         (random_below(4) == 0) ? random_range(0, 256) : 0);
      end
      6: begin
        addr = DA_SEV_LEVEL1 + addr_t'(4 * random_below(3));
        data = data_t'(random_range(0, 256));
      end
      7: begin
        addr = DA_RELEASE;
        data = tb_dpc.u_lib.release_word(random_range(1, 64), random_range(1, 64));
      end
      8: begin
        addr = DA_HOLD;
        data = data_t'(random_range(0, 500));
      end
      9: begin
        addr = (random_below(2) == 0) ? DA_PL1_LIMIT : DA_PL2_LIMIT;
        data = data_t'(random_range(3000, 40000));
      end
      10: begin
        addr = DA_PL1_KP + addr_t'(4 * random_below(2)) + ((random_below(2) == 0) ? 0 : 12'hC);
        data = data_t'(random_range(0, 2048));
      end
      11: begin
        addr = DA_ICC_LIMIT + addr_t'(4 * random_below(3));
        data = data_t'(random_range(0, 4096));
      end
      12: begin
        addr = DA_STALE_CFG;
        data = data_t'((random_below(4) << STALE_SEV_LO) | random_range(0, 300));
      end
      13: begin
        addr = (random_below(2) == 0) ? DA_TLM_TIMEOUT : DA_SAFE_DEMAND;
        data = data_t'(random_range(0, 4096));
      end
      14: begin
        addr = (random_below(2) == 0) ? DA_CAUSE : DA_IRQ_EN;
        data = random32();
      end
      default: begin
        addr = (random_below(2) == 0) ? DA_PEAK_CURR :
            DA_BLOCKED_BASE + addr_t'(random_below(1024));
        data = random32();
      end
    endcase
    tb_dpc.u_axi.write_raw(addr, data, (random_below(8) == 0) ? 4'(random_below(16)) : 4'hF, resp,
                           aborted);
  endtask

  task automatic random_read();
    data_t data;
    logic [1:0] resp;
    bit aborted;
    tb_dpc.u_axi.read_raw(addr_t'(4 * random_below(176)), data, resp, aborted);
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic random_run();
    bit use_plant;
    longint stop;

    use_plant = tb_dpc.seed % 2;
    tb_dpc.u_lib.wr(DA_SNS_EN, 32'hFF);
    tb_dpc.u_lib.wr(DA_CTRL, 32'h3F);
    tb_dpc.u_lib.wr(DA_THRESH, tb_dpc.u_lib.thresh_word(140, 130, 120));
    for (int c = 0; c < NC; c++)
      tb_dpc.u_lib.wr(tb_dpc.u_lib.a_cluster(c), tb_dpc.u_lib.cluster_word(
                      1 << tb_dpc.u_lib.region_sensor(c), 0));
    if (use_plant) begin
      for (int c = 0; c < NC; c++) dpc_plant_workload(c, real'(random_below(101)) / 100.0);
      dpc_plant_set("settle", 0.0);
      tb_dpc.u_drv.plant_on = 1;
      tb_dpc.u_drv.sensors_plant(1);
      tb_dpc.u_drv.tlm_from_plant = 1;
    end else begin
      tb_dpc.u_drv.sensors_set(150, 1);
      tb_dpc.u_drv.tlm_periodic(random_range(40, 400), 16'h1800, 16'h0800, random_below(200));
    end

    tb_dpc.u_lib.results_start();
    stop = tb_dpc.cycle + RUN_CYCLES;
    fork
      while (tb_dpc.cycle < stop) begin
        tb_dpc.u_lib.wait_cycles(random_below(200));
        random_write();
      end
      while (tb_dpc.cycle < stop) begin
        tb_dpc.u_lib.wait_cycles(random_below(100));
        random_read();
      end
      while (tb_dpc.cycle < stop) begin
        tb_dpc.u_lib.wait_cycles(random_range(1, 400));
        case (random_below(
            6
        ))
          0: tb_dpc.u_drv.alert_set(random_below(2));
          1:
          if (use_plant) dpc_plant_workload(random_below(NC), real'(random_below(101)) / 100.0);
          else tb_dpc.u_drv.tlm_values(random_range(16'h1400, 16'h1C00), random_below(16'h4000));
          2:
          if (!use_plant) begin
            int sensor;
            sensor = random_below(NS);
            tb_dpc.u_drv.sensor_set(sensor, random_range(80, 160), random_below(8) != 0);
          end
          3:
          if (use_plant)
            for (int c = 0; c < NC; c++) dpc_plant_workload(c, (random_below(2) == 0) ? 0.0 : 1.0);
          else
            tb_dpc.u_drv.tlm_periodic(random_range(10, 400), 16'h1800, random_below(16'h4000),
                                      random_below(100));
          4: if (!use_plant) tb_dpc.u_drv.sensors_set(150, 1);
          default: ;
        endcase
      end
    join
    tb_dpc.u_drv.alert_set(0);
    tb_dpc.u_lib.results_stop();
    figure("random", "mode", use_plant ? "plant" : "direct");
    figure("random", "updates_read", $sformatf("%0d", tb_dpc.u_lib.results_read));
    figure("random", "bus_writes_reads", $sformatf(
           "%0d %0d", tb_dpc.u_axi.write_count, tb_dpc.u_axi.read_count));
  endtask

endmodule
