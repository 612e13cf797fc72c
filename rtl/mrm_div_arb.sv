// =============================================================================
// mrm_div_arb.sv : divider clients, feedforward and sharing quotient
// =============================================================================

module mrm_div_arb
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  cfg_t          i_cfg,
    input  logic          i_vinf_valid,
    input  vinf_t         i_vinf,
    input  logic          i_vin_uv,
    input  logic          i_itot_valid,
    input  itot_t         i_itot,
    input  logic [N8_W-1:0] i_n8,
    output logic          o_ff_valid,
    output ff_t           o_ff,
    output logic          o_ff_stale,
    output logic          o_share_valid,
    output share_t        o_share
);

endmodule
