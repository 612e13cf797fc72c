// =============================================================================
// mrm_rst_sync.sv : reset deassertion synchronizer
// =============================================================================

module mrm_rst_sync (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_rst_n
);

  logic [1:0] hold_r;

  // Release waits two clocks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 2'b00;
    end else begin
      hold_r <= {hold_r[0], 1'b1};
    end
  end

  // Assertion is passed through at once so that the units reset on the first
  // edge at which the pin is low
  assign o_rst_n = hold_r[1] & i_rst_n;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_rst_follows : assert property (@(posedge i_clk) !i_rst_n |-> !o_rst_n);
`endif

endmodule
