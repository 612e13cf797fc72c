// =============================================================================
// sim_axil_slave.sv : bus slave properties under random stimulus
// =============================================================================

module sim_axil_slave;
  import mrm_reg_pkg::*;

  localparam int CYCLES = 200_000;
  localparam int NPROP = 11;
  localparam string PROP_NAME[NPROP] = '{
      "a_write_single",
      "a_write_request",
      "a_write_response",
      "a_write_progress",
      "a_read_single",
      "a_read_request",
      "a_read_response",
      "a_read_progress",
      "a_b_hold",
      "a_r_hold",
      "a_reset_idle"
  };

  logic        clk;
  logic        rst_n;
  logic        awvalid;
  addr_t       awaddr;
  logic  [2:0] awprot;
  logic        wvalid;
  data_t       wdata;
  logic  [3:0] wstrb;
  logic        bready;
  logic        arvalid;
  addr_t       araddr;
  logic  [2:0] arprot;
  logic        rready;
  logic        wr_go;
  logic  [1:0] wr_resp;
  logic        rd_go;
  data_t       rd_data;
  logic  [1:0] rd_resp;

  initial clk = 1'b0;
  always #1 clk = !clk;

  fv_axil_slave u_fv (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(awvalid),
      .i_awaddr (awaddr),
      .i_awprot (awprot),
      .i_wvalid (wvalid),
      .i_wdata  (wdata),
      .i_wstrb  (wstrb),
      .i_bready (bready),
      .i_arvalid(arvalid),
      .i_araddr (araddr),
      .i_arprot (arprot),
      .i_rready (rready),
      .i_wr_go  (wr_go),
      .i_wr_resp(wr_resp),
      .i_rd_go  (rd_go),
      .i_rd_data(rd_data),
      .i_rd_resp(rd_resp)
  );

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // The master does not keep to the bus rules either, since the slave must
  // hold its own rules whatever the master does.
  initial begin
    rst_n = 1'b0;
    {awvalid, wvalid, arvalid, bready, rready, wr_go, rd_go} = '0;
    repeat (3) @(negedge clk);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      rst_n   = ($urandom % 2000) != 0;
      awvalid = ($urandom % 3) == 0;
      awaddr  = addr_t'($urandom);
      awprot  = 3'($urandom);
      wvalid  = ($urandom % 3) == 0;
      wdata   = $urandom;
      wstrb   = 4'($urandom);
      bready  = ($urandom % 4) != 0;
      arvalid = ($urandom % 3) == 0;
      araddr  = addr_t'($urandom);
      arprot  = 3'($urandom);
      rready  = ($urandom % 4) != 0;
      wr_go   = ($urandom % 3) == 0;
      wr_resp = 2'($urandom);
      rd_go   = ($urandom % 3) == 0;
      rd_data = $urandom;
      rd_resp = 2'($urandom);
      @(negedge clk);
    end
    rst_n = 1'b1;
    repeat (20) @(negedge clk);
    report();
  end

  // ---------------------------------------------------------------------------
  // Summary
  // ---------------------------------------------------------------------------
  task automatic report();
    int passed;
    int failed;

    passed = 0;
    failed = 0;
    for (int k = 0; k < NPROP; k++) begin
      if (u_fv.fails[k] == 0 && u_fv.hits[k] != 0) begin
        passed++;
        $display("PASS %s %0d attempts", PROP_NAME[k], u_fv.hits[k]);
      end else begin
        failed++;
        $display("FAIL %s %0d attempts, %0d failures", PROP_NAME[k], u_fv.hits[k], u_fv.fails[k]);
      end
    end

    if (failed != 0) begin
      $fatal(1, "%0d passed, %0d failed", passed, failed);
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish(0);
  endtask

endmodule
