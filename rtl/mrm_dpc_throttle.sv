// =============================================================================
// mrm_dpc_throttle.sv : throttle target, attack, hold and release
// =============================================================================

module mrm_dpc_throttle
  import mrm_dpc_pkg::*;
  import mrm_dpc_reg_pkg::*;
#(
    parameter int NC = NC_MAX
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  thr_cfg_t            i_cfg,
    input  sev_t       [NC-1:0] i_cluster_sev,
    input  level_t     [NC-1:0] i_cap_level,
    input  logic                i_alert,
    output dpc_state_e          o_state,
    output logic                o_alert_set,
    output level_t     [NC-1:0] o_level,
    output logic       [NC-1:0] o_issue_en,
    output blocked_t   [NC-1:0] o_blocked
);

endmodule
