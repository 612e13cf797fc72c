// =============================================================================
// sim_hint_log.sv : hint outcome log under random stimulus
// =============================================================================

module sim_hint_log;
  import mrm_pkg::*;
  import mrm_reg_pkg::*;

  localparam int CYCLES = 200_000;
  localparam int NPROP = 7;
  localparam string PROP_NAME[NPROP] = '{
      "a_once",
      "a_kept",
      "a_drop",
      "a_drop_count",
      "a_owed",
      "a_fifo",
      "a_helper"
  };
  localparam hint_tag_t WATCH = hint_tag_t'(3);

  logic                                      clk;
  logic                                      rst_n;
  cfg_t                                      cfg;
  time_t                                     now;
  logic                                      push;
  time_t                                     push_ts;
  hint_tag_t                                 push_tag;
  hint_load_t                                push_load;
  hint_dur_t                                 push_dur;
  logic                                      cancel;
  hint_tag_t                                 cancel_tag;
  logic                                      pop;
  logic                                      drops_clr;
  logic       [     NPH-1:0][WAKE_LAT_W-1:0] wake_lat;
  logic       [     NPH-1:0]                 rank_on;
  logic       [PH_CNT_W-1:0]                 usable;
  time_t                                     base;
  logic                                      pick;

  initial clk = 1'b0;
  always #1 clk = !clk;

  fv_hint_log u_fv (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_time         (now),
      .i_push         (push),
      .i_push_ts      (push_ts),
      .i_push_tag     (push_tag),
      .i_push_load    (push_load),
      .i_push_dur     (push_dur),
      .i_cancel       (cancel),
      .i_cancel_tag   (cancel_tag),
      .i_pop          (pop),
      .i_drops_clr    (drops_clr),
      .i_rank_wake_lat(wake_lat),
      .i_rank_on_full (rank_on),
      .i_usable_count (usable),
      .i_watch        (WATCH),
      .i_base         (base),
      .i_pick         (pick)
  );

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Pushes and cancels follow the register file, one open at a time with the
  // push operands held until the answer. Short leads and durations keep the
  // hints firing, acting and retiring within the run. Pops pause for long
  // stretches, so that the log fills up to its reserve and extra events are
  // dropped.
  initial begin
    logic open;
    logic popping;

    rst_n           = 1'b0;
    cfg             = '0;
    cfg.prefetch_en = 1'b1;
    cfg.n_cfg       = 4'd8;
    cfg.period      = 10'd4;
    cfg.hint_margin = 4'd1;
    for (int n = 0; n < NPH - 1; n++) begin
      cfg.add_th[n] = 16'(n * 64);
    end
    now        = time_t'({$urandom, $urandom});
    base       = now - time_t'(1000);
    pick       = 1'b0;
    popping    = 1'b1;
    push       = 1'b0;
    push_ts    = '0;
    push_tag   = '0;
    push_load  = '0;
    push_dur   = '0;
    cancel     = 1'b0;
    cancel_tag = '0;
    pop        = 1'b0;
    drops_clr  = 1'b0;
    wake_lat   = '0;
    rank_on    = '0;
    usable     = 4'd8;
    open       = 1'b0;
    repeat (3) @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      rst_n = ($urandom % 20000) != 0;
      now   = now + time_t'($urandom % 3);
      if (($urandom % 3000) == 0) begin
        cfg.prefetch_en = !cfg.prefetch_en;
      end
      for (int r = 0; r < NPH; r++) begin
        wake_lat[r] = WAKE_LAT_W'($urandom % 32);
      end
      rank_on   = NPH'($urandom);
      usable    = PH_CNT_W'($urandom % 9);
      popping   = (($urandom % (popping ? 600 : 2500)) == 0) ? !popping : popping;
      pop       = popping && (($urandom % 3) == 0);
      pick      = ($urandom % 8) == 0;
      drops_clr = ($urandom % 500) == 0;

      if (!rst_n || u_fv.push_done) begin
        open = 1'b0;
      end
      push   = 1'b0;
      cancel = 1'b0;
      if (rst_n && !open && !u_fv.u_dut.cancel_pend_r) begin
        if (($urandom % 4) == 0) begin
          push      = 1'b1;
          open      = 1'b1;
          push_tag  = hint_tag_t'($urandom % 20);
          push_ts   = now - time_t'(64) + time_t'($urandom % 400);
          push_load = hint_load_t'($urandom);
          push_dur  = hint_dur_t'($urandom % 3);
        end else if (($urandom % 6) == 0) begin
          cancel     = 1'b1;
          cancel_tag = hint_tag_t'($urandom % 22);
        end
      end
      @(negedge clk);
    end
    rst_n  = 1'b1;
    push   = 1'b0;
    cancel = 1'b0;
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
