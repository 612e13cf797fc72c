// =============================================================================
// tb_dpc_top.sv : DPC top-level testbench with the C model and plant
// =============================================================================

module tb_dpc
  import mrm_dpc_pkg::*;
#(
    parameter int NS = NS_MAX,
    parameter int NC = NC_MAX
);

  import mrm_axil_pkg::*;
  import mrm_dpc_reg_pkg::*;
  import mrm_dpc_dpi_pkg::*;
  import mrm_dpc_tb_pkg::*;
  import mrm_bench_pkg::read_seed;
  import mrm_bench_pkg::end_run;

  // ---------------------------------------------------------------------------
  // Clock, reset and cycle count
  // ---------------------------------------------------------------------------
  logic   i_clk;
  logic   i_rst_n;
  longint cycle = 0;

  initial i_clk = 1'b0;
  always #1 i_clk = ~i_clk;
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    cycle_now = cycle + 1;
  end

  // ---------------------------------------------------------------------------
  // Block ports
  // ---------------------------------------------------------------------------
  logic            i_axil_awvalid;
  logic            o_axil_awready;
  addr_t           i_axil_awaddr;
  logic   [   2:0] i_axil_awprot;
  logic            i_axil_wvalid;
  logic            o_axil_wready;
  data_t           i_axil_wdata;
  logic   [   3:0] i_axil_wstrb;
  logic            o_axil_bvalid;
  logic            i_axil_bready;
  logic   [   1:0] o_axil_bresp;
  logic            i_axil_arvalid;
  logic            o_axil_arready;
  addr_t           i_axil_araddr;
  logic   [   2:0] i_axil_arprot;
  logic            o_axil_rvalid;
  logic            i_axil_rready;
  data_t           o_axil_rdata;
  logic   [   1:0] o_axil_rresp;
  logic   [NS-1:0] i_sns_valid;
  code_t  [NS-1:0] i_sns_code;
  logic            i_tlm_valid;
  volt_t           i_tlm_volt;
  curr_t           i_tlm_curr;
  logic            i_alert;
  logic   [NC-1:0] o_issue_en;
  level_t [NC-1:0] o_level;
  logic            o_irq;

  // The netlist is built at NS_MAX and NC_MAX and has no parameters
