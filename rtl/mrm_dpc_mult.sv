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

endmodule
