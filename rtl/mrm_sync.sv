// =============================================================================
// mrm_sync.sv : two-flop synchronizer wrapper
// =============================================================================

module mrm_sync #(
    parameter int WIDTH  = 1,
    parameter int STAGES = 2
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_async,
    output logic [WIDTH-1:0] o_sync
);

  logic [STAGES-1:0][WIDTH-1:0] stage_r;

  // Only the path from the asynchronous port into the first stage is cut in
  // the constraints. The paths between stages are timed at the full period,
  // and no placement rule keeps the stages together.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[STAGES-2:0], i_async};
    end
  end

  assign o_sync = stage_r[STAGES-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 2)
    else $error("mrm_sync needs at least two stages");
  end
`endif

endmodule
