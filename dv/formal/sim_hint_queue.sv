// =============================================================================
// sim_hint_queue.sv : hint table properties under random stimulus
// =============================================================================

module sim_hint_queue;
  import mrm_pkg::*;

  localparam int CYCLES = 200_000;
  localparam int NPROP = 5;
  localparam int LEAD_W = WAKE_LAT_W + 1;
  localparam string PROP_NAME[NPROP] = '{"a_sorted", "a_count", "a_watch", "a_order", "a_helper"};

  typedef enum int {
    OP_NONE,
    OP_CMP,
    OP_FIND,
    OP_FLUSH,
    OP_FIRE,
    OP_MARK,
    OP_RETIRE
  } op_e;

  logic                               clk;
  logic                               rst_n;
  time_t                              now;
  logic      [   NPH-1:0][LEAD_W-1:0] lead;
  logic      [LEAD_W-1:0]             lead_max;
  logic      [   NPH-1:0]             rank_on;
  logic                               cmp;
  logic                               insert;
  logic                               find;
  logic                               drop;
  logic                               flush;
  logic                               fire;
  logic                               mark;
  logic                               retire;
  time_t                              ins_ts;
  time_t                              ins_end;
  hint_tag_t                          ins_tag;
  logic      [   NPH-1:0]             ins_ranks;
  hint_tag_t                          find_tag;
  hint_tag_t                          watch_x;
  hint_tag_t                          watch_y;
  time_t                              base;
  op_e                                op;
  logic                               insert_slot;
  logic                               drop_slot;

  initial clk = 1'b0;
  always #1 clk = !clk;

  fv_hint_queue u_fv (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_time     (now),
      .i_lead     (lead),
      .i_lead_max (lead_max),
      .i_rank_on  (rank_on),
      .i_cmp      (cmp),
      .i_insert   (insert),
      .i_find     (find),
      .i_drop     (drop),
      .i_flush    (flush),
      .i_fire     (fire),
      .i_mark     (mark),
      .i_retire   (retire),
      .i_ins_ts   (ins_ts),
      .i_ins_end  (ins_end),
      .i_ins_tag  (ins_tag),
      .i_ins_ranks(ins_ranks),
      .i_find_tag (find_tag),
      .i_watch_x  (watch_x),
      .i_watch_y  (watch_y),
      .i_base     (base)
  );

  // ---------------------------------------------------------------------------
  // Operations as the scheduler issues them
  // ---------------------------------------------------------------------------
  // A compare is followed by its insert unless the tag is live or the table
  // is full, and a find by its drop.
  assign cmp    = (op == OP_CMP);
  assign find   = (op == OP_FIND);
  assign insert = insert_slot && !u_fv.find_live && 32'(u_fv.count) < HINT_DEPTH;
  assign drop   = drop_slot;
  assign flush  = (op == OP_FLUSH) && (u_fv.count != '0);
  assign fire   = (op == OP_FIRE) && u_fv.fire_ready;
  assign mark   = (op == OP_MARK) && u_fv.mark_ready;
  assign retire = (op == OP_RETIRE) && u_fv.retire_ready;

  // Times near now, on a coarse grid so that equal times are common
  function automatic time_t near_now();
    return now - time_t'(256) + time_t'(($urandom % 40) * 32);
  endfunction

  initial begin
    int pick;

    rst_n       = 1'b0;
    now         = time_t'({$urandom, $urandom});
    base        = now - (time_t'(1) << 40);
    lead        = '0;
    lead_max    = '0;
    rank_on     = '0;
    op          = OP_NONE;
    insert_slot = 1'b0;
    drop_slot   = 1'b0;
    ins_ts      = '0;
    ins_end     = '0;
    ins_tag     = '0;
    ins_ranks   = 8'h01;
    find_tag    = '0;
    watch_x     = hint_tag_t'($urandom % 12);
    watch_y     = hint_tag_t'((watch_x + 1 + $urandom % 11) % 12);
    repeat (3) @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      rst_n = ($urandom % 20000) != 0;
      now   = now + time_t'($urandom % 4);
      for (int r = 0; r < NPH; r++) begin
        lead[r] = LEAD_W'($urandom % 512);
      end
      lead_max    = LEAD_W'($urandom % 512);
      rank_on     = NPH'($urandom);

      insert_slot = cmp;
      drop_slot   = find;
      op          = OP_NONE;
      if (!insert_slot && !drop_slot) begin
        pick = $urandom % 100;
        if (pick < 30) begin
          op        = OP_CMP;
          ins_tag   = hint_tag_t'($urandom % 12);
          ins_ts    = near_now();
          ins_end   = ins_ts + time_t'($urandom % 1024);
          ins_ranks = NPH'($urandom) | 8'h01;
          find_tag  = ins_tag;
        end else if (pick < 40) begin
          op       = OP_FIND;
          find_tag = hint_tag_t'($urandom % 14);
        end else if (pick < 42) begin
          op = OP_FLUSH;
        end else if (pick < 60) begin
          op = OP_FIRE;
        end else if (pick < 75) begin
          op = OP_MARK;
        end else if (pick < 95) begin
          op = OP_RETIRE;
        end
      end
      @(negedge clk);
    end
    rst_n       = 1'b1;
    op          = OP_NONE;
    insert_slot = 1'b0;
    drop_slot   = 1'b0;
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
