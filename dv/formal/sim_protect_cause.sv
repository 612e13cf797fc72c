// =============================================================================
// sim_protect_cause.sv : protection cause properties under random stimulus
// =============================================================================

module sim_protect_cause;
  import mrm_pkg::*;
  import mrm_reg_pkg::*;

  localparam int CYCLES = 400_000;
  localparam int NPROP = 6;
  localparam string PROP_NAME[NPROP] = '{
      "a_hold",
      "a_keep",
      "a_latch",
      "a_clear",
      "a_helper",
      "a_trunc_flag"
  };
  localparam loop_state_e LOOP_STATES[5] = '{
      LOOP_OFF,
      LOOP_WAIT,
      LOOP_SS,
      LOOP_CLOSED,
      LOOP_SS_CLOSED
  };

  logic                   clk;
  logic                   rst_n;
  cfg_t                   cfg;
  logic         [NPH-1:0] imon_valid;
  imon_t        [NPH-1:0] imon_data;
  logic                   err_valid;
  verr_t                  err_raw;
  logic                   vinf_valid;
  vinf_t                  vinf;
  logic         [NPH-1:0] ready_sync;
  logic         [NPH-1:0] fault_sync;
  logic         [NPH-1:0] phase_en;
  loop_state_e            loop_state;
  logic         [NPH-1:0] period_start;
  logic         [NPH-1:0] truncated;
  logic         [NPH-1:0] switching;
  logic         [NPH-1:0] phase_on;
  logic                   accept;
  logic                   ss_timeout;
  logic         [NPH-1:0] evt_wake_timeout;
  logic         [NPH-1:0] evt_ready_stuck;
  logic         [NPH-1:0] evt_ready_lost;
  rail_cause_t            rail_cause_clr;
  phase_cause_t [NPH-1:0] phase_cause_clr;

  initial clk = 1'b0;
  always #1 clk = !clk;

  fv_protect_cause u_fv (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_imon_valid      (imon_valid),
      .i_imon_data       (imon_data),
      .i_err_valid       (err_valid),
      .i_err_raw         (err_raw),
      .i_vinf_valid      (vinf_valid),
      .i_vinf            (vinf),
      .i_ready_sync      (ready_sync),
      .i_fault_sync      (fault_sync),
      .i_phase_en        (phase_en),
      .i_loop_state      (loop_state),
      .i_period_start    (period_start),
      .i_truncated       (truncated),
      .i_switching       (switching),
      .i_phase_on        (phase_on),
      .i_accept          (accept),
      .i_ss_timeout      (ss_timeout),
      .i_evt_wake_timeout(evt_wake_timeout),
      .i_evt_ready_stuck (evt_ready_stuck),
      .i_evt_ready_lost  (evt_ready_lost),
      .i_rail_cause_clr  (rail_cause_clr),
      .i_phase_cause_clr (phase_cause_clr)
  );

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Events and clears are sparse and independent, so that each cause is
  // often set, held, cleared, and set again in the cycle of its clear. OV
  // samples straddle OV_TH and the pre-bias threshold of a first sample
  // taken during an OV run.
  function automatic logic flip(input logic level, input int chance);
    return (($urandom % chance) == 0) ? !level : level;
  endfunction

  function automatic logic [NPH-1:0] sparse(input int chance);
    logic [NPH-1:0] bits;
    for (int p = 0; p < NPH; p++) begin
      bits[p] = ($urandom % chance) == 0;
    end
    return bits;
  endfunction

  initial begin
    logic over;
    logic under;

    rst_n          = 1'b0;
    cfg            = '0;
    cfg.rail_en    = 1'b1;
    cfg.populated  = '1;
    cfg.oc_count   = 8'd3;
    cfg.ov_th      = verr_t'(100);
    cfg.ov_count   = 8'd2;
    cfg.uv_th      = verr_t'(-200);
    cfg.uv_count   = 8'd3;
    cfg.vinuv_th   = 16'd1000;
    cfg.vinuv_hyst = 16'd100;
    for (int p = 0; p < NPH; p++) begin
      cfg.oc_limit[p] = imon_t'(3000);
    end
    imon_valid       = '0;
    imon_data        = '0;
    err_valid        = 1'b0;
    err_raw          = '0;
    vinf_valid       = 1'b0;
    vinf             = 16'd2000;
    ready_sync       = '1;
    fault_sync       = '0;
    phase_en         = '0;
    loop_state       = LOOP_CLOSED;
    period_start     = '0;
    truncated        = '0;
    switching        = '1;
    phase_on         = '0;
    accept           = 1'b0;
    ss_timeout       = 1'b0;
    evt_wake_timeout = '0;
    evt_ready_stuck  = '0;
    evt_ready_lost   = '0;
    rail_cause_clr   = '0;
    phase_cause_clr  = '0;
    over             = 1'b0;
    under            = 1'b0;
    repeat (3) @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      rst_n        = ($urandom % 50000) != 0;
      cfg.rail_en  = flip(cfg.rail_en, cfg.rail_en ? 3000 : 100);
      cfg.oc_count = (($urandom % 20000) == 0) ? 8'($urandom % 4) : cfg.oc_count;
      if (($urandom % 10000) == 0) begin
        cfg.populated = NPH'($urandom);
      end
      if (($urandom % 2000) == 0) begin
        loop_state = LOOP_STATES[$urandom%5];
      end

      // Phase events
      fault_sync       = sparse(3000);
      evt_ready_lost   = sparse(4000);
      evt_wake_timeout = sparse(4000);
      evt_ready_stuck  = sparse(4000);
      period_start     = sparse(20);
      truncated        = sparse(30);
      ready_sync       = ~sparse(50);
      switching        = ~sparse(200);
      phase_on         = sparse(4);
      phase_en         = NPH'($urandom);
      for (int p = 0; p < NPH; p++) begin
        imon_valid[p] = ($urandom % 24) == 0;
        imon_data[p]  = imon_t'(2048 + $urandom % 1200);
      end

      // Rail events
      over = flip(over, over ? 100 : 3000);
      under = flip(under, under ? 100 : 3000);
      err_valid = ($urandom % 24) == 0;
      err_raw = under ? verr_t'(-250) : verr_t'($signed($urandom % 64) - 32);
      if (over) begin
        err_raw = (($urandom % 2) == 0) ? verr_t'(99 + $urandom % 4) : verr_t'(115 + $urandom % 12);
      end
      if (($urandom % 500) == 0) begin
        err_raw = verr_t'(511);
      end

      // Accepts at the fastest allowed spacing and slower, and a timeout
      // after some of the accepts in soft start
      ss_timeout = u_fv.accept_soft_r && (($urandom % 30) == 0);
      accept     = (u_fv.accept_gap_r >= 5'(u_fv.ACCEPT_GAP)) && (($urandom % 4) == 0);
      vinf_valid = ($urandom % 16) == 0;
      if (($urandom % 20000) == 0) begin
        vinf = 16'd900;
      end else if (($urandom % 300) == 0) begin
        vinf = 16'(1000 + $urandom % 200);
      end else if (($urandom % 100) == 0) begin
        vinf = 16'd2000;
      end

      // Clears of single causes
      rail_cause_clr  = RAIL_CAUSE_W'($urandom) & RAIL_CAUSE_W'($urandom) & RAIL_CAUSE_W'($urandom);
      phase_cause_clr = '0;
      for (int p = 0; p < NPH; p++) begin
        for (int c = 0; c < PHASE_CAUSE_W; c++) begin
          phase_cause_clr[p][c] = ($urandom % 8) == 0;
        end
      end
      @(negedge clk);
    end
    rst_n = 1'b1;
    accept = 1'b0;
    ss_timeout = 1'b0;
    repeat (20) @(negedge clk);
    report();
  end

  always @(posedge clk) begin
    if (rst_n && !(u_fv.loop_state_ok && u_fv.accept_ok && u_fv.timeout_ok)) begin
      $fatal(1, "stimulus breaks an input rule");
    end
  end

  // ---------------------------------------------------------------------------
  // Summary
  // ---------------------------------------------------------------------------
  task automatic report();
    int passed;
    int failed;

    passed = 0;
    failed = 0;
    // Every cause must have met its clear in the cycle of an event
    for (int b = 0; b < u_fv.CAUSES; b++) begin
      if (u_fv.keep_hits[b] == 0) begin
        failed++;
        $display("FAIL a_keep never attempted for cause bit %0d", b);
      end
    end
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
