// =============================================================================
// fv_dpc_pattern.sv : issue-enable window and level limit properties
// =============================================================================

module fv_dpc_pattern
  import mrm_dpc_pkg::*;
#(
    parameter int NC = 4
) (
    input logic            i_clk,
    input logic            i_rst_n,
    input level_t [NC-1:0] i_level_nxt
);

  localparam int SPAN = 1 << PATTERN_W;
  localparam int STEP = SPAN / NC;
  localparam int RUN_W = PATTERN_W + 1;
  localparam int ONES_W = PATTERN_W + 2;

  typedef logic [RUN_W-1:0] run_t;
  typedef logic [ONES_W-1:0] ones_t;

  logic [NC-1:0] issue_en;

  mrm_dpc_pattern #(
      .NC(NC)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_level_nxt(i_level_nxt),
      .o_issue_en (issue_en)
  );

  // ---------------------------------------------------------------------------
  // Reference pattern
  // ---------------------------------------------------------------------------
  function automatic pattern_t reverse(input pattern_t value);
    pattern_t result;
    for (int b = 0; b < PATTERN_W; b++) begin
      result[PATTERN_W-1-b] = value[b];
    end
    return result;
  endfunction

  function automatic logic enable_of(input pattern_t count, input int cluster, input level_t level);
    pattern_t phase;
    phase = reverse(count) + pattern_t'(cluster * STEP);
    return level_t'(phase) >= level;
  endfunction

  // ---------------------------------------------------------------------------
  // Loaded levels, enable history and steady run
  // ---------------------------------------------------------------------------
  // loaded_r is the level loaded with the enables of this cycle. run_r counts
  // the cycles before this one whose enables were loaded out of reset at the
  // same level, so run_r >= SPAN - 1 means that the SPAN cycles ending with
  // this one share one level and one unbroken count.
  level_t   [NC-1:0]           loaded_r;
  logic     [NC-1:0][SPAN-1:0] history_r;
  run_t     [NC-1:0]           run_r;
  logic                        live_r;
  pattern_t                    count_r;

  always_ff @(posedge i_clk) begin
    live_r  <= i_rst_n;
    count_r <= i_rst_n ? count_r + 1'b1 : '0;
    for (int c = 0; c < NC; c++) begin
      loaded_r[c]  <= i_level_nxt[c];
      history_r[c] <= {history_r[c][SPAN-2:0], issue_en[c]};
      if (i_rst_n && live_r && (i_level_nxt[c] == loaded_r[c])) begin
        run_r[c] <= (run_r[c] == run_t'(SPAN)) ? run_r[c] : run_r[c] + 1'b1;
      end else begin
        run_r[c] <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  ones_t [NC-1:0] window_ones;
  logic  [NC-1:0] window_ok;
  logic  [NC-1:0] limit_ok;
  logic  [NC-1:0] pattern_ok;
  logic  [NC-1:0] helper_ok;
  logic           all_equal;
  logic           spread_ok;
  int             enabled;

  always_comb begin
    all_equal = 1'b1;
    enabled   = 0;
    for (int c = 0; c < NC; c++) begin
      window_ones[c] = ones_t'(issue_en[c]);
      for (int j = 0; j < SPAN - 1; j++) begin
        window_ones[c] = window_ones[c] + ones_t'(history_r[c][j]);
      end
      window_ok[c] = (run_r[c] < run_t'(SPAN - 1)) ||
          (window_ones[c] == ones_t'(SPAN) - ones_t'(loaded_r[c]));
      limit_ok[c] = !live_r || (loaded_r[c] != level_t'(SPAN)) || !issue_en[c];
      limit_ok[c] = limit_ok[c] && (!live_r || (loaded_r[c] != '0) || issue_en[c]);
      pattern_ok[c] = !live_r || (issue_en[c] == enable_of(count_r - 1'b1, c, loaded_r[c]));

      // Every bit of the history within the run follows the reference
      helper_ok[c] = (u_dut.count_r == count_r) && (loaded_r[c] <= level_t'(SPAN));
      for (int j = 1; j < SPAN; j++) begin
        if (run_r[c] >= run_t'(j)) begin
          helper_ok[c] = helper_ok[c] &&
              (history_r[c][j-1] == enable_of(count_r - pattern_t'(j + 1), c, loaded_r[c]));
        end
      end

      all_equal = all_equal && (loaded_r[c] == loaded_r[0]);
      enabled   = enabled + int'(issue_en[c]);
    end
    spread_ok = !live_r || !all_equal ||
        ((enabled * SPAN <= NC * (SPAN - int'(loaded_r[0])) + SPAN) &&
         (NC * (SPAN - int'(loaded_r[0])) <= enabled * SPAN + SPAN));
  end

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // Levels come from the throttle, which keeps them at or below 2^W
  always_comb begin
    for (int c = 0; c < NC; c++) begin
      assume (i_level_nxt[c] <= level_t'(SPAN));
    end
  end

  a_window :
  assert property (@(posedge i_clk) init_r || (&window_ok));
  a_limit :
  assert property (@(posedge i_clk) init_r || (&limit_ok));
  a_pattern :
  assert property (@(posedge i_clk) init_r || (&pattern_ok));
  a_spread :
  assert property (@(posedge i_clk) init_r || spread_ok);
  // Controls leave the helper out, so that a property shows the fault
`ifndef FORMAL_NO_HELPER
  a_helper :
  assert property (@(posedge i_clk) init_r || (&helper_ok));
`endif
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  int unsigned fails[5];
  int unsigned hits [5];

  for (genvar c = 0; c < NC; c++) begin : g_cluster
    a_window :
    assert property (run_r[c] >= run_t'(SPAN - 1) |->
        window_ones[c] == ones_t'(SPAN) - ones_t'(loaded_r[c]))
    else fails[0]++;
    a_full_blocks :
    assert property (live_r && loaded_r[c] == level_t'(SPAN) |-> !issue_en[c])
    else fails[1]++;
    a_zero_enables :
    assert property (live_r && loaded_r[c] == '0 |-> issue_en[c])
    else fails[1]++;
    a_pattern :
    assert property (live_r |-> issue_en[c] == enable_of(count_r - 1'b1, c, loaded_r[c]))
    else fails[2]++;
  end

  a_spread :
  assert property (spread_ok)
  else fails[3]++;
  a_helper :
  assert property (&helper_ok)
  else fails[4]++;

  // Attempts of each property, for the summary of the run
  always @(posedge i_clk) begin
    for (int c = 0; c < NC; c++) begin
      hits[0] += 32'(run_r[c] >= run_t'(SPAN - 1));
      hits[1] += 32'(live_r && (loaded_r[c] == level_t'(SPAN) || loaded_r[c] == '0));
      hits[2] += 32'(live_r);
    end
    hits[3] += 32'(live_r && all_equal && loaded_r[0] != '0 && loaded_r[0] != level_t'(SPAN));
    hits[4] += 32'(run_r[0] == run_t'(SPAN));
  end
`endif

endmodule
