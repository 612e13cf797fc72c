// =============================================================================
// mrm_dpc_droop.sv : droop sensor thresholds, severity and stale detection
// =============================================================================

module mrm_dpc_droop
  import mrm_dpc_pkg::*;
  import mrm_dpc_reg_pkg::*;
#(
    parameter int NS = NS_MAX,
    parameter int NC = NC_MAX
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  droop_cfg_t                       i_cfg,
    input  logic       [NS-1:0]              i_sns_valid,
    input  code_t      [NS-1:0]              i_sns_code,
    input  logic       [NS-1:0]              i_stat_clr,
    output sev_t       [NC-1:0]              o_cluster_sev,
    output logic       [NS-1:0]              o_stale,
    output logic       [NS-1:0]              o_stale_set,
    output logic                             o_sev3_set,
    output corr_t      [NS-1:0]              o_min_code,
    output logic       [NS-1:0][EVENT_W-1:0] o_events
);

endmodule
