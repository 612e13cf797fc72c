// =============================================================================
// mrm_dpc_tlm.sv : telemetry capture, interval, holding and stale
// =============================================================================

module mrm_dpc_tlm
  import mrm_dpc_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_tlm_valid,
    input  volt_t            i_tlm_volt,
    input  curr_t            i_tlm_curr,
    input  interval_t        i_timeout,
    input  logic             i_peak_clr,
    input  logic             i_seq_busy,
    output logic             o_launch,
    output logic             o_launch_tlm,
    output volt_t            o_volt,
    output curr_t            o_curr,
    output interval_t        o_interval,
    output logic             o_stale,
    output logic             o_stale_set,
    output logic             o_overrun_set,
    output logic      [15:0] o_overruns,
    output volt_t            o_last_volt,
    output curr_t            o_last_curr,
    output interval_t        o_last_interval,
    output curr_t            o_peak_curr
);

endmodule
