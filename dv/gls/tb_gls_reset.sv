// =============================================================================
// tb_gls_reset.sv : netlist leaves reset from X with known outputs
// =============================================================================

module tb_gls_reset;

  import mrm_pkg::*;
  import mrm_reg_pkg::*;
  import mrm_tb_pkg::*;

  localparam int RESET_CYCLES = 8;
  localparam int RUN_CYCLES = 400;
  localparam int CONTROL_W = 3 * NPH + 6;

  // ---------------------------------------------------------------------------
  // Clock and ports
  // ---------------------------------------------------------------------------
  logic i_clk = 1'b0;
  always #1 i_clk = ~i_clk;

  logic            i_rst_n;
  logic            i_axil_awvalid = 1'b0;
  logic            o_axil_awready;
  addr_t           i_axil_awaddr = '0;
  logic  [    2:0] i_axil_awprot = '0;
  logic            i_axil_wvalid = 1'b0;
  logic            o_axil_wready;
  data_t           i_axil_wdata = '0;
  logic  [    3:0] i_axil_wstrb = '0;
  logic            o_axil_bvalid;
  logic            i_axil_bready = 1'b0;
  logic  [    1:0] o_axil_bresp;
  logic            i_axil_arvalid = 1'b0;
  logic            o_axil_arready;
  addr_t           i_axil_araddr = '0;
  logic  [    2:0] i_axil_arprot = '0;
  logic            o_axil_rvalid;
  logic            i_axil_rready = 1'b0;
  data_t           o_axil_rdata;
  logic  [    1:0] o_axil_rresp;
  logic  [NPH-1:0] i_imon_valid = '0;
  imon_t [NPH-1:0] i_imon_data = '0;
  logic            i_verr_valid = 1'b0;
  verr_t           i_verr_data = '0;
  logic            i_vin_valid = 1'b0;
  vin_t            i_vin_data = '0;
  logic  [NPH-1:0] i_phase_ready = '0;
  logic  [NPH-1:0] i_phase_fault = '0;
  pwm_e  [NPH-1:0] o_pwm;
  logic  [NPH-1:0] o_phase_en;
  logic            o_irq;

  mrm_top u_dut (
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
      .i_imon_valid  (i_imon_valid),
      .i_imon_data   (i_imon_data),
      .i_verr_valid  (i_verr_valid),
      .i_verr_data   (i_verr_data),
      .i_vin_valid   (i_vin_valid),
      .i_vin_data    (i_vin_data),
      .i_phase_ready (i_phase_ready),
      .i_phase_fault (i_phase_fault),
      .o_pwm         (o_pwm),
      .o_phase_en    (o_phase_en),
      .o_irq         (o_irq)
  );

  // ---------------------------------------------------------------------------
  // Control outputs
  // ---------------------------------------------------------------------------
  logic [CONTROL_W-1:0] controls;
  assign controls = {
    o_pwm,
    o_phase_en,
    o_irq,
    o_axil_awready,
    o_axil_wready,
    o_axil_arready,
    o_axil_bvalid,
    o_axil_rvalid
  };

  function automatic void check_known(input string phase, input int cycle);
    check(!$isunknown(controls), $sformatf(
          "%s, cycle %0d: pwm %b phase_en %b irq %b awready %b wready %b arready %b bvalid %b rvalid %b",
          phase,
          cycle,
          o_pwm,
          o_phase_en,
          o_irq,
          o_axil_awready,
          o_axil_wready,
          o_axil_arready,
          o_axil_bvalid,
          o_axil_rvalid
          ));
  endfunction

  // Values in reset (Interface Specification, section 2)
  function automatic void check_reset_values(input int cycle);
    check(o_pwm === '0 && o_phase_en === '0 && o_irq === 1'b0, $sformatf(
          "in reset, cycle %0d: pwm %b phase_en %b irq %b", cycle, o_pwm, o_phase_en, o_irq));
    check({o_axil_awready, o_axil_wready, o_axil_arready} === 3'b000, $sformatf(
          "in reset, cycle %0d: a ready is not low", cycle));
    check({o_axil_bvalid, o_axil_rvalid} === 2'b00, $sformatf(
          "in reset, cycle %0d: a response is valid", cycle));
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int x_at_start;
    i_rst_n = 1'b0;

    #0.5;
    x_at_start = $isunknown(controls);
    note($sformatf("control outputs before the first edge: %b", controls));
    check(x_at_start,
          "no output was unknown before the first edge, so the start from X is not tested");

    for (int cycle = 1; cycle <= RESET_CYCLES; cycle++) begin
      @(negedge i_clk);
      cycle_now = cycle;
      check_known("in reset", cycle);
      check_reset_values(cycle);
    end

    i_rst_n = 1'b1;
    for (int cycle = 1; cycle <= RUN_CYCLES; cycle++) begin
      @(negedge i_clk);
      cycle_now = RESET_CYCLES + cycle;
      check_known("after reset", cycle);
    end

    $display("reset from X: %0d cycles in reset, %0d after", RESET_CYCLES, RUN_CYCLES);
    $display("%0d passed, %0d failed", pass_count, fail_count);
    if (fail_count != 0 || pass_count == 0) $fatal(1, "tb_gls_reset failed");
    $finish;
  end

endmodule
