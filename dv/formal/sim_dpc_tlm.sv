// =============================================================================
// sim_dpc_tlm.sv : telemetry launch and overrun properties under random strobes
// =============================================================================

module sim_dpc_tlm;
  import mrm_dpc_pkg::*;
  import mrm_dpc_reg_pkg::*;

  localparam int CYCLES = 400_000;
  localparam int NPROP = 5;
  localparam int NC = 2;
  localparam string PROP_NAME[NPROP] = '{
      "a_launch",
      "a_overrun",
      "a_update",
      "a_watch",
      "a_helper"
  };

  logic      clk;
  logic      rst_n;
  logic      tlm_valid;
  volt_t     tlm_volt;
  curr_t     tlm_curr;
  interval_t timeout;
  logic      peak_clr;
  cap_cfg_t  cfg;
  logic      pick;

  initial clk = 1'b0;
  always #1 clk = !clk;

  fv_dpc_tlm #(
      .NC(NC)
  ) u_fv (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_tlm_valid(tlm_valid),
      .i_tlm_volt (tlm_volt),
      .i_tlm_curr (tlm_curr),
      .i_timeout  (timeout),
      .i_peak_clr (peak_clr),
      .i_cfg      (cfg),
      .i_pick     (pick)
  );

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // The strobe spacing moves between bursts well inside one sequence and
  // gaps longer than the telemetry timeout. Each reset lets the wrapper
  // follow a new sample.
  initial begin
    int spacing;
    int wait_left;

    rst_n         = 1'b0;
    tlm_valid     = 1'b0;
    tlm_volt      = '0;
    tlm_curr      = '0;
    timeout       = '0;
    peak_clr      = 1'b0;
    pick          = 1'b0;
    cfg           = '0;
    cfg.k_short   = 5'd4;
    cfg.k_long    = 5'd12;
    cfg.pl1_limit = '1;
    cfg.pl2_limit = '1;
    cfg.icc_limit = '1;
    cfg.ceil      = {NCLASS{9'd256}};
    spacing       = 20;
    wait_left     = 0;
    repeat (3) @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      rst_n = ($urandom % 1500) != 0;
      if ($urandom % 800 == 0) begin
        spacing = ($urandom % 3 == 0) ? 1 + $urandom % 8 : 10 + $urandom % 90;
      end
      if ($urandom % 2000 == 0) begin
        timeout = ($urandom % 3 == 0) ? '0 : interval_t'(20 + $urandom % 200);
      end
      if ($urandom % 3000 == 0) begin
        cfg.pl1_en = $urandom % 2;
        cfg.pl2_en = $urandom % 2;
        cfg.icc_en = $urandom % 2;
        cfg.pl1_limit = power_t'($urandom);
        cfg.pl1_kp = gain_t'($urandom % 4096);
        cfg.pl1_ki = gain_t'($urandom % 4096);
        cfg.safe_demand = demand_t'($urandom % 200);
      end
      if (wait_left == 0) begin
        tlm_valid = 1'b1;
        wait_left = ($urandom % 2) ? spacing : 1 + $urandom % (2 * spacing);
      end else begin
        tlm_valid = ($urandom % 400) == 0;
      end
      wait_left--;
      tlm_volt = volt_t'($urandom);
      tlm_curr = curr_t'($urandom);
      peak_clr = ($urandom % 500) == 0;
      pick     = ($urandom % 6) == 0;
      @(negedge clk);
    end
    rst_n     = 1'b1;
    tlm_valid = 1'b0;
    repeat (40) @(negedge clk);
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
