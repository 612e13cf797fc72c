// =============================================================================
// mrm_protect.sv : overcurrent, voltage limits, stage faults and causes
// =============================================================================

module mrm_protect
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  cfg_t                     i_cfg,
    // Raw IMON for overcurrent
    input  logic [NPH-1:0]           i_imon_valid,
    input  imon_t [NPH-1:0]          i_imon_data,
    // Voltages
    input  logic                     i_err_valid,
    input  verr_t                    i_err_raw,
    input  logic                     i_vinf_valid,
    input  vinf_t                    i_vinf,
    // Power stages and phase manager
    input  logic [NPH-1:0]           i_ready_sync,
    input  logic [NPH-1:0]           i_fault_sync,
    input  logic [NPH-1:0]           i_phase_en,
    input  loop_state_e              i_loop_state,
    input  logic [NPH-1:0]           i_period_start,
    input  logic [NPH-1:0]           i_truncated,
    input  logic [NPH-1:0]           i_evt_wake_timeout,
    input  logic [NPH-1:0]           i_evt_ready_stuck,
    input  logic [NPH-1:0]           i_evt_ready_lost,
    // Register file
    input  rail_cause_t              i_rail_cause_clr,
    input  phase_cause_t [NPH-1:0]   i_phase_cause_clr,
    output rail_cause_t              o_rail_cause,
    output phase_cause_t [NPH-1:0]   o_phase_cause,
    output logic                     o_rail_trip,
    // Responses
    output logic [NPH-1:0]           o_truncate,
    output logic [NPH-1:0]           o_oc_hold,
    output logic [NPH-1:0]           o_drive_ok,
    output logic [NPH-1:0]           o_force_low,
    output logic [NPH-1:0]           o_usable,
    output logic                     o_rail_run,
    output logic                     o_vin_uv
);

endmodule
