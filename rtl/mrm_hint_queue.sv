// =============================================================================
// mrm_hint_queue.sv : sorted hint table with per-entry time flags
// =============================================================================

module mrm_hint_queue
  import mrm_pkg::*;
#(
    parameter int LEAD_W = WAKE_LAT_W + 1
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  time_t                                  i_time,
    // Leads per rank and their maximum over the usable ranks
    input  logic        [     NPH-1:0][LEAD_W-1:0] i_lead,
    input  logic        [  LEAD_W-1:0]             i_lead_max,
    input  logic        [     NPH-1:0]             i_rank_on,
    // Operations, at most one per cycle
    input  logic                                   i_cmp,
    input  logic                                   i_insert,
    input  logic                                   i_find,
    input  logic                                   i_drop,
    input  logic                                   i_flush,
    input  logic                                   i_fire,
    input  logic                                   i_mark,
    input  logic                                   i_retire,
    // Operands
    input  time_t                                  i_ins_ts,
    input  time_t                                  i_ins_end,
    input  hint_tag_t                              i_ins_tag,
    input  logic        [     NPH-1:0]             i_ins_ranks,
    input  hint_tag_t                              i_find_tag,
    // Status
    output logic                                   o_find_live,
    output logic                                   o_fire_ready,
    output logic                                   o_mark_ready,
    output logic                                   o_retire_ready,
    output logic        [HINT_IDX_W:0]             o_count,
    output logic        [HINT_IDX_W:0]             o_unlogged,
    // Event of the operation in this cycle
    output logic                                   o_event_valid,
    output hint_event_t                            o_event,
    output logic                                   o_event_extra,
    // Per-rank requests, OR over FIRED hints
    output logic        [     NPH-1:0]             o_prearm,
    output logic        [     NPH-1:0]             o_hold
);

  localparam int DEPTH = HINT_DEPTH;
  localparam int HIGH_W = TIME_W - LEAD_W;

  typedef logic [DEPTH-1:0] vec_t;

  // A time difference is kept in two parts and the borrow between them, so
  // that no carry chain runs over the whole time base in one cycle. Its value
  // is {high - borrow, low}.
  typedef struct packed {
    logic [HIGH_W-1:0] high;
    logic              borrow;
  } upper_t;

  typedef struct packed {
    upper_t            upper;
    logic [LEAD_W-1:0] low;
  } diff_t;

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------
  // The differences to the time base and the flags derived from them move
  // with their entry when the table shifts, so no flag is ever stale.
  typedef struct packed {
    logic           valid;
    logic           fired;
    logic           done;
    hint_tag_t      tag;
    logic [NPH-1:0] ranks;
    time_t          ts;
    time_t          fin;
    diff_t          delta;
    diff_t          left;
    logic           due;
    logic           reach;
    logic           over;
    logic [NPH-1:0] pre;
  } entry_t;

  entry_t                   entry_r    [DEPTH];
  entry_t                   entry_nxt  [DEPTH];
  vec_t                     le_r;
  vec_t                     hit_r;
  hint_tag_t                find_tag_r;
  logic      [HINT_IDX_W:0] count_r;
  logic      [     NPH-1:0] prearm_r;
  logic      [     NPH-1:0] hold_r;

  vec_t                     valid;
  vec_t                     fired;
  vec_t                     done;
  vec_t                     reach;
  vec_t                     over;
  vec_t                     due;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      valid[i] = entry_r[i].valid;
      fired[i] = entry_r[i].fired;
      done[i]  = entry_r[i].done;
      reach[i] = entry_r[i].reach;
      over[i]  = entry_r[i].over;
      due[i]   = entry_r[i].due;
    end
  end

  // ---------------------------------------------------------------------------
  // Priority helpers
  // ---------------------------------------------------------------------------
  function automatic vec_t first_of(input vec_t request);
    vec_t seen;
    seen = '0;
    for (int i = 1; i < DEPTH; i++) begin
      seen[i] = seen[i-1] | request[i-1];
    end
    return request & ~seen;
  endfunction

  function automatic vec_t from_first(input vec_t request);
    vec_t reached;
    reached[0] = request[0];
    for (int i = 1; i < DEPTH; i++) begin
      reached[i] = reached[i-1] | request[i];
    end
    return reached;
  endfunction

  // ---------------------------------------------------------------------------
  // Time differences
  // ---------------------------------------------------------------------------
  function automatic diff_t difference(input time_t later, input time_t earlier);
    diff_t            result;
    logic  [LEAD_W:0] low;
    low                 = {1'b0, later[LEAD_W-1:0]} - {1'b0, earlier[LEAD_W-1:0]};
    result.low          = low[LEAD_W-1:0];
    result.upper.borrow = low[LEAD_W];
    result.upper.high   = later[TIME_W-1:LEAD_W] - earlier[TIME_W-1:LEAD_W];
    return result;
  endfunction

  // Sign and zero of the upper part need no subtraction of the borrow
  function automatic logic is_negative(input upper_t upper);
    return upper.high[HIGH_W-1] ^ (upper.borrow && upper.high[HIGH_W-2:0] == '0);
  endfunction

  function automatic logic is_near(input upper_t upper);
    return upper.high == HIGH_W'(upper.borrow);
  endfunction

  function automatic logic is_zero(input diff_t diff);
    return is_near(diff.upper) && diff.low == '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Flags
  // ---------------------------------------------------------------------------
  diff_t             delta_now [DEPTH];
  diff_t             left_now  [DEPTH];
  diff_t             ins_delta;
  diff_t             ins_left;
  logic  [DEPTH-1:0] due_now;
  logic  [DEPTH-1:0] reach_now;
  logic  [DEPTH-1:0] over_now;
  logic  [  NPH-1:0] pre_now   [DEPTH];

  assign ins_delta = difference(i_ins_ts, i_time);
  assign ins_left  = difference(i_ins_end, i_time);

  // A difference below 2^LEAD_W is compared on its low bits only
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      logic              negative;
      logic              near;
      logic [LEAD_W-1:0] low;
      delta_now[i] = difference(entry_r[i].ts, i_time);
      left_now[i]  = difference(entry_r[i].fin, i_time);
      negative     = is_negative(entry_r[i].delta.upper);
      near         = is_near(entry_r[i].delta.upper);
      low          = entry_r[i].delta.low;
      due_now[i]   = negative || (near && low <= i_lead_max);
      reach_now[i] = negative || is_zero(entry_r[i].delta);
      over_now[i]  = is_negative(entry_r[i].left.upper) || is_zero(entry_r[i].left);
      for (int r = 0; r < NPH; r++) begin
        pre_now[i][r] = negative || (near && low < i_lead[r]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  vec_t queued;
  vec_t candidate;
  vec_t fired_after;
  vec_t mark_req;
  vec_t mark_pick;
  vec_t retire_req;
  vec_t remove_from;
  vec_t insert_at;
  logic fire_late;
  logic mark_acted;

  assign queued     = valid & ~fired;
  assign candidate  = first_of(queued);
  assign mark_req   = valid & fired & ~done & reach;
  assign mark_pick  = first_of(mark_req);
  assign retire_req = valid & fired & done & over;

  // Fired entries behind the first queued one have a strictly later time
  always_comb begin
    fired_after[DEPTH-1] = 1'b0;
    for (int i = DEPTH - 2; i >= 0; i--) begin
      fired_after[i] = fired_after[i+1] | (valid[i+1] & fired[i+1]);
    end
  end

  always_comb begin
    fire_late  = 1'b0;
    mark_acted = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (candidate[i]) begin
        fire_late = fired_after[i] || |(entry_r[i].ranks & ~i_rank_on & entry_r[i].pre);
      end
      if (mark_pick[i]) begin
        mark_acted = &(~entry_r[i].ranks | i_rank_on);
      end
    end
  end

  assign o_fire_ready   = |(candidate & due);
  assign o_mark_ready   = |mark_req;
  assign o_retire_ready = |retire_req;

  always_comb begin
    o_find_live = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      o_find_live = o_find_live | (valid[i] && entry_r[i].tag == i_find_tag);
    end
  end

  // ---------------------------------------------------------------------------
  // Operation events
  // ---------------------------------------------------------------------------
  // A RELEASED that follows an outcome and a CANCEL_MISS are extra events,
  // which the log may drop.
  always_comb begin
    o_event_valid = 1'b0;
    o_event       = '{tag: '0, outcome: HEV_NONE};
    o_event_extra = 1'b0;
    if (i_flush) begin
      o_event_valid   = 1'b1;
      o_event.tag     = entry_r[0].tag;
      o_event.outcome = entry_r[0].fired ? HEV_RELEASED : HEV_CANCELLED;
      o_event_extra   = entry_r[0].done;
    end
    if (i_drop) begin
      o_event_valid   = 1'b1;
      o_event.tag     = find_tag_r;
      o_event.outcome = HEV_CANCEL_MISS;
      o_event_extra   = 1'b1;
      for (int i = 0; i < DEPTH; i++) begin
        if (hit_r[i]) begin
          o_event.outcome = entry_r[i].fired ? HEV_RELEASED : HEV_CANCELLED;
          o_event_extra   = entry_r[i].done;
        end
      end
    end
    if (i_fire) begin
      o_event_valid   = fire_late;
      o_event.outcome = HEV_ACTED_LATE;
      for (int i = 0; i < DEPTH; i++) begin
        if (candidate[i]) begin
          o_event.tag = entry_r[i].tag;
        end
      end
    end
    if (i_mark) begin
      o_event_valid   = 1'b1;
      o_event.outcome = mark_acted ? HEV_ACTED : HEV_ACTED_LATE;
      for (int i = 0; i < DEPTH; i++) begin
        if (mark_pick[i]) begin
          o_event.tag = entry_r[i].tag;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Table update
  // ---------------------------------------------------------------------------
  always_comb begin
    remove_from = '0;
    if (i_flush) begin
      remove_from = '1;
    end
    if (i_drop) begin
      remove_from = from_first(hit_r);
    end
    if (i_retire) begin
      remove_from = from_first(retire_req);
    end
  end

  always_comb begin
    insert_at = '0;
    if (i_insert) begin
      insert_at = ~le_r & {le_r[DEPTH-2:0], 1'b1};
    end
  end

  // Every entry first takes its fresh time differences and flags. A queued
  // entry that is due keeps the rank flags of the sample in which it became
  // due, so that a hint that waits to fire, such as the second of two hints
  // with one timestamp, is judged late on that sample.
  entry_t fresh[DEPTH];

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      fresh[i]       = entry_r[i];
      fresh[i].delta = delta_now[i];
      fresh[i].left  = left_now[i];
      fresh[i].due   = due_now[i];
      fresh[i].reach = reach_now[i];
      fresh[i].over  = over_now[i];
      fresh[i].pre   = (entry_r[i].due && !entry_r[i].fired) ? entry_r[i].pre : pre_now[i];
    end
  end

  always_comb begin
    entry_t added;
    added       = '0;
    added.valid = 1'b1;
    added.tag   = i_ins_tag;
    added.ranks = i_ins_ranks;
    added.ts    = i_ins_ts;
    added.fin   = i_ins_end;
    added.delta = ins_delta;
    added.left  = ins_left;

    entry_nxt   = fresh;

    if (i_fire) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (candidate[i]) begin
          entry_nxt[i].fired = 1'b1;
          entry_nxt[i].done  = fire_late;
          entry_nxt[i].pre   = pre_now[i];
        end
      end
    end

    if (i_mark) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (mark_pick[i]) begin
          entry_nxt[i].done = 1'b1;
        end
      end
    end

    if (i_insert) begin
      for (int i = 1; i < DEPTH; i++) begin
        if (!le_r[i] && !insert_at[i]) begin
          entry_nxt[i] = fresh[i-1];
        end
      end
      for (int i = 0; i < DEPTH; i++) begin
        if (insert_at[i]) begin
          entry_nxt[i] = added;
        end
      end
    end

    for (int i = 0; i < DEPTH - 1; i++) begin
      if (remove_from[i]) begin
        entry_nxt[i] = fresh[i+1];
      end
    end
    if (remove_from[DEPTH-1]) begin
      entry_nxt[DEPTH-1] = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  logic [HINT_IDX_W:0] count_nxt;
  vec_t                le_nxt;
  vec_t                hit_nxt;
  logic [     NPH-1:0] prearm_nxt;
  logic [     NPH-1:0] hold_nxt;

  always_comb begin
    count_nxt = count_r;
    if (i_insert) begin
      count_nxt = count_r + 1'b1;
    end
    if (|remove_from) begin
      count_nxt = count_r - 1'b1;
    end
  end

  // The new entry goes behind every entry whose time is not later than its own
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      time_t ahead;
      ahead      = i_ins_ts - entry_r[i].ts;
      le_nxt[i]  = valid[i] && !ahead[TIME_W-1];
      hit_nxt[i] = valid[i] && entry_r[i].tag == i_find_tag;
    end
  end

  always_comb begin
    prearm_nxt = '0;
    hold_nxt   = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (valid[i] && fired[i] && !over[i]) begin
        prearm_nxt = prearm_nxt | (entry_r[i].ranks & entry_r[i].pre);
        hold_nxt   = hold_nxt | entry_r[i].ranks;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_r    <= '{default: '0};
      le_r       <= '0;
      hit_r      <= '0;
      find_tag_r <= '0;
      count_r    <= '0;
      prearm_r   <= '0;
      hold_r     <= '0;
    end else begin
      entry_r  <= entry_nxt;
      count_r  <= count_nxt;
      prearm_r <= prearm_nxt;
      hold_r   <= hold_nxt;
      if (i_cmp) begin
        le_r <= le_nxt;
      end
      if (i_find) begin
        hit_r      <= hit_nxt;
        find_tag_r <= i_find_tag;
      end
    end
  end

  assign o_count    = count_r;
  assign o_unlogged = (HINT_IDX_W + 1)'($countones(valid & ~done));
  assign o_prearm   = prearm_r;
  assign o_hold     = hold_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Operations
  a_one_op :
  assert property ($onehot0({i_cmp, i_insert, i_find, i_drop, i_flush, i_fire, i_mark, i_retire}));
  a_count :
  assert property (count_r == (HINT_IDX_W + 1)'($countones(valid)) && 32'(count_r) <= DEPTH);
  a_insert_room :
  assert property (i_insert |-> 32'(count_r) < DEPTH);
  a_flush_head :
  assert property (i_flush |-> valid[0]);
  a_fire_ready :
  assert property (i_fire |-> o_fire_ready);
  a_mark_ready :
  assert property (i_mark |-> o_mark_ready);
  a_retire_ready :
  assert property (i_retire |-> o_retire_ready);
  a_hit_onehot :
  assert property ($onehot0(hit_r));

  function automatic time_t joined(input diff_t diff);
    return {diff.upper.high - HIGH_W'(diff.upper.borrow), diff.low};
  endfunction

  // Table order and contents
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry_check
    a_done_fired :
    assert property (entry_r[i].done |-> entry_r[i].fired && entry_r[i].valid);
    a_ranks_set :
    assert property (entry_r[i].valid |-> entry_r[i].ranks[0]);
    time_t delta_joined;
    time_t left_joined;
    assign delta_joined = joined(entry_r[i].delta);
    assign left_joined  = joined(entry_r[i].left);
    a_delta_joined :
    assert property (valid[i] |-> delta_joined == entry_r[i].ts - $past(i_time));
    a_left_joined :
    assert property (valid[i] |-> left_joined == entry_r[i].fin - $past(i_time));
    logic [NPH-1:0] entry_pre;
    assign entry_pre = entry_r[i].pre;
    // Held in flops reset with the block, because one simulator carried a
    // |=> attempt across the end of reset
    logic           keep_pre_r;
    logic [NPH-1:0] entry_pre_r;
    always_ff @(posedge i_clk) begin
      keep_pre_r  <= i_rst_n && valid[i] && due[i] && !fired[i] && !i_insert &&
          (remove_from == '0) && !i_fire;
      entry_pre_r <= entry_pre;
    end
    a_due_pre_kept :
    assert property (keep_pre_r |-> entry_pre == entry_pre_r);
    if (i < DEPTH - 1) begin : g_pair
      a_packed :
      assert property (entry_r[i+1].valid |-> entry_r[i].valid);
      a_sorted :
      assert property (entry_r[i+1].valid |-> !($signed(entry_r[i+1].ts - entry_r[i].ts) < 0));
    end
    for (genvar j = i + 1; j < DEPTH; j++) begin : g_tag
      a_tag_unique :
      assert property (entry_r[j].valid |-> entry_r[i].tag != entry_r[j].tag);
    end
  end

  // Every hint leaves the unlogged set exactly once, with its outcome
  logic                closes;
  logic [HINT_IDX_W:0] unlogged_nxt;

  assign closes = (i_fire && fire_late) || i_mark || (i_flush && !done[0])
                || (i_drop && |(hit_r & ~done));
  assign unlogged_nxt = o_unlogged + (HINT_IDX_W + 1)'(i_insert) - (HINT_IDX_W + 1)'(closes);

  a_one_outcome :
  assert property (1'b1 |=> o_unlogged == $past(unlogged_nxt));
  a_outcome_event :
  assert property (closes == (o_event_valid && !o_event_extra));
  a_hold_fired :
  assert property (|o_hold |-> $past(|(valid & fired)));
  a_prearm_held :
  assert property ((o_prearm & ~o_hold) == '0);
`endif

endmodule
