// =============================================================================
// mrm_sense_volt.sv : output-error path and Vin filter
// =============================================================================

module mrm_sense_volt
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
(
    input  logic   i_clk,
    input  logic   i_rst_n,
    input  cfg_t   i_cfg,
    input  logic   i_verr_valid,
    input  verr_t  i_verr_data,
    input  logic   i_vin_valid,
    input  vin_t   i_vin_data,
    output logic   o_err_valid,
    output verr_t  o_err_raw,
    output verrf_t o_err_filt,
    output logic   o_vinf_valid,
    output vinf_t  o_vinf
);

endmodule
