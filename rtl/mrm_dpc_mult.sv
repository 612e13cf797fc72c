// =============================================================================
// mrm_dpc_mult.sv : shared two-stage signed multiplier
// =============================================================================

module mrm_dpc_mult
  import mrm_dpc_pkg::*;
(
    input  logic   i_clk,
    input  logic   i_rst_n,
    input  logic   i_valid,
    input  mul_a_t i_a,
    input  mul_b_t i_b,
    output logic   o_valid,
    output mul_p_t o_p
);

  // ---------------------------------------------------------------------------
  // Operand stage
  // ---------------------------------------------------------------------------
  logic   valid_a_r;
  mul_a_t a_r;
  mul_b_t b_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_a_r <= 1'b0;
    end else begin
      valid_a_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      a_r <= i_a;
      b_r <= i_b;
    end
  end

  // ---------------------------------------------------------------------------
  // Product stage
  // ---------------------------------------------------------------------------
  logic   valid_p_r;
  mul_p_t p_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_p_r <= 1'b0;
    end else begin
      valid_p_r <= valid_a_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_a_r) begin
      p_r <= mul_p_t'(a_r) * mul_p_t'(b_r);
    end
  end

  assign o_valid = valid_p_r;
  assign o_p     = p_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##2 o_valid);
  a_no_extra :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(i_valid, 2));
`endif

endmodule