`ifdef GATE_LEVEL
  mrm_dpc_top u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_awprot (i_axil_awprot),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (o_axil_wready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .o_axil_bresp  (o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr (i_axil_araddr),
      .i_axil_arprot (i_axil_arprot),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .i_sns_valid   (i_sns_valid),
      .i_sns_code    (i_sns_code),
      .i_tlm_valid   (i_tlm_valid),
      .i_tlm_volt    (i_tlm_volt),
      .i_tlm_curr    (i_tlm_curr),
      .i_alert       (i_alert),
      .o_issue_en    (o_issue_en),
      .o_level       (o_level),
      .o_irq         (o_irq)
  );
`else
  mrm_dpc_top #(
      .NS(NS),
      .NC(NC)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_awprot (i_axil_awprot),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (o_axil_wready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .o_axil_bresp  (o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr (i_axil_araddr),
      .i_axil_arprot (i_axil_arprot),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .i_sns_valid   (i_sns_valid),
      .i_sns_code    (i_sns_code),
      .i_tlm_valid   (i_tlm_valid),
      .i_tlm_volt    (i_tlm_volt),
      .i_tlm_curr    (i_tlm_curr),
      .i_alert       (i_alert),
      .o_issue_en    (o_issue_en),
      .o_level       (o_level),
      .o_irq         (o_irq)
  );
`endif

  // ---------------------------------------------------------------------------
  // Checkers
  // ---------------------------------------------------------------------------
  mrm_dpc_model_checker #(
      .NS(NS),
      .NC(NC)
  ) u_model (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (o_axil_wready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .o_axil_bresp  (o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr (i_axil_araddr),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .i_sns_valid   (i_sns_valid),
      .i_sns_code    (i_sns_code),
      .i_tlm_valid   (i_tlm_valid),
      .i_tlm_volt    (i_tlm_volt),
      .i_tlm_curr    (i_tlm_curr),
      .i_alert       (i_alert),
      .o_issue_en    (o_issue_en),
      .o_level       (o_level),
      .o_irq         (o_irq)
  );

  mrm_dpc_port_checker #(
      .NC(NC)
  ) u_ports (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (o_axil_wready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .o_axil_bresp  (o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .o_issue_en    (o_issue_en),
      .o_level       (o_level),
      .o_irq         (o_irq)
  );

  mrm_dpc_cover #(
      .NS(NS),
      .NC(NC)
  ) u_cover (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr (i_axil_awaddr),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .o_axil_bresp  (o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr (i_axil_araddr),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .o_level       (o_level)
  );

  // ---------------------------------------------------------------------------
  // Bus master, drivers and tests
  // ---------------------------------------------------------------------------
  mrm_axil_master #(
      .BUS_STREAM    (STREAM_BUS),
      .ABORT_ON_RESET(1'b1)
  ) u_axi (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .o_awvalid(i_axil_awvalid),
      .i_awready(o_axil_awready),
      .o_awaddr (i_axil_awaddr),
      .o_awprot (i_axil_awprot),
      .o_wvalid (i_axil_wvalid),
      .i_wready (o_axil_wready),
      .o_wdata  (i_axil_wdata),
      .o_wstrb  (i_axil_wstrb),
      .i_bvalid (o_axil_bvalid),
      .o_bready (i_axil_bready),
      .i_bresp  (o_axil_bresp),
      .o_arvalid(i_axil_arvalid),
      .i_arready(o_axil_arready),
      .o_araddr (i_axil_araddr),
      .o_arprot (i_axil_arprot),
      .i_rvalid (o_axil_rvalid),
      .o_rready (i_axil_rready),
      .i_rdata  (o_axil_rdata),
      .i_rresp  (o_axil_rresp)
  );

  mrm_dpc_drivers #(
      .NS(NS),
      .NC(NC)
  ) u_drv (
      .i_clk      (i_clk),
      .i_issue_en (o_issue_en),
      .o_sns_valid(i_sns_valid),
      .o_sns_code (i_sns_code),
      .o_tlm_valid(i_tlm_valid),
      .o_tlm_volt (i_tlm_volt),
      .o_tlm_curr (i_tlm_curr),
      .o_alert    (i_alert)
  );

  mrm_dpc_test_lib #(
      .NS(NS),
      .NC(NC)
  ) u_lib (
      .i_clk  (i_clk),
      .o_rst_n(i_rst_n)
  );

  mrm_dpc_tests_regs #(
      .NS(NS),
      .NC(NC)
  ) u_regs (
      .i_clk(i_clk)
  );

  mrm_dpc_tests_droop #(
      .NS(NS),
      .NC(NC)
  ) u_droop (
      .i_clk(i_clk)
  );

  mrm_dpc_tests_cap #(
      .NS(NS),
      .NC(NC)
  ) u_cap (
      .i_clk(i_clk)
  );

  mrm_dpc_tests_throttle #(
      .NS(NS),
      .NC(NC)
  ) u_thr (
      .i_clk(i_clk)
  );

  mrm_dpc_tests_random #(
      .NS(NS),
      .NC(NC)
  ) u_random (
      .i_clk(i_clk)
  );

  mrm_dpc_tests_ramp #(
      .NS(NS),
      .NC(NC)
  ) u_ramp (
      .i_clk(i_clk)
  );

  mrm_dpc_tests_size #(
      .NS(NS),
      .NC(NC)
  ) u_size (
      .i_clk(i_clk)
  );

  mrm_dpc_tests_cover #(
      .NS(NS),
      .NC(NC)
  ) u_tests_cover (
      .i_clk(i_clk)
  );

  // ---------------------------------------------------------------------------
  // Test selection, watchdog and summary
  // ---------------------------------------------------------------------------
  string  test_name;
  int     seed;
  longint budget;
  bit     finished = 0;

  function automatic longint default_budget(input string name);
    case (name)
      "pl1":    return 3_000_000;
      "pl2":    return 2_000_000;
      "dp4":    return 10_000_000;
      "dp3":    return 4_000_000;
      "dp5":    return 1_000_000;
      "random": return 1_000_000;
      default:  return 1_000_000;
    endcase
  endfunction

  task automatic finish_test();
    if (finished) return;
    finished = 1;
    u_model.report(test_name);
    $display("test %s seed %0d: %0d cycles", test_name, seed, cycle);
    end_run(test_name);
  endtask

  always @(posedge i_clk) begin
    if (budget > 0 && cycle >= budget) begin
      check(0, $sformatf("watchdog: test %s ran past %0d cycles", test_name, budget));
      finish_test();
    end
  end

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "none";
    budget = default_budget(test_name);
    if (!read_seed(seed)) finish_test();
    seed_random(seed);
    dpc_ref_reset(NS, NC);
    dpc_plant_init(NS, NC, seed);
    u_axi.draw_timing();
    $display("test %s seed %0d budget %0d cycles, bus delay up to %0d, ready %0d%%, NS %0d NC %0d",
             test_name, seed, budget, u_axi.max_valid_delay, u_axi.ready_percent, NS, NC);

    u_lib.reset_dut(8);
    if (u_regs.own_test(test_name)) u_regs.run(test_name);
    else if (u_droop.own_test(test_name)) u_droop.run(test_name);
    else if (u_cap.own_test(test_name)) u_cap.run(test_name);
    else if (u_thr.own_test(test_name)) u_thr.run(test_name);
    else if (u_random.own_test(test_name)) u_random.run(test_name);
    else if (u_ramp.own_test(test_name)) u_ramp.run(test_name);
    else if (u_size.own_test(test_name)) u_size.run(test_name);
    else if (u_tests_cover.own_test(test_name)) u_tests_cover.run(test_name);
    else check(0, $sformatf("unknown test %s", test_name));
    u_lib.wait_cycles(50);
    finish_test();
  end

endmodule
