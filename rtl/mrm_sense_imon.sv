// =============================================================================
// mrm_sense_imon.sv : IMON calibration, averages and total current
// =============================================================================

module mrm_sense_imon
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  cfg_t                          i_cfg,
    input  logic [NPH-1:0]                i_imon_valid,
    input  imon_t [NPH-1:0]               i_imon_data,
    input  logic [NPH-1:0]                i_switching,
    input  logic                          i_wrap,
    // Calibrated sample stream, one phase per cycle
    output logic                          o_cal_valid,
    output logic [PH_IDX_W-1:0]           o_cal_phase,
    output ical_t                         o_cal_data,
    // Per phase
    output ical_t [NPH-1:0]               o_avg,
    output iraw_avg_t [NPH-1:0]           o_raw_avg,
    output logic [NPH-1:0]                o_zc,
    // Total over the switching set, once per master period
    output logic                          o_itot_valid,
    output itot_t                         o_itot
);

endmodule
