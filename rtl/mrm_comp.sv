// =============================================================================
// mrm_comp.sv : voltage-loop compensator with feedforward and soft start
// =============================================================================

module mrm_comp
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  cfg_t          i_cfg,
    // Sense
    input  logic          i_err_valid,
    input  verr_t         i_err_raw,
    input  verrf_t        i_err_filt,
    input  logic          i_itot_valid,
    input  itot_t         i_itot,
    // Divider
    input  logic          i_ff_valid,
    input  ff_t           i_ff,
    input  logic          i_ff_stale,
    // Rail and phases
    input  logic          i_rail_run,
    input  logic          i_phases_ready,
    // Bank select and coefficient commit
    input  bank_t         i_bank,
    input  logic          i_bank_change,
    input  logic          i_coef_commit,
    input  bank_t         i_coef_commit_bank,
    input  logic          i_drop_clr,
    // DPWM and others
    output logic          o_duty_valid,
    output duty_t         o_duty,
    output loop_state_e   o_loop_state,
    output logic          o_fast,
    output logic          o_ss_skip,
    // Observed by the testbench and telemetry
    output logic          o_e_valid,
    output err_t          o_e,
    output droop_t        o_droop,
    output ufix_t         o_u,
    output ufix_t         o_integ,
    output logic [15:0]   o_drop_count,
    output logic          o_coef_pending
);

endmodule
