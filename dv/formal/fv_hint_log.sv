// =============================================================================
// fv_hint_log.sv : one logged outcome per stored hint
// =============================================================================

module fv_hint_log
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
(
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    input cfg_t                                      i_cfg,
    input time_t                                     i_time,
    input logic                                      i_push,
    input time_t                                     i_push_ts,
    input hint_tag_t                                 i_push_tag,
    input hint_load_t                                i_push_load,
    input hint_dur_t                                 i_push_dur,
    input logic                                      i_cancel,
    input hint_tag_t                                 i_cancel_tag,
    input logic                                      i_pop,
    input logic                                      i_drops_clr,
    input logic       [     NPH-1:0][WAKE_LAT_W-1:0] i_rank_wake_lat,
    input logic       [     NPH-1:0]                 i_rank_on_full,
    input logic       [PH_CNT_W-1:0]                 i_usable_count,
    // Watched tag, start of the time window and the logged event to follow
    input hint_tag_t                                 i_watch,
    input time_t                                     i_base,
    input logic                                      i_pick
);

  localparam int DEPTH = HINT_DEPTH;
  localparam int LOG_DEPTH = EVLOG_DEPTH;
  localparam int LOG_W = EVLOG_IDX_W + 1;
  localparam int DROPS_W = 16;
  localparam logic [1:0] ENGINE_DROP = 2'd1;
  localparam logic [1:0] ENGINE_PUSH = 2'd2;

  logic                       push_done;
  hint_push_e                 push_result;
  logic                       event_valid;
  hint_event_t                event_out;
  logic        [HINT_IDX_W:0] live_count;
  logic        [   LOG_W-1:0] log_count;
  logic                       empty;
  logic        [ DROPS_W-1:0] drops;
  logic        [     NPH-1:0] prearm;
  logic        [     NPH-1:0] hold;

  mrm_hint_sched u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_time         (i_time),
      .i_push         (i_push),
      .i_push_ts      (i_push_ts),
      .i_push_tag     (i_push_tag),
      .i_push_load    (i_push_load),
      .i_push_dur     (i_push_dur),
      .o_push_done    (push_done),
      .o_push_result  (push_result),
      .i_cancel       (i_cancel),
      .i_cancel_tag   (i_cancel_tag),
      .i_pop          (i_pop),
      .o_event_valid  (event_valid),
      .o_event        (event_out),
      .o_live_count   (live_count),
      .o_log_count    (log_count),
      .o_empty        (empty),
      .o_drops        (drops),
      .i_drops_clr    (i_drops_clr),
      .i_rank_wake_lat(i_rank_wake_lat),
      .i_rank_on_full (i_rank_on_full),
      .i_usable_count (i_usable_count),
      .o_prearm       (prearm),
      .o_hold         (hold)
  );

  // ---------------------------------------------------------------------------
  // Log input and table view
  // ---------------------------------------------------------------------------
  typedef logic [DEPTH-1:0] vec_t;

  logic                    log_valid;
  hint_event_t             log_event;
  logic                    log_keep;
  logic                    log_drop;
  vec_t                    valid;
  vec_t                    done;
  hint_tag_t   [DEPTH-1:0] tag;
  time_t       [DEPTH-1:0] ts;

  assign log_valid = u_dut.new_valid;
  assign log_event = u_dut.new_event;
  assign log_keep  = u_dut.keep;
  assign log_drop  = u_dut.drop;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      valid[i] = u_dut.u_queue.entry_r[i].valid;
      done[i]  = u_dut.u_queue.entry_r[i].done;
      tag[i]   = u_dut.u_queue.entry_r[i].tag;
      ts[i]    = u_dut.u_queue.entry_r[i].ts;
    end
  end

  // ---------------------------------------------------------------------------
  // Watched hint
  // ---------------------------------------------------------------------------
  // A stored hint owes one outcome from the answer of its push. RELEASED is
  // its outcome only while that is owed, and an extra event afterwards. The
  // tag is taken with the request, because the register file may change it
  // in the cycle of the answer.
  hint_tag_t open_tag_r;
  logic      watch_event;
  logic      outcome_kind;
  logic      stored;
  logic      owed;
  logic      owed_r;

  assign watch_event = log_valid && (log_event.tag == i_watch);
  assign outcome_kind = log_event.outcome inside {HEV_ACTED, HEV_ACTED_LATE, HEV_CANCELLED,
                                                  HEV_RELEASED};
  assign stored = push_done && (push_result == HPUSH_OK) && (open_tag_r == i_watch);
  assign owed = owed_r || stored;

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      open_tag_r <= i_push_tag;
    end
    if (!i_rst_n) begin
      owed_r <= 1'b0;
    end else begin
      owed_r <= owed && !(watch_event && outcome_kind);
    end
  end

  // ---------------------------------------------------------------------------
  // One logged event followed to its pop
  // ---------------------------------------------------------------------------
  logic                          pop;
  logic                          track_r;
  logic        [      LOG_W-1:0] ahead_r;
  hint_event_t                   track_event_r;
  logic                          track_head;
  logic        [EVLOG_IDX_W-1:0] track_slot;

  assign pop        = i_pop && (log_count != '0);
  assign track_head = track_r && (ahead_r == '0);
  assign track_slot = u_dut.rd_ptr_r + EVLOG_IDX_W'(ahead_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r       <= 1'b0;
      ahead_r       <= '0;
      track_event_r <= '0;
    end else if (track_r) begin
      if (pop) begin
        track_r <= !track_head;
        ahead_r <= ahead_r - 1'b1;
      end
    end else if (i_pick && log_keep) begin
      track_r       <= 1'b1;
      ahead_r       <= log_count - LOG_W'(pop);
      track_event_r <= log_event;
    end
  end

  // ---------------------------------------------------------------------------
  // Drop counter
  // ---------------------------------------------------------------------------
  logic [DROPS_W-1:0] drops_expect;
  logic               run_r;

  always_ff @(posedge i_clk) begin
    run_r <= i_rst_n;
    if (i_drops_clr) begin
      drops_expect <= DROPS_W'(log_drop);
    end else if (log_drop && drops != '1) begin
      drops_expect <= drops + 1'b1;
    end else begin
      drops_expect <= drops;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic once_ok;
  logic kept_ok;
  logic drop_ok;
  logic count_ok;
  logic owed_ok;
  logic fifo_ok;
  logic [HINT_IDX_W:0] owing;

  always_comb begin
    owing = '0;
    for (int i = 0; i < DEPTH; i++) begin
      owing += (HINT_IDX_W + 1)'(valid[i] && !done[i] && tag[i] == i_watch);
    end
  end

  assign once_ok  = !watch_event || (owed ? outcome_kind : !(log_event.outcome inside
                    {HEV_ACTED, HEV_ACTED_LATE, HEV_CANCELLED}));
  assign kept_ok = !(watch_event && owed && outcome_kind) || log_keep;
  assign drop_ok = !log_drop || (log_event.outcome inside {HEV_RELEASED, HEV_CANCEL_MISS});
  assign count_ok = !run_r || (drops == drops_expect);
  assign owed_ok = (owing == (HINT_IDX_W + 1)'(owed));
  assign fifo_ok  = (32'(log_count) <= LOG_DEPTH) && (!track_head ||
                    (event_valid && event_out == track_event_r));

  // ---------------------------------------------------------------------------
  // Helper
  // ---------------------------------------------------------------------------
  // Table shape, fresh compare and find results, the push and cancel stages,
  // the reserve, and the followed event in its slot
  function automatic logic later_or_equal(input time_t a, input time_t b);
    time_t diff;
    diff = a - b;
    return !diff[TIME_W-1];
  endfunction

  function automatic logic in_run(input time_t t);
    time_t offset;
    offset = t - i_base;
    return !offset[TIME_W-1];
  endfunction

  logic                push_open_r;
  logic                cmp_r;
  logic                find_r;
  logic                table_ok;
  logic                stage_ok;
  logic                reserve_ok;
  logic                track_ok;
  logic                helper_ok;
  vec_t                le_now;
  vec_t                hit_now;
  logic [HINT_IDX_W:0] valid_count;

  always_ff @(posedge i_clk) begin
    cmp_r  <= i_rst_n && u_dut.q_cmp;
    find_r <= i_rst_n && u_dut.q_find;
    if (!i_rst_n) begin
      push_open_r <= 1'b0;
    end else if (i_push) begin
      push_open_r <= 1'b1;
    end else if (push_done) begin
      push_open_r <= 1'b0;
    end
  end

  always_comb begin
    table_ok    = 1'b1;
    valid_count = '0;
    for (int i = 0; i < DEPTH; i++) begin
      valid_count += (HINT_IDX_W + 1)'(valid[i]);
      le_now[i]  = valid[i] && later_or_equal(i_push_ts, ts[i]);
      hit_now[i] = valid[i] && (tag[i] == u_dut.u_queue.find_tag_r);
      if (valid[i] && !in_run(ts[i])) begin
        table_ok = 1'b0;
      end
      if (done[i] && !(valid[i] && u_dut.u_queue.entry_r[i].fired)) begin
        table_ok = 1'b0;
      end
      if (i < DEPTH - 1) begin
        if (valid[i+1] && !(valid[i] && later_or_equal(ts[i+1], ts[i]))) begin
          table_ok = 1'b0;
        end
      end
      for (int j = i + 1; j < DEPTH; j++) begin
        if (valid[i] && valid[j] && tag[i] == tag[j]) begin
          table_ok = 1'b0;
        end
      end
    end
    if (u_dut.u_queue.count_r != valid_count) begin
      table_ok = 1'b0;
    end
  end

  logic push_stage;
  logic push_single;
  logic engine_ok;

  assign push_stage = u_dut.push_s1_r || u_dut.push_s2_r || u_dut.push_ready_r;
  assign push_single = $countones({u_dut.push_s1_r, u_dut.push_s2_r, u_dut.push_ready_r}) <= 1;
  assign engine_ok = (u_dut.engine_r != 2'd3) && (!push_done || u_dut.engine_r != ENGINE_PUSH);
  assign stage_ok = push_single && engine_ok &&
                    (push_open_r == (u_dut.push_busy_r || push_done)) &&
                    (!push_open_r || push_done || open_tag_r == i_push_tag) &&
                    (u_dut.push_busy_r == (push_stage || u_dut.engine_r == ENGINE_PUSH)) &&
                    (u_dut.engine_r != ENGINE_PUSH ||
                     (u_dut.push_ready_r && cmp_r && u_dut.u_queue.le_r == le_now)) &&
                    (u_dut.engine_r != ENGINE_DROP || (find_r && u_dut.u_queue.hit_r == hit_now));
  assign reserve_ok = (32'(log_count) + 32'(u_dut.unlogged) <= LOG_DEPTH) &&
                      (u_dut.wr_ptr_r == u_dut.rd_ptr_r + EVLOG_IDX_W'(log_count));
  assign track_ok = !track_r || ((ahead_r < log_count) &&
                    (u_dut.log_r[track_slot] == track_event_r));
  assign helper_ok = table_ok && stage_ok && reserve_ok && track_ok;

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // The register file holds one push at a time with steady operands, and
  // sends a cancel only while neither a push nor a cancel is open.
  logic       push_last_r;
  time_t      push_ts_r;
  hint_tag_t  push_tag_r;
  hint_load_t push_load_r;
  hint_dur_t  push_dur_r;

  always_ff @(posedge i_clk) begin
    push_last_r <= (i_push || push_open_r) && !push_done;
    push_ts_r   <= i_push_ts;
    push_tag_r  <= i_push_tag;
    push_load_r <= i_push_load;
    push_dur_r  <= i_push_dur;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    assume (!i_push || !push_open_r);
    assume (!i_cancel || (!push_open_r && !u_dut.cancel_pend_r && !i_push));
    if (push_last_r) begin
      assume (i_push_ts == push_ts_r && i_push_tag == push_tag_r);
      assume (i_push_load == push_load_r && i_push_dur == push_dur_r);
    end
    // Pushes lie within half the time base of a base fixed for the run
    assume (in_run(i_push_ts));
  end

  always_ff @(posedge i_clk) begin
    if (!init_r) begin
      assume (i_watch == $past(i_watch) && i_base == $past(i_base));
    end
  end

  a_once :
  assert property (@(posedge i_clk) init_r || !i_rst_n || once_ok);
  a_kept :
  assert property (@(posedge i_clk) init_r || !i_rst_n || kept_ok);
  a_drop :
  assert property (@(posedge i_clk) init_r || !i_rst_n || drop_ok);
  a_drop_count :
  assert property (@(posedge i_clk) init_r || !i_rst_n || count_ok);
  a_owed :
  assert property (@(posedge i_clk) init_r || !i_rst_n || owed_ok);
  a_fifo :
  assert property (@(posedge i_clk) init_r || !i_rst_n || fifo_ok);
  a_helper :
  assert property (@(posedge i_clk) init_r || !i_rst_n || helper_ok);
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  int unsigned fails[7];
  int unsigned hits [7];

  a_once :
  assert property (watch_event && !owed |-> !(log_event.outcome inside
                   {HEV_ACTED, HEV_ACTED_LATE, HEV_CANCELLED}))
  else fails[0]++;
  a_once_kind :
  assert property (watch_event && owed |-> outcome_kind)
  else fails[0]++;
  a_kept :
  assert property (watch_event && owed && outcome_kind |-> log_keep)
  else fails[1]++;
  a_drop :
  assert property (log_drop |-> log_event.outcome inside {HEV_RELEASED, HEV_CANCEL_MISS})
  else fails[2]++;
  a_drop_count :
  assert property (1'b1 |=> drops == $past(
      i_drops_clr ? DROPS_W'(log_drop) : (log_drop && drops != '1) ? drops + 1'b1 : drops
  ))
  else fails[3]++;
  a_owed :
  assert property (owed_ok)
  else fails[4]++;
  a_fifo_bound :
  assert property (32'(log_count) <= LOG_DEPTH)
  else fails[5]++;
  a_fifo :
  assert property (track_head |-> event_valid && event_out == track_event_r)
  else fails[5]++;
  a_helper :
  assert property (helper_ok)
  else fails[6]++;

  // Attempts of each property, for the summary of the run
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      hits[0] += 32'(watch_event);
      hits[1] += 32'(watch_event && owed && outcome_kind);
      hits[2] += 32'(log_drop);
      hits[3] += 32'(log_drop);
      hits[4] += 32'(owed);
      hits[5] += 32'(track_head && pop);
      hits[6] += 32'(track_r);
    end
  end
`endif

endmodule
