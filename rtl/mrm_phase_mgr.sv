// =============================================================================
// mrm_phase_mgr.sv : phase manager, ranks, ramps, estimate and balance
// =============================================================================

module mrm_phase_mgr
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  cfg_t                           i_cfg,
    // Protection and power stages
    input  logic [NPH-1:0]                 i_usable,
    input  logic [NPH-1:0]                 i_ready_sync,
    input  logic                           i_rail_run,
    input  logic [NPH-1:0]                 i_force_low,
    input  logic [NPH-1:0]                 i_truncated,
    // Compensator
    input  loop_state_e                    i_loop_state,
    input  logic                           i_fast,
    // Sense and divider
    input  logic                           i_itot_valid,
    input  itot_t                          i_itot,
    input  ical_t [NPH-1:0]                i_avg,
    input  logic                           i_share_valid,
    input  share_t                         i_share,
    // DPWM
    input  logic [NPH-1:0]                 i_period_start,
    // Hint scheduler, per rank
    input  logic [NPH-1:0]                 i_prearm,
    input  logic [NPH-1:0]                 i_hold,
    // Phase enables and switching set
    output logic [NPH-1:0]                 o_phase_en,
    output logic [NPH-1:0]                 o_switching,
    output logic [NPH-1:0][PH_IDX_W-1:0]   o_slot,
    output logic [PH_CNT_W-1:0]            o_n_switching,
    output logic [PH_CNT_W-1:0]            o_n_target,
    output trim_t [NPH-1:0]                o_trim,
    output logic [N8_W-1:0]                o_n8,
    output logic                           o_phases_ready,
    // Compensator bank
    output bank_t                          o_bank,
    output logic                           o_bank_change,
    // Hint scheduler, per rank
    output logic [NPH-1:0][WAKE_LAT_W-1:0] o_rank_wake_lat,
    output logic [NPH-1:0]                 o_rank_on_full,
    output logic [PH_CNT_W-1:0]            o_usable_count,
    // Events to protection
    output logic [NPH-1:0]                 o_evt_wake_timeout,
    output logic [NPH-1:0]                 o_evt_ready_stuck,
    output logic [NPH-1:0]                 o_evt_ready_lost,
    // Telemetry
    output logic [NPH-1:0][2:0]            o_phase_state,
    output logic [NPH-1:0][WEIGHT_W-1:0]   o_weight,
    output logic [NPH-1:0][WAKE_LAT_W-1:0] o_wake_lat,
    output itot_t                          o_est
);

endmodule
