// =============================================================================
// mrm_dpwm.sv : master period, slot offsets and eight PWM channels
// =============================================================================

module mrm_dpwm
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  cfg_t                          i_cfg,
    // Compensator
    input  logic                          i_duty_valid,
    input  duty_t                         i_duty,
    input  loop_state_e                   i_loop_state,
    input  logic                          i_fast,
    input  logic                          i_ss_skip,
    // Phase manager
    input  logic [NPH-1:0]                i_switching,
    input  logic [NPH-1:0][PH_IDX_W-1:0]  i_slot,
    input  logic [PH_CNT_W-1:0]           i_n_switching,
    input  trim_t [NPH-1:0]               i_trim,
    // Protection and sense
    input  logic [NPH-1:0]                i_drive_ok,
    input  logic [NPH-1:0]                i_truncate,
    input  logic [NPH-1:0]                i_oc_hold,
    input  logic [NPH-1:0]                i_force_low,
    input  logic [NPH-1:0]                i_zc,
    // Outputs
    output pwm_e [NPH-1:0]                o_pwm,
    output logic [NPH-1:0]                o_period_start,
    output logic [NPH-1:0]                o_truncated,
    output logic                          o_wrap
);

endmodule
