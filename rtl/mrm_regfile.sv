// =============================================================================
// mrm_regfile.sv : register map, interrupt and hint register front end
// =============================================================================

module mrm_regfile
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Access requests
    input  logic                       i_wr_req,
    input  addr_t                      i_wr_addr,
    input  data_t                      i_wr_data,
    input  logic [3:0]                 i_wr_strb,
    output logic                       o_wr_done,
    output logic [1:0]                 o_wr_resp,
    input  logic                       i_rd_req,
    input  addr_t                      i_rd_addr,
    output logic                       o_rd_done,
    output data_t                      o_rd_data,
    output logic [1:0]                 o_rd_resp,
    // Configuration and telemetry
    output cfg_t                       o_cfg,
    input  stat_t                      i_stat,
    output logic                       o_coef_commit,
    output bank_t                      o_coef_commit_bank,
    output logic                       o_drop_clr,
    // Causes
    input  rail_cause_t                i_rail_cause,
    input  phase_cause_t [NPH-1:0]     i_phase_cause,
    input  logic                       i_rail_trip,
    output rail_cause_t                o_rail_cause_clr,
    output phase_cause_t [NPH-1:0]     o_phase_cause_clr,
    // Time base
    input  time_t                      i_time,
    output logic                       o_time_load,
    output time_t                      o_time_load_value,
    // Hint scheduler
    output logic                       o_hint_push,
    output time_t                      o_hint_ts,
    output hint_tag_t                  o_hint_tag,
    output hint_load_t                 o_hint_load,
    output hint_dur_t                  o_hint_dur,
    input  logic                       i_hint_push_done,
    input  hint_push_e                 i_hint_push_result,
    output logic                       o_hint_cancel,
    output hint_tag_t                  o_hint_cancel_tag,
    output logic                       o_hint_pop,
    input  logic                       i_hint_event_valid,
    input  hint_event_t                i_hint_event,
    input  logic [HINT_IDX_W:0]        i_hint_live_count,
    input  logic [EVLOG_IDX_W:0]       i_hint_log_count,
    input  logic                       i_hint_empty,
    input  logic [15:0]                i_hint_drops,
    output logic                       o_hint_drops_clr,
    // Interrupt
    output logic                       o_irq
);

endmodule
