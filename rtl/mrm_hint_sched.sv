// =============================================================================
// mrm_hint_sched.sv : hint table, pre-activation and outcome log
// =============================================================================

module mrm_hint_sched
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  cfg_t                          i_cfg,
    input  time_t                         i_time,
    // Register file
    input  logic                          i_push,
    input  time_t                         i_push_ts,
    input  hint_tag_t                     i_push_tag,
    input  hint_load_t                    i_push_load,
    input  hint_dur_t                     i_push_dur,
    output logic                          o_push_done,
    output hint_push_e                    o_push_result,
    input  logic                          i_cancel,
    input  hint_tag_t                     i_cancel_tag,
    input  logic                          i_pop,
    output logic                          o_event_valid,
    output hint_event_t                   o_event,
    output logic [HINT_IDX_W:0]           o_live_count,
    output logic [EVLOG_IDX_W:0]          o_log_count,
    output logic                          o_empty,
    output logic [15:0]                   o_drops,
    input  logic                          i_drops_clr,
    // Phase manager, per rank
    input  logic [NPH-1:0][WAKE_LAT_W-1:0] i_rank_wake_lat,
    input  logic [NPH-1:0]                i_rank_on_full,
    input  logic [PH_CNT_W-1:0]           i_usable_count,
    output logic [NPH-1:0]                o_prearm,
    output logic [NPH-1:0]                o_hold
);

endmodule
