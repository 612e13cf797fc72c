// =============================================================================
// tb_gls_dpc_reset.sv : DPC netlist leaves reset from X with known outputs
// =============================================================================

module tb_gls_dpc_reset;

  import mrm_axil_pkg::*;
  import mrm_dpc_pkg::*;
  import mrm_dpc_tb_pkg::*;

  localparam int NS = NS_MAX;
  localparam int NC = NC_MAX;
  localparam int RESET_CYCLES = 8;
  localparam int RUN_CYCLES = 400;
  localparam int CONTROL_W = NC + NC * LEVEL_W + 6;

  // ---------------------------------------------------------------------------
  // Clock and ports
  // ---------------------------------------------------------------------------
  logic i_clk = 1'b0;
  always #1 i_clk = ~i_clk;

  logic            i_rst_n;
  logic            i_axil_awvalid = 1'b0;
  logic            o_axil_awready;
  addr_t           i_axil_awaddr = '0;
  logic   [   2:0] i_axil_awprot = '0;
  logic            i_axil_wvalid = 1'b0;
  logic            o_axil_wready;
  data_t           i_axil_wdata = '0;
  logic   [   3:0] i_axil_wstrb = '0;
  logic            o_axil_bvalid;
  logic            i_axil_bready = 1'b0;
  logic   [   1:0] o_axil_bresp;
  logic            i_axil_arvalid = 1'b0;
  logic            o_axil_arready;
  addr_t           i_axil_araddr = '0;
  logic   [   2:0] i_axil_arprot = '0;
  logic            o_axil_rvalid;
  logic            i_axil_rready = 1'b0;
  data_t           o_axil_rdata;
  logic   [   1:0] o_axil_rresp;
  logic   [NS-1:0] i_sns_valid = '0;
  code_t  [NS-1:0] i_sns_code = '0;
  logic            i_tlm_valid = 1'b0;
  volt_t           i_tlm_volt = '0;
  curr_t           i_tlm_curr = '0;
  logic            i_alert = 1'b0;
  logic   [NC-1:0] o_issue_en;
  level_t [NC-1:0] o_level;
  logic            o_irq;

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

  // ---------------------------------------------------------------------------
  // Control outputs
  // ---------------------------------------------------------------------------
  logic [CONTROL_W-1:0] controls;
  assign controls = {
    o_issue_en,
    o_level,
    o_irq,
    o_axil_awready,
    o_axil_wready,
    o_axil_arready,
    o_axil_bvalid,
    o_axil_rvalid
  };

  function automatic void check_known(input string phase, input int cycle);
    check(!$isunknown(controls), $sformatf(
          "%s, cycle %0d: issue_en %b level %h irq %b awready %b wready %b arready %b bvalid %b rvalid %b",
          phase,
          cycle,
          o_issue_en,
          o_level,
          o_irq,
          o_axil_awready,
          o_axil_wready,
          o_axil_arready,
          o_axil_bvalid,
          o_axil_rvalid
          ));
  endfunction

  // Fail-open values in reset (DPC Interface Specification, section 6)
  function automatic void check_reset_values(input string phase, input int cycle);
    check(o_issue_en === '1 && o_level === '0 && o_irq === 1'b0, $sformatf(
          "%s, cycle %0d: issue_en %b level %h irq %b", phase, cycle, o_issue_en, o_level, o_irq));
  endfunction

  function automatic void check_bus_idle(input int cycle);
    check({o_axil_awready, o_axil_wready, o_axil_arready} === 3'b000, $sformatf(
          "in reset, cycle %0d: a ready is not low", cycle));
    check({o_axil_bvalid, o_axil_rvalid} === 2'b00, $sformatf(
          "in reset, cycle %0d: a response is valid", cycle));
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // After reset CTRL.EN is low, so the throttle stays OFF and the outputs keep
  // their fail-open values while the bus and the sensors are idle.
  initial begin
    int x_at_start;
    i_rst_n = 1'b0;

    #0.5;
    x_at_start = $isunknown(controls);
    note($sformatf("control outputs before the first edge: %h", controls));
    check(x_at_start,
          "no output was unknown before the first edge, so the start from X is not tested");

    for (int cycle = 1; cycle <= RESET_CYCLES; cycle++) begin
      @(negedge i_clk);
      cycle_now = cycle;
      check_known("in reset", cycle);
      check_reset_values("in reset", cycle);
      check_bus_idle(cycle);
    end

    i_rst_n = 1'b1;
    for (int cycle = 1; cycle <= RUN_CYCLES; cycle++) begin
      @(negedge i_clk);
      cycle_now = RESET_CYCLES + cycle;
      check_known("after reset", cycle);
      check_reset_values("after reset", cycle);
    end

    $display("reset from X: %0d cycles in reset, %0d after", RESET_CYCLES, RUN_CYCLES);
    $display("%0d passed, %0d failed", pass_count, fail_count);
    if (fail_count != 0 || pass_count == 0) $fatal(1, "tb_gls_dpc_reset failed");
    $finish;
  end

endmodule
