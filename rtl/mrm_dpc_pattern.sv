// =============================================================================
// mrm_dpc_pattern.sv : bit-reversed issue-enable patterns
// =============================================================================

module mrm_dpc_pattern
  import mrm_dpc_pkg::*;
#(
    parameter int NC = NC_MAX
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  level_t [NC-1:0] i_level_nxt,
    output logic   [NC-1:0] o_issue_en
);

  localparam int PATTERN_SPAN = 1 << PATTERN_W;
  localparam int CLUSTER_STEP = PATTERN_SPAN / NC;

  // ---------------------------------------------------------------------------
  // Shared counter
  // ---------------------------------------------------------------------------
  pattern_t count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Issue enables
  // ---------------------------------------------------------------------------
  pattern_t [NC-1:0] phase;
  logic     [NC-1:0] issue_en_r;

  // The per-cluster offset is a multiple of 256 / NC, so the add only reaches
  // the top bits of the reversed count
  always_comb begin
    for (int c = 0; c < NC; c++) begin
      phase[c] = bitrev8(count_r) + pattern_t'(c * CLUSTER_STEP);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_en_r <= '1;
    end else begin
      for (int c = 0; c < NC; c++) begin
        issue_en_r[c] <= level_t'(phase[c]) >= i_level_nxt[c];
      end
    end
  end

  assign o_issue_en = issue_en_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  localparam int RUN_W = PATTERN_W + 2;

  typedef logic [RUN_W-1:0] run_t;

  // A window of 256 enables at one level, kept per cluster as a shift
  // register with a running count of its ones
  level_t [NC-1:0]                   level_r;
  logic   [NC-1:0][PATTERN_SPAN-1:0] window_r;
  run_t   [NC-1:0]                   window_ones_r;
  run_t   [NC-1:0]                   steady_r;
  logic                              all_equal;
  int                                enabled_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r       <= '0;
      window_r      <= '1;
      window_ones_r <= {NC{run_t'(PATTERN_SPAN)}};
      steady_r      <= '0;
    end else begin
      for (int c = 0; c < NC; c++) begin
        level_r[c] <= i_level_nxt[c];
        window_r[c] <= {window_r[c][PATTERN_SPAN-2:0], issue_en_r[c]};
        window_ones_r[c] <= window_ones_r[c] + run_t'(issue_en_r[c]) -
            run_t'(window_r[c][PATTERN_SPAN-1]);
        if (i_level_nxt[c] != level_r[c]) begin
          steady_r[c] <= '0;
        end else if (steady_r[c] != run_t'(PATTERN_SPAN)) begin
          steady_r[c] <= steady_r[c] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    all_equal     = 1'b1;
    enabled_count = 0;
    for (int c = 0; c < NC; c++) begin
      all_equal     = all_equal && (level_r[c] == level_r[0]);
      enabled_count = enabled_count + int'(issue_en_r[c]);
    end
  end

  for (genvar c = 0; c < NC; c++) begin : g_cluster_checks
    a_full_level_blocks :
    assert property ((level_r[c] >= level_t'(LEVEL_MAX)) |-> !issue_en_r[c]);

    a_zero_level_enables :
    assert property ((level_r[c] == '0) |-> issue_en_r[c]);

    // Once steady_r has reached 256, the window holds the 256 cycles before
    // this one, all at the level of this cycle
    a_window_count :
    assert property ((steady_r[c] == run_t'(PATTERN_SPAN)) |->
        (int'(window_ones_r[c]) == PATTERN_SPAN - int'(level_r[c])));
  end

  a_spread :
  assert property (all_equal |->
      (enabled_count * PATTERN_SPAN - NC * (PATTERN_SPAN - int'(level_r[0])) <= PATTERN_SPAN) &&
      (NC * (PATTERN_SPAN - int'(level_r[0])) - enabled_count * PATTERN_SPAN <= PATTERN_SPAN));
`endif

endmodule
