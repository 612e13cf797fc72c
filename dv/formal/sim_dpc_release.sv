// =============================================================================
// sim_dpc_release.sv : throttle release properties under random targets
// =============================================================================

module sim_dpc_release;
  import mrm_dpc_pkg::*;
  import mrm_dpc_reg_pkg::*;

  localparam int CYCLES = 400_000;
  localparam int NPROP = 5;
  localparam int NC = 4;
  localparam string PROP_NAME[NPROP] = '{"a_rise", "a_not_below", "a_step", "a_timing", "a_helper"};

  logic              clk;
  logic              rst_n;
  thr_cfg_t          cfg;
  sev_t     [NC-1:0] sev;
  level_t   [NC-1:0] cap_level;
  logic              alert;

  initial clk = 1'b0;
  always #1 clk = !clk;

  fv_dpc_release #(
      .NC(NC)
  ) u_fv (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_cluster_sev(sev),
      .i_cap_level  (cap_level),
      .i_alert      (alert)
  );

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Short holds and intervals let many releases run to the target. HOLD and
  // RELEASE change now and then, also while a release runs.
  function automatic level_t draw_level();
    unique case ($urandom % 6)
      0: return '0;
      1: return level_t'(LEVEL_MAX);
      default: return level_t'($urandom % (LEVEL_MAX + 1));
    endcase
  endfunction

  task automatic draw_release();
    cfg.hold = HOLD_W'(($urandom % 4 == 0) ? $urandom % 300 : $urandom % 12);
    cfg.release_step = level_t'(($urandom % 4 == 0) ? 1 + $urandom % LEVEL_MAX : 1 + $urandom % 40);
    cfg.release_interval = INTERVAL_CNT_W'(1 + (($urandom % 4 == 0) ? $urandom % 100 : $urandom % 6));
  endtask

  initial begin
    rst_n    = 1'b0;
    cfg      = '0;
    cfg.lvl1 = 9'd64;
    cfg.lvl2 = 9'd128;
    cfg.lvl3 = 9'd256;
    draw_release();
    sev       = '0;
    cap_level = '0;
    alert     = 1'b0;
    repeat (3) @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      rst_n = ($urandom % 40000) != 0;
      if ($urandom % 3000 == 0) begin
        cfg.en = !cfg.en;
      end else if ($urandom % 20000 == 0) begin
        cfg.en = 1'b1;
      end
      if ($urandom % 5000 == 0) begin
        draw_release();
      end
      if ($urandom % 2000 == 0) begin
        cfg.lvl1 = draw_level();
        cfg.lvl2 = draw_level();
        cfg.lvl3 = draw_level();
        cfg.alert_level = draw_level();
        cfg.alert_en = $urandom % 2;
      end
      for (int c = 0; c < NC; c++) begin
        if ($urandom % 400 == 0) sev[c] = sev_t'($urandom);
        if ($urandom % 300 == 0) cap_level[c] = ($urandom % 2) ? '0 : draw_level();
        if ($urandom % 3000 == 0) cfg.floor_level[c] = ($urandom % 2) ? '0 : draw_level();
      end
      if ($urandom % 1500 == 0) alert = !alert;
      @(negedge clk);
    end
    rst_n = 1'b1;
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
