// =============================================================================
// fv_hint_sched.sv : scheduler use of the hint table
// =============================================================================

module fv_hint_sched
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
    input logic       [PH_CNT_W-1:0]                 i_usable_count
);

  localparam int DEPTH = HINT_DEPTH;
  localparam logic [1:0] ENGINE_DROP = 2'd1;
  localparam logic [1:0] ENGINE_PUSH = 2'd2;

  logic                        push_done;
  hint_push_e                  push_result;
  logic                        event_valid;
  hint_event_t                 event_out;
  logic        [ HINT_IDX_W:0] live_count;
  logic        [EVLOG_IDX_W:0] log_count;
  logic                        empty;
  logic        [         15:0] drops;
  logic        [      NPH-1:0] prearm;
  logic        [      NPH-1:0] hold;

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
  // Table operations as the scheduler issues them
  // ---------------------------------------------------------------------------
  logic                     cmp;
  logic                     insert;
  logic                     find;
  logic                     drop;
  logic                     flush;
  logic                     fire;
  logic                     mark;
  logic                     retire;
  time_t                    ins_ts;
  hint_tag_t                ins_tag;
  hint_tag_t                find_tag;
  logic                     find_live;
  logic      [HINT_IDX_W:0] count;

  assign cmp       = u_dut.u_queue.i_cmp;
  assign insert    = u_dut.u_queue.i_insert;
  assign find      = u_dut.u_queue.i_find;
  assign drop      = u_dut.u_queue.i_drop;
  assign flush     = u_dut.u_queue.i_flush;
  assign fire      = u_dut.u_queue.i_fire;
  assign mark      = u_dut.u_queue.i_mark;
  assign retire    = u_dut.u_queue.i_retire;
  assign ins_ts    = u_dut.u_queue.i_ins_ts;
  assign ins_tag   = u_dut.u_queue.i_ins_tag;
  assign find_tag  = u_dut.u_queue.i_find_tag;
  assign find_live = u_dut.u_queue.o_find_live;
  assign count     = u_dut.u_queue.o_count;

  logic  cmp_r;
  logic  find_r;
  time_t cmp_ts_r;
  logic  push_open_r;

  always_ff @(posedge i_clk) begin
    cmp_r    <= i_rst_n && cmp;
    find_r   <= i_rst_n && find;
    cmp_ts_r <= ins_ts;
    if (!i_rst_n) begin
      push_open_r <= 1'b0;
    end else if (i_push) begin
      push_open_r <= 1'b1;
    end else if (push_done) begin
      push_open_r <= 1'b0;
    end
  end

  logic one_op;
  logic insert_free;
  logic insert_ok;
  logic drop_ok;
  logic other_ok;

  assign one_op = $countones({cmp, insert, find, drop, flush, fire, mark, retire}) <= 1;
  // The table proof bounds the count by the depth, so not full is not equal
  assign insert_free = (find_tag == ins_tag) && !find_live && (32'(count) != DEPTH);
  assign insert_ok = !insert || (cmp_r && ins_ts == cmp_ts_r && insert_free);
  assign drop_ok = !drop || find_r;
  assign other_ok = (!flush || count != '0) && (!fire || u_dut.u_queue.o_fire_ready) &&
                    (!mark || u_dut.u_queue.o_mark_ready) &&
                    (!retire || u_dut.u_queue.o_retire_ready);

  // Push stages match the open push, and the compare and the find stay one
  // cycle ahead of their insert and drop
  logic push_stage;
  logic push_one;
  logic helper_ok;

  assign push_stage = u_dut.push_s1_r || u_dut.push_s2_r || u_dut.push_ready_r;
  assign push_one = $countones({u_dut.push_s1_r, u_dut.push_s2_r, u_dut.push_ready_r}) <= 1;
  assign helper_ok = (push_open_r == (u_dut.push_busy_r || push_done)) && push_one &&
                     (u_dut.push_busy_r == (push_stage || u_dut.engine_r == ENGINE_PUSH)) &&
                     (u_dut.engine_r != ENGINE_PUSH || (u_dut.push_ready_r && cmp_r)) &&
                     (u_dut.engine_r != ENGINE_DROP || find_r);

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // The register file holds one push at a time with steady operands, and
  // sends a cancel only while neither a push nor a cancel is open.
  logic push_last_r;
  time_t push_ts_r;
  hint_tag_t push_tag_r;

  always_ff @(posedge i_clk) begin
    push_last_r <= push_open_r && !push_done;
    push_ts_r   <= i_push_ts;
    push_tag_r  <= i_push_tag;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    assume (!i_push || !push_open_r);
    assume (!i_cancel || (!push_open_r && !u_dut.cancel_pend_r && !i_push));
    if (push_last_r) begin
      assume (i_push_ts == push_ts_r && i_push_tag == push_tag_r);
    end
  end

  a_one_op :
  assert property (@(posedge i_clk) init_r || !i_rst_n || one_op);
  a_insert :
  assert property (@(posedge i_clk) init_r || !i_rst_n || insert_ok);
  a_drop :
  assert property (@(posedge i_clk) init_r || !i_rst_n || drop_ok);
  a_ready :
  assert property (@(posedge i_clk) init_r || !i_rst_n || other_ok);
  a_helper :
  assert property (@(posedge i_clk) init_r || !i_rst_n || helper_ok);
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  int unsigned fails[5];
  int unsigned hits [5];

  a_one_op :
  assert property (one_op)
  else fails[0]++;
  a_insert :
  assert property (insert |-> $past(cmp) && $stable(ins_ts) && insert_free)
  else fails[1]++;
  a_drop :
  assert property (drop |-> $past(find))
  else fails[2]++;
  a_ready :
  assert property (other_ok)
  else fails[3]++;
  a_helper :
  assert property (helper_ok)
  else fails[4]++;

  // Attempts of each property, for the summary of the run
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      hits[0] += 32'(cmp || find || flush || fire || mark || retire);
      hits[1] += 32'(insert);
      hits[2] += 32'(drop);
      hits[3] += 32'(flush || fire || mark || retire);
      hits[4] += 32'(push_open_r);
    end
  end
`endif

endmodule
