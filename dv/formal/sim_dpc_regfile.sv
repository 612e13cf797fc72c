// =============================================================================
// sim_dpc_regfile.sv : refused writes and threshold order under random writes
// =============================================================================

module sim_dpc_regfile;
  import mrm_axil_pkg::*;
  import mrm_dpc_pkg::*;
  import mrm_dpc_reg_pkg::*;

  localparam int CYCLES = 200_000;
  localparam int NPROP = 3;
  localparam string PROP_NAME[NPROP] = '{"a_keep", "a_order", "a_thresh"};

  // Words that refuse some values, read-only words and words outside the map
  localparam int NWORD = 16;
  localparam addr_t WORDS[NWORD] = '{
      12'h018,
      12'h018,
      12'h01C,
      12'h024,
      12'h02C,
      12'h034,
      12'h040,
      12'h04C,
      12'h050,
      12'h054,
      12'h078,
      12'h0C0,
      12'h000,
      12'h104,
      12'h200,
      12'h07C
  };

  logic                               clk;
  logic                               rst_n;
  logic                               wr_req;
  addr_t                              wr_addr;
  data_t                              wr_data;
  logic     [       3:0]              wr_strb;
  logic                               rd_req;
  addr_t                              rd_addr;
  cause_t                             cause_set;
  logic     [NS_MAX-1:0]              sns_stale;
  corr_t    [NS_MAX-1:0]              min_code;
  logic     [NS_MAX-1:0][EVENT_W-1:0] sns_events;
  energy_t                            energy;
  level_t   [NC_MAX-1:0]              level;
  blocked_t [NC_MAX-1:0]              blocked;

  initial clk = 1'b0;
  always #1 clk = !clk;

  fv_dpc_regfile u_fv (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_wr_req    (wr_req),
      .i_wr_addr   (wr_addr),
      .i_wr_data   (wr_data),
      .i_wr_strb   (wr_strb),
      .i_rd_req    (rd_req),
      .i_rd_addr   (rd_addr),
      .i_cause_set (cause_set),
      .i_state     (DPC_OFF),
      .i_alert     (1'b0),
      .i_tlm_stale (1'b0),
      .i_sns_stale (sns_stale),
      .i_min_code  (min_code),
      .i_sns_events(sns_events),
      .i_energy    (energy),
      .i_level     (level),
      .i_blocked   (blocked)
  );

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Values are often small, so that range checks and the threshold order go
  // both ways, and the strobes are often partial.
  function automatic data_t draw_data();
    unique case ($urandom % 4)
      0: return data_t'($urandom % 512);
      1: return data_t'({8'($urandom % 4), 8'($urandom % 4), 8'($urandom % 4), 8'($urandom % 4)});
      2: return data_t'({$urandom % 2, 16'($urandom % 3)} << 16) | data_t'($urandom % 300);
      default: return data_t'($urandom);
    endcase
  endfunction

  initial begin
    rst_n                                                           = 1'b0;
    {wr_req, wr_addr, wr_data, wr_strb, rd_req, rd_addr, cause_set} = '0;
    sns_stale                                                       = '0;
    min_code                                                        = '0;
    sns_events                                                      = '0;
    energy                                                          = '0;
    level                                                           = '0;
    blocked                                                         = '0;
    repeat (3) @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      rst_n = ($urandom % 20000) != 0;
      wr_req = ($urandom % 2) == 0;
      wr_addr   = ($urandom % 8 == 0) ? addr_t'($urandom) : WORDS[$urandom % NWORD] | addr_t'($urandom % 4);
      wr_data = draw_data();
      wr_strb = ($urandom % 2) ? 4'hF : 4'($urandom);
      rd_req = ($urandom % 4) == 0;
      rd_addr = addr_t'($urandom);
      cause_set = ($urandom % 8 == 0) ? cause_t'($urandom) : '0;
      energy = {$urandom, $urandom};
      @(negedge clk);
    end
    rst_n  = 1'b1;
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
