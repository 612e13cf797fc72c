// =============================================================================
// fv_hint_queue.sv : hint table order, count and ownership properties
// =============================================================================

module fv_hint_queue
  import mrm_pkg::*;
#(
    parameter int LEAD_W = WAKE_LAT_W + 1
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input time_t                              i_time,
    input logic      [   NPH-1:0][LEAD_W-1:0] i_lead,
    input logic      [LEAD_W-1:0]             i_lead_max,
    input logic      [   NPH-1:0]             i_rank_on,
    input logic                               i_cmp,
    input logic                               i_insert,
    input logic                               i_find,
    input logic                               i_drop,
    input logic                               i_flush,
    input logic                               i_fire,
    input logic                               i_mark,
    input logic                               i_retire,
    input time_t                              i_ins_ts,
    input time_t                              i_ins_end,
    input hint_tag_t                          i_ins_tag,
    input logic      [   NPH-1:0]             i_ins_ranks,
    input hint_tag_t                          i_find_tag,
    // Two watched tags and the start of the time window, fixed for a run
    input hint_tag_t                          i_watch_x,
    input hint_tag_t                          i_watch_y,
    input time_t                              i_base
);

  localparam int DEPTH = HINT_DEPTH;

  logic                       find_live;
  logic                       fire_ready;
  logic                       mark_ready;
  logic                       retire_ready;
  logic        [HINT_IDX_W:0] count;
  logic        [HINT_IDX_W:0] unlogged;
  logic                       event_valid;
  logic                       event_extra;
  hint_event_t                event_out;
  logic        [     NPH-1:0] prearm;
  logic        [     NPH-1:0] hold;

  mrm_hint_queue #(
      .LEAD_W(LEAD_W)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_time        (i_time),
      .i_lead        (i_lead),
      .i_lead_max    (i_lead_max),
      .i_rank_on     (i_rank_on),
      .i_cmp         (i_cmp),
      .i_insert      (i_insert),
      .i_find        (i_find),
      .i_drop        (i_drop),
      .i_flush       (i_flush),
      .i_fire        (i_fire),
      .i_mark        (i_mark),
      .i_retire      (i_retire),
      .i_ins_ts      (i_ins_ts),
      .i_ins_end     (i_ins_end),
      .i_ins_tag     (i_ins_tag),
      .i_ins_ranks   (i_ins_ranks),
      .i_find_tag    (i_find_tag),
      .o_find_live   (find_live),
      .o_fire_ready  (fire_ready),
      .o_mark_ready  (mark_ready),
      .o_retire_ready(retire_ready),
      .o_count       (count),
      .o_unlogged    (unlogged),
      .o_event_valid (event_valid),
      .o_event       (event_out),
      .o_event_extra (event_extra),
      .o_prearm      (prearm),
      .o_hold        (hold)
  );

  // ---------------------------------------------------------------------------
  // Table view
  // ---------------------------------------------------------------------------
  typedef logic [DEPTH-1:0] vec_t;
  typedef logic [HINT_IDX_W-1:0] idx_t;

  vec_t                           valid;
  vec_t                           fired;
  hint_tag_t [DEPTH-1:0]          tag;
  time_t     [DEPTH-1:0]          ts;
  time_t     [DEPTH-1:0]          fin;
  logic      [DEPTH-1:0][NPH-1:0] ranks;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      valid[i] = u_dut.entry_r[i].valid;
      fired[i] = u_dut.entry_r[i].fired;
      tag[i]   = u_dut.entry_r[i].tag;
      ts[i]    = u_dut.entry_r[i].ts;
      fin[i]   = u_dut.entry_r[i].fin;
      ranks[i] = u_dut.entry_r[i].ranks;
    end
  end

  function automatic logic later_or_equal(input time_t a, input time_t b);
    time_t diff;
    diff = a - b;
    return !diff[TIME_W-1];
  endfunction

  // Every time of a run lies less than 2^47 ticks after the base
  function automatic logic in_run(input time_t t);
    time_t offset;
    offset = t - i_base;
    return !offset[TIME_W-1];
  endfunction

  // Live entries packed at the head, each at or after the one ahead of it,
  // and all of them within the window of the run
  logic sorted;
  logic windowed;
  logic unique_tags;
  logic count_ok;

  always_comb begin
    sorted      = 1'b1;
    windowed    = 1'b1;
    unique_tags = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      if (valid[i] && !in_run(ts[i])) begin
        windowed = 1'b0;
      end
    end
    for (int i = 0; i < DEPTH - 1; i++) begin
      if (valid[i+1] && !(valid[i] && later_or_equal(ts[i+1], ts[i]))) begin
        sorted = 1'b0;
      end
      for (int j = i + 1; j < DEPTH; j++) begin
        if (valid[j] && tag[j] == tag[i]) begin
          unique_tags = 1'b0;
        end
      end
    end
  end

  assign count_ok = (count == (HINT_IDX_W + 1)'($countones(valid))) && (32'(count) <= DEPTH);

  // ---------------------------------------------------------------------------
  // Watched tags
  // ---------------------------------------------------------------------------
  vec_t x_at;
  vec_t y_at;
  idx_t x_pos;
  idx_t y_pos;

  always_comb begin
    x_pos = '0;
    y_pos = '0;
    for (int i = 0; i < DEPTH; i++) begin
      x_at[i] = valid[i] && (tag[i] == i_watch_x);
      y_at[i] = valid[i] && (tag[i] == i_watch_y);
      if (x_at[i]) begin
        x_pos = idx_t'(i);
      end
      if (y_at[i]) begin
        y_pos = idx_t'(i);
      end
    end
  end

  // Expected presence and contents of the watched hints
  logic                     x_live_r;
  time_t                    x_ts_r;
  time_t                    x_fin_r;
  logic      [     NPH-1:0] x_ranks_r;
  logic                     y_live_r;
  time_t                    y_ts_r;
  logic                     x_first_r;
  time_t                    time_r;
  logic                     cmp_r;
  logic                     find_r;
  hint_tag_t                find_tag_r;
  logic                     find_live_r;
  time_t                    cmp_ts_r;
  logic      [HINT_IDX_W:0] count_r;
  logic                     run_r;
  logic                     insert_r;
  logic                     remove_r;
  logic                     x_removed;
  logic                     y_removed;

  time_t                    x_ts;
  time_t                    x_fin;
  logic      [     NPH-1:0] x_ranks;
  logic                     x_single;
  logic                     insert_x;
  logic                     keep_x;
  logic                     removing;

  assign x_ts     = ts[x_pos];
  assign x_fin    = fin[x_pos];
  assign x_ranks  = ranks[x_pos];
  assign x_single = ($countones(x_at) == 1);
  assign insert_x = i_insert && (i_ins_tag == i_watch_x);
  assign keep_x   = (x_at != '0) && !x_removed;
  assign removing = i_flush || i_retire || (i_drop && find_live_r);

  // A retire takes the first entry that the table offers for it, and that
  // entry must be fired and over. The over flag lags the time base by two
  // cycles, so the end is checked against the time of two cycles back.
  vec_t retire_pick;

  assign retire_pick = u_dut.retire_req & (~u_dut.retire_req + 1'b1);

  always_comb begin
    x_removed = 1'b0;
    y_removed = 1'b0;
    if (i_flush && event_valid) begin
      x_removed = (event_out.tag == i_watch_x);
      y_removed = (event_out.tag == i_watch_y);
    end
    if (i_drop) begin
      x_removed = (find_tag_r == i_watch_x);
      y_removed = (find_tag_r == i_watch_y);
    end
    if (i_retire) begin
      x_removed = (retire_pick & x_at) != '0;
      y_removed = (retire_pick & y_at) != '0;
    end
  end

  time_t time_old_r;

  always_ff @(posedge i_clk) begin
    time_r     <= i_time;
    time_old_r <= time_r;
    cmp_r      <= i_rst_n && i_cmp;
    find_r     <= i_rst_n && i_find;
    cmp_ts_r   <= i_ins_ts;
    count_r    <= count;
    run_r      <= i_rst_n;
    insert_r   <= i_rst_n && i_insert;
    remove_r   <= i_rst_n && removing;
    if (i_find) begin
      find_tag_r  <= i_find_tag;
      find_live_r <= find_live;
    end
    if (!i_rst_n) begin
      x_live_r  <= 1'b0;
      y_live_r  <= 1'b0;
      x_first_r <= 1'b0;
    end else begin
      if (i_insert && i_ins_tag == i_watch_x) begin
        x_live_r  <= 1'b1;
        x_ts_r    <= i_ins_ts;
        x_fin_r   <= i_ins_end;
        x_ranks_r <= i_ins_ranks;
        x_first_r <= !y_live_r;
      end else if (x_removed) begin
        x_live_r <= 1'b0;
      end
      if (i_insert && i_ins_tag == i_watch_y) begin
        y_live_r  <= 1'b1;
        y_ts_r    <= i_ins_ts;
        x_first_r <= x_live_r;
      end else if (y_removed) begin
        y_live_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic                 count_step;
  logic  [HINT_IDX_W:0] x_count;
  logic  [HINT_IDX_W:0] y_count;
  logic                 x_kept;
  logic                 y_kept;
  time_t                x_left_old;
  logic                 retire_ok;
  logic                 x_ahead;
  logic                 order_ok;

  assign count_step = !run_r || (count == count_r + (HINT_IDX_W + 1)'(insert_r) -
                                (HINT_IDX_W + 1)'(remove_r));
  assign x_count = (HINT_IDX_W + 1)'($countones(x_at));
  assign y_count = (HINT_IDX_W + 1)'($countones(y_at));
  assign x_kept = (x_count == (HINT_IDX_W + 1)'(x_live_r)) &&
                  (!x_live_r || (x_ts == x_ts_r && x_fin == x_fin_r && x_ranks == x_ranks_r));
  assign y_kept = (y_count == (HINT_IDX_W + 1)'(y_live_r)) && (!y_live_r || ts[y_pos] == y_ts_r);
  assign x_left_old = x_fin_r - time_old_r;
  assign retire_ok = !(i_retire && x_removed) || (fired[x_pos] && $signed(x_left_old) <= 0);
  assign x_ahead = (x_ts_r == y_ts_r) ? x_first_r : later_or_equal(y_ts_r, x_ts_r);
  assign order_ok = !(x_live_r && y_live_r) || ((x_pos < y_pos) == x_ahead);

  // Compare and find results still match the table when they are used
  vec_t le_now;
  vec_t hit_now;
  logic fresh_ok;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      le_now[i]  = valid[i] && later_or_equal(cmp_ts_r, ts[i]);
      hit_now[i] = valid[i] && (tag[i] == find_tag_r);
    end
  end

  // The time left to an end is taken one cycle late, and the over flag from
  // it one cycle later still
  logic flags_ok;

  always_comb begin
    flags_ok = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      time_t left;
      left = {u_dut.entry_r[i].left.upper.high, u_dut.entry_r[i].left.low};
      left = left - (time_t'(u_dut.entry_r[i].left.upper.borrow) << LEAD_W);
      if (valid[i] && left != fin[i] - time_r) begin
        flags_ok = 1'b0;
      end
      if (valid[i] && u_dut.entry_r[i].over && $signed(fin[i] - time_old_r) > 0) begin
        flags_ok = 1'b0;
      end
    end
  end

  assign fresh_ok = (!cmp_r || u_dut.le_r == le_now) && flags_ok &&
                    (run_r || (valid == '0 && count == '0 && !x_live_r && !y_live_r)) &&
                    (!find_r || (u_dut.hit_r == hit_now && u_dut.find_tag_r == find_tag_r &&
                                 find_live_r == (hit_now != '0)));

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Operations as the scheduler issues them
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    assume ($countones({i_cmp, i_insert, i_find, i_drop, i_flush, i_fire, i_mark, i_retire}) <= 1);
    assume (i_watch_x != i_watch_y);
    if (i_insert) begin
      assume (cmp_r && i_ins_ts == cmp_ts_r && 32'(count) < DEPTH);
      assume (i_find_tag == i_ins_tag && !find_live);
    end
    assume (!i_drop || find_r);
    assume (!i_flush || count != '0);
    assume (!i_fire || fire_ready);
    assume (!i_mark || mark_ready);
    assume (!i_retire || retire_ready);
  end

  // Pushes are at most 2^46 ticks ahead and not over, and a hint leaves the
  // table soon after its end, so the live hints span less than 2^47 ticks.
  always_comb begin
    if (i_cmp || i_insert) begin
      assume (in_run(i_ins_ts));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!init_r) begin
      assume (i_watch_x == $past(i_watch_x) && i_watch_y == $past(i_watch_y));
      assume (i_base == $past(i_base));
    end
  end

  a_sorted :
  assert property (@(posedge i_clk) init_r || sorted);
  a_count :
  assert property (@(posedge i_clk) init_r || (count_ok && count_step));
  a_watch :
  assert property (@(posedge i_clk) init_r || (x_kept && y_kept && retire_ok));
  a_order :
  assert property (@(posedge i_clk) init_r || order_ok);
  a_helper :
  assert property (@(posedge i_clk) init_r || (windowed && unique_tags && fresh_ok));
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  int unsigned fails[5];
  int unsigned hits [5];

  a_sorted :
  assert property (sorted)
  else fails[0]++;
  a_count :
  assert property (count_ok)
  else fails[1]++;
  a_count_insert :
  assert property (i_insert |=> count == $past(count) + 1'b1)
  else fails[1]++;
  a_count_remove :
  assert property (removing |=> count == $past(count) - 1'b1)
  else fails[1]++;
  a_count_keep :
  assert property (!i_insert && !removing |=> $stable(count))
  else fails[1]++;
  a_watch_insert :
  assert property (insert_x |=> x_single && x_ts == $past(i_ins_ts))
  else fails[2]++;
  a_watch_insert_data :
  assert property (insert_x |=> x_fin == $past(i_ins_end) && x_ranks == $past(i_ins_ranks))
  else fails[2]++;
  a_watch_kept :
  assert property (keep_x |=> x_single && $stable(x_ts) && $stable(x_fin) && $stable(x_ranks))
  else fails[2]++;
  a_watch_gone :
  assert property (x_at != '0 && x_removed |=> x_at == '0)
  else fails[2]++;
  a_watch_retire :
  assert property (retire_ok)
  else fails[2]++;
  a_watch_single :
  assert property (x_count <= 1 && y_count <= 1)
  else fails[2]++;
  a_order :
  assert property (order_ok)
  else fails[3]++;
  a_helper :
  assert property (windowed && unique_tags && fresh_ok)
  else fails[4]++;

  // Attempts of each property, for the summary of the run
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      hits[0] += 32'(i_insert && valid[0]);
      hits[1] += 32'(removing);
      hits[2] += 32'(x_removed);
      hits[3] += 32'(x_live_r && y_live_r && x_ts_r == y_ts_r);
      hits[4] += 32'(cmp_r && i_insert);
    end
  end
`endif

endmodule
