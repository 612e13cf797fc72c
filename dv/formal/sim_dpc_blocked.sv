// =============================================================================
// sim_dpc_blocked.sv : blocked-count snapshot reads under random traffic
// =============================================================================

module sim_dpc_blocked;
  import mrm_axil_pkg::*;
  import mrm_dpc_pkg::*;
  import mrm_dpc_reg_pkg::*;

  localparam int CYCLES = 200_000;
  localparam int NPROP = 4;
  localparam int NC = 2;
  localparam int HALF_W = BLOCKED_W / 2;
  localparam string PROP_NAME[NPROP] = '{"a_low", "a_pair", "a_count", "a_helper"};

  typedef logic [HALF_W-1:0] half_t;

  logic              clk;
  logic              rst_n;
  thr_cfg_t          cfg;
  sev_t     [NC-1:0] sev;
  level_t   [NC-1:0] cap_level;
  logic              wr_req;
  addr_t             wr_addr;
  data_t             wr_data;
  logic     [   3:0] wr_strb;
  logic              rd_req;
  addr_t             rd_addr;

  initial clk = 1'b0;
  always #1 clk = !clk;

  fv_dpc_blocked #(
      .NC(NC)
  ) u_fv (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_cluster_sev(sev),
      .i_cap_level  (cap_level),
      .i_alert      (1'b0),
      .i_wr_req     (wr_req),
      .i_wr_addr    (wr_addr),
      .i_wr_data    (wr_data),
      .i_wr_strb    (wr_strb),
      .i_rd_req     (rd_req),
      .i_rd_addr    (rd_addr)
  );

  // ---------------------------------------------------------------------------
  // Counts near a carry
  // ---------------------------------------------------------------------------
  // A carry out of the low word needs 2^32 blocked cycles, so both counts, the
  // the one of the unit, its own check and the one of the wrapper, are moved to just below a
  // carry of the low word (cluster 0) and of the whole count (cluster 1).
  half_t [NC-1:0] low;
  half_t [NC-1:0] high;

  task automatic near_carry();
    low[0]  = half_t'(32'hFFFF_FF00 - $urandom % 512);
    high[0] = half_t'($urandom);
    low[1]  = half_t'(32'hFFFF_FF00 - $urandom % 512);
    high[1] = '1;
    force u_fv.u_throttle.blocked_lo_r = low;
    force u_fv.u_throttle.blocked_hi_r = high;
    force u_fv.count_r = {{high[1], low[1]}, {high[0], low[0]}};
    force u_fv.u_throttle.blocked_expect_r = {{high[1], low[1]}, {high[0], low[0]}};
    #0;
    release u_fv.u_throttle.blocked_lo_r;
    release u_fv.u_throttle.blocked_hi_r;
    release u_fv.count_r;
    release u_fv.u_throttle.blocked_expect_r;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Reads favour the low and high words of both clusters, in pairs, alone and
  // out of order, and writes go anywhere.
  function automatic addr_t draw_read();
    unique case ($urandom % 8)
      0, 1, 2: return addr_t'(12'h200 + 8 * ($urandom % NC));
      3, 4, 5: return addr_t'(12'h204 + 8 * ($urandom % NC));
      6: return addr_t'(12'h200 + $urandom % 16);
      default: return addr_t'($urandom);
    endcase
  endfunction

  initial begin
    rst_n                                                = 1'b0;
    cfg                                                  = '0;
    cfg.lvl1                                             = 9'd64;
    cfg.lvl2                                             = 9'd128;
    cfg.lvl3                                             = 9'd256;
    cfg.hold                                             = 16'd4;
    cfg.release_step                                     = 9'd16;
    cfg.release_interval                                 = 16'd2;
    sev                                                  = '0;
    cap_level                                            = '0;
    {wr_req, wr_addr, wr_data, wr_strb, rd_req, rd_addr} = '0;
    repeat (3) @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      rst_n = ($urandom % 30000) != 0;
      if ($urandom % 500 == 0) begin
        cfg.en = ($urandom % 8) != 0;
      end
      for (int c = 0; c < NC; c++) begin
        if ($urandom % 200 == 0) sev[c] = sev_t'($urandom);
        if ($urandom % 150 == 0) cap_level[c] = level_t'($urandom % (LEVEL_MAX + 1));
        if ($urandom % 900 == 0) cfg.floor_level[c] = level_t'($urandom % (LEVEL_MAX + 1));
      end
      rd_req  = ($urandom % 3) == 0;
      rd_addr = draw_read();
      wr_req  = ($urandom % 10) == 0;
      wr_addr = addr_t'(($urandom % 2) ? 12'h200 + $urandom % 32 : $urandom);
      wr_data = data_t'($urandom);
      wr_strb = 4'($urandom);

      // Done once the inputs are set, because Verilator evaluated the register
      // file on half-set inputs at the zero delay of the force and flagged a
      // unique case
      if (cycle % 20000 == 100) begin
        near_carry();
      end
      @(negedge clk);
    end
    rst_n  = 1'b1;
    rd_req = 1'b0;
    wr_req = 1'b0;
    repeat (4) @(negedge clk);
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
