// =============================================================================
// mrm_dpc_cap.sv : power cap update sequence and class split
// =============================================================================

module mrm_dpc_cap
  import mrm_dpc_pkg::*;
  import mrm_dpc_reg_pkg::*;
#(
    parameter int NC = NC_MAX
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  cap_cfg_t           i_cfg,
    input  logic               i_launch,
    input  logic               i_launch_tlm,
    input  volt_t              i_volt,
    input  curr_t              i_curr,
    input  interval_t          i_interval,
    input  logic               i_stale,
    output logic               o_busy,
    output level_t    [NC-1:0] o_cap_level,
    output logic      [  15:0] o_updates,
    output power_t             o_power,
    output power_t             o_avg_short,
    output power_t             o_avg_long,
    output energy_t            o_energy,
    output demand_t            o_cap_demand,
    output demand_t            o_pl1_demand,
    output demand_t            o_pl2_demand,
    output demand_t            o_icc_demand,
    output demand_t            o_dmax,
    output logic               o_pl1_set,
    output logic               o_pl2_set,
    output logic               o_icc_set
);

endmodule
