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

endmodule
