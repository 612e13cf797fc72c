// =============================================================================
// mrm_hint_sched.sv : hint table, pre-activation and outcome log
// =============================================================================

module mrm_hint_sched
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  cfg_t                                        i_cfg,
    input  time_t                                       i_time,
    // Register file
    input  logic                                        i_push,
    input  time_t                                       i_push_ts,
    input  hint_tag_t                                   i_push_tag,
    input  hint_load_t                                  i_push_load,
    input  hint_dur_t                                   i_push_dur,
    output logic                                        o_push_done,
    output hint_push_e                                  o_push_result,
    input  logic                                        i_cancel,
    input  hint_tag_t                                   i_cancel_tag,
    input  logic                                        i_pop,
    output logic                                        o_event_valid,
    output hint_event_t                                 o_event,
    output logic        [ HINT_IDX_W:0]                 o_live_count,
    output logic        [EVLOG_IDX_W:0]                 o_log_count,
    output logic                                        o_empty,
    output logic        [         15:0]                 o_drops,
    input  logic                                        i_drops_clr,
    // Phase manager, per rank
    input  logic        [      NPH-1:0][WAKE_LAT_W-1:0] i_rank_wake_lat,
    input  logic        [      NPH-1:0]                 i_rank_on_full,
    input  logic        [ PH_CNT_W-1:0]                 i_usable_count,
    output logic        [      NPH-1:0]                 o_prearm,
    output logic        [      NPH-1:0]                 o_hold
);

  localparam int LEAD_W = WAKE_LAT_W + 1;
  localparam int SPAN_W = 15;
  localparam int SPAN_BASE = 8;
  localparam int PERIODS_W = 5;
  localparam int PAIRS = NPH / 2;
  localparam int DROPS_W = 16;
  localparam int LOAD_SHIFT = 4;

  typedef logic [LEAD_W-1:0] lead_t;

  logic cfg_unused;
  assign cfg_unused = ^i_cfg;

  // ---------------------------------------------------------------------------
  // Rank leads
  // ---------------------------------------------------------------------------
  // Lead and maximum leave the pipeline together, so that the fire test and
  // the late test at fire always use the same configuration.
  logic  [   SPAN_W-1:0]                 span_r;
  logic  [      NPH-1:0][WAKE_LAT_W-1:0] wake_r;
  logic  [ PH_CNT_W-1:0]                 usable_r;
  logic  [      NPH-1:0]                 on_r;
  lead_t [      NPH-1:0]                 lead_a_r;
  logic  [      NPH-1:0]                 use_a_r;
  lead_t [      NPH-1:0]                 lead_b_r;
  lead_t [    PAIRS-1:0]                 pair_max_r;
  lead_t [      NPH-1:0]                 lead_c_r;
  lead_t                                 lead_max_r;

  logic  [PERIODS_W-1:0]                 periods;

  assign periods = PERIODS_W'(SPAN_BASE) + PERIODS_W'(i_cfg.hint_margin);

  function automatic lead_t larger(input lead_t a, input lead_t b);
    return (a > b) ? a : b;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      span_r     <= '0;
      wake_r     <= '0;
      usable_r   <= '0;
      on_r       <= '0;
      lead_a_r   <= '0;
      use_a_r    <= '0;
      lead_b_r   <= '0;
      pair_max_r <= '0;
      lead_c_r   <= '0;
      lead_max_r <= '0;
    end else begin
      span_r   <= periods * i_cfg.period;
      wake_r   <= i_rank_wake_lat;
      usable_r <= i_usable_count;
      on_r     <= i_rank_on_full;
      for (int r = 0; r < NPH; r++) begin
        lead_a_r[r] <= LEAD_W'(wake_r[r]) + LEAD_W'(span_r);
        use_a_r[r]  <= (r < usable_r);
      end
      lead_b_r <= lead_a_r;
      for (int k = 0; k < PAIRS; k++) begin
        pair_max_r[k] <=
            larger(use_a_r[2*k] ? lead_a_r[2*k] : '0, use_a_r[2*k+1] ? lead_a_r[2*k+1] : '0);
      end
      lead_c_r <= lead_b_r;
      lead_max_r <= larger(
          larger(pair_max_r[0], pair_max_r[1]), larger(pair_max_r[2], pair_max_r[3])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Push front end
  // ---------------------------------------------------------------------------
  // The register file holds the operands until the answer, and the push is
  // judged against the time of its request.
  logic            push_busy_r;
  logic            push_s1_r;
  logic            push_s2_r;
  logic            push_ready_r;
  time_t           push_time_r;
  time_t           gap_r;
  time_t           end_r;
  logic  [NPH-1:0] ranks_r;
  logic            far_r;
  logic            expired_r;
  logic            push_take;

  logic  [NPH-1:0] ranks_nxt;
  time_t           end_gap;

  // N_h = 1 + number of n in 2..N_CFG with ADD_TH[n] <= 16 x L
  always_comb begin
    logic [PH_CNT_W-1:0] needed;
    logic [        15:0] load;
    load   = 16'(i_push_load) << LOAD_SHIFT;
    needed = PH_CNT_W'(1);
    for (int n = 2; n <= NPH; n++) begin
      if (n <= i_cfg.n_cfg && i_cfg.add_th[n-2] <= load) begin
        needed = needed + 1'b1;
      end
    end
    for (int r = 0; r < NPH; r++) begin
      ranks_nxt[r] = (r < needed);
    end
  end

  assign end_gap = end_r - push_time_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_busy_r  <= 1'b0;
      push_s1_r    <= 1'b0;
      push_s2_r    <= 1'b0;
      push_ready_r <= 1'b0;
      push_time_r  <= '0;
      gap_r        <= '0;
      end_r        <= '0;
      ranks_r      <= '0;
      far_r        <= 1'b0;
      expired_r    <= 1'b0;
    end else begin
      push_s1_r <= i_push;
      push_s2_r <= push_s1_r;
      if (i_push) begin
        push_busy_r <= 1'b1;
        push_time_r <= i_time;
      end
      if (push_s1_r) begin
        gap_r   <= i_push_ts - push_time_r;
        end_r   <= i_push_ts + (time_t'(i_push_dur) << HINT_DUR_SHIFT);
        ranks_r <= ranks_nxt;
      end
      if (push_s2_r) begin
        far_r        <= !gap_r[TIME_W-1] && gap_r[HINT_FAR_BIT] && |gap_r[HINT_FAR_BIT-1:0];
        expired_r    <= end_gap[TIME_W-1];
        push_ready_r <= 1'b1;
      end
      if (push_take) begin
        push_busy_r  <= 1'b0;
        push_ready_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cancel request
  // ---------------------------------------------------------------------------
  logic      cancel_pend_r;
  hint_tag_t cancel_tag_r;
  logic      cancel_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cancel_pend_r <= 1'b0;
      cancel_tag_r  <= '0;
    end else begin
      if (cancel_take) begin
        cancel_pend_r <= 1'b0;
      end
      if (i_cancel) begin
        cancel_pend_r <= 1'b1;
        cancel_tag_r  <= i_cancel_tag;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Table operations
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    ENG_IDLE = 2'd0,
    ENG_DROP = 2'd1,
    ENG_PUSH = 2'd2
  } engine_e;

  engine_e                     engine_r;
  engine_e                     engine_nxt;
  logic                        flush_r;
  logic                        flushing;

  logic                        q_cmp;
  logic                        q_insert;
  logic                        q_find;
  logic                        q_drop;
  logic                        q_flush;
  logic                        q_fire;
  logic                        q_mark;
  logic                        q_retire;
  hint_tag_t                   find_tag;
  logic                        find_live;
  logic                        fire_ready;
  logic                        mark_ready;
  logic                        retire_ready;
  logic        [ HINT_IDX_W:0] live_count;
  logic        [ HINT_IDX_W:0] unlogged;
  logic                        queue_event_valid;
  hint_event_t                 queue_event;
  logic                        queue_event_extra;

  logic        [EVLOG_IDX_W:0] log_count_r;
  logic                        push_done_r;
  hint_push_e                  push_result_r;
  hint_push_e                  push_result;
  logic                        expired_event;

  logic                        log_room;

  // Every live hint without a logged outcome holds one log entry in reserve
  assign log_room = (EVLOG_IDX_W + 2)'(log_count_r) + (EVLOG_IDX_W + 2)'(unlogged)
                  < (EVLOG_IDX_W + 2)'(EVLOG_DEPTH);
  assign flushing = !i_cfg.prefetch_en || flush_r;
  assign find_tag = (engine_r == ENG_PUSH) ? i_push_tag : cancel_tag_r;

  // Pushes wait for a flush to end, so that nothing is stored into a table
  // that is being emptied.
  always_comb begin
    engine_nxt    = engine_r;
    q_cmp         = 1'b0;
    q_insert      = 1'b0;
    q_find        = 1'b0;
    q_drop        = 1'b0;
    q_flush       = 1'b0;
    q_fire        = 1'b0;
    q_mark        = 1'b0;
    q_retire      = 1'b0;
    cancel_take   = 1'b0;
    push_take     = 1'b0;
    push_result   = HPUSH_OK;
    expired_event = 1'b0;

    unique case (engine_r)
      ENG_IDLE: begin
        if (cancel_pend_r) begin
          q_find      = 1'b1;
          cancel_take = 1'b1;
          engine_nxt  = ENG_DROP;
        end else if (flushing && live_count != '0) begin
          q_flush = 1'b1;
        end else if (push_ready_r) begin
          q_cmp      = 1'b1;
          engine_nxt = ENG_PUSH;
        end else if (mark_ready) begin
          q_mark = 1'b1;
        end else if (fire_ready) begin
          q_fire = 1'b1;
        end else if (retire_ready) begin
          q_retire = 1'b1;
        end
      end

      ENG_DROP: begin
        q_drop     = 1'b1;
        engine_nxt = ENG_IDLE;
      end

      // Checks in the order of the push table
      ENG_PUSH: begin
        push_take  = 1'b1;
        engine_nxt = ENG_IDLE;
        if (!i_cfg.prefetch_en) begin
          push_result = HPUSH_PREFETCH_OFF;
        end else if (far_r) begin
          push_result = HPUSH_TOO_FAR;
        end else if (find_live) begin
          push_result = HPUSH_TAG_LIVE;
        end else if (!log_room) begin
          push_result = HPUSH_NO_LOG;
        end else if (expired_r) begin
          push_result   = HPUSH_EXPIRED;
          expired_event = 1'b1;
        end else if (live_count == (HINT_IDX_W + 1)'(HINT_DEPTH)) begin
          push_result = HPUSH_FULL;
        end else begin
          q_insert = 1'b1;
        end
      end

      default: engine_nxt = ENG_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      engine_r      <= ENG_IDLE;
      flush_r       <= 1'b0;
      push_done_r   <= 1'b0;
      push_result_r <= HPUSH_OK;
    end else begin
      engine_r    <= engine_nxt;
      flush_r     <= flushing && (live_count > (HINT_IDX_W + 1)'(q_flush));
      push_done_r <= push_take;
      if (push_take) begin
        push_result_r <= push_result;
      end
    end
  end

  mrm_hint_queue #(
      .LEAD_W(LEAD_W)
  ) u_queue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_time        (i_time),
      .i_lead        (lead_c_r),
      .i_lead_max    (lead_max_r),
      .i_rank_on     (on_r),
      .i_cmp         (q_cmp),
      .i_insert      (q_insert),
      .i_find        (q_find),
      .i_drop        (q_drop),
      .i_flush       (q_flush),
      .i_fire        (q_fire),
      .i_mark        (q_mark),
      .i_retire      (q_retire),
      .i_ins_ts      (i_push_ts),
      .i_ins_end     (end_r),
      .i_ins_tag     (i_push_tag),
      .i_ins_ranks   (ranks_r),
      .i_find_tag    (find_tag),
      .o_find_live   (find_live),
      .o_fire_ready  (fire_ready),
      .o_mark_ready  (mark_ready),
      .o_retire_ready(retire_ready),
      .o_count       (live_count),
      .o_unlogged    (unlogged),
      .o_event_valid (queue_event_valid),
      .o_event       (queue_event),
      .o_event_extra (queue_event_extra),
      .o_prearm      (o_prearm),
      .o_hold        (o_hold)
  );

  // ---------------------------------------------------------------------------
  // Event log
  // ---------------------------------------------------------------------------
  // An extra event is dropped when it would take an entry held in reserve.
  // A pop in the same cycle frees one, and then the event is kept.
  hint_event_t [EVLOG_DEPTH-1:0] log_r;
  logic        [EVLOG_IDX_W-1:0] rd_ptr_r;
  logic        [EVLOG_IDX_W-1:0] wr_ptr_r;
  logic        [    DROPS_W-1:0] drops_r;

  logic                          new_valid;
  hint_event_t                   new_event;
  logic                          new_extra;
  logic                          log_full;
  logic                          pop;
  logic                          keep;
  logic                          drop;

  always_comb begin
    new_valid = queue_event_valid;
    new_event = queue_event;
    new_extra = queue_event_extra;
    if (expired_event) begin
      new_valid = 1'b1;
      new_event = '{tag: i_push_tag, outcome: HEV_EXPIRED};
      new_extra = 1'b0;
    end
  end

  assign log_full = (log_count_r == (EVLOG_IDX_W + 1)'(EVLOG_DEPTH));
  assign pop      = i_pop && (log_count_r != '0);
  assign drop     = new_valid && new_extra && !log_room && !pop;
  assign keep     = new_valid && !drop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_r       <= '0;
      rd_ptr_r    <= '0;
      wr_ptr_r    <= '0;
      log_count_r <= '0;
      drops_r     <= '0;
    end else begin
      if (keep) begin
        log_r[wr_ptr_r] <= new_event;
        wr_ptr_r        <= wr_ptr_r + 1'b1;
      end
      if (pop) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      log_count_r <= log_count_r + (EVLOG_IDX_W + 1)'(keep) - (EVLOG_IDX_W + 1)'(pop);
      if (i_drops_clr) begin
        drops_r <= DROPS_W'(drop);
      end else if (drop && drops_r != '1) begin
        drops_r <= drops_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_push_done   = push_done_r;
  assign o_push_result = push_result_r;
  assign o_event_valid = (log_count_r != '0);
  assign o_event       = o_event_valid ? log_r[rd_ptr_r] : '0;
  assign o_live_count  = live_count;
  assign o_log_count   = log_count_r;
  assign o_empty       = (live_count == '0);
  assign o_drops       = drops_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Register file protocol
  a_push_single :
  assert property (i_push |-> !push_busy_r);
  a_push_answer :
  assert property (o_push_done |-> $past(push_busy_r));
  a_cancel_single :
  assert property (i_cancel |-> !cancel_pend_r && !push_busy_r);
  // Log and reserve
  a_log_bound :
  assert property (log_count_r <= (EVLOG_IDX_W + 1)'(EVLOG_DEPTH));
  a_reserve :
  assert property (32'(log_count_r) + 32'(unlogged) <= EVLOG_DEPTH);
  a_drop_kind :
  assert property (drop |-> new_event.outcome inside {HEV_RELEASED, HEV_CANCEL_MISS});
  a_keep_space :
  assert property (keep |-> !log_full || pop);
  a_push_latency :
  assert property (push_s2_r |-> ##[0:HINT_DEPTH+8] push_take);
`endif

endmodule
