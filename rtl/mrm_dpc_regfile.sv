// =============================================================================
// mrm_dpc_regfile.sv : DPC register file, causes and interrupt
// =============================================================================

module mrm_dpc_regfile
  import mrm_axil_pkg::*;
  import mrm_dpc_pkg::*;
  import mrm_dpc_reg_pkg::*;
#(
    parameter int NS = NS_MAX,
    parameter int NC = NC_MAX
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_wr_req,
    input  addr_t                            i_wr_addr,
    input  data_t                            i_wr_data,
    input  logic       [   3:0]              i_wr_strb,
    output logic                             o_wr_done,
    output logic       [   1:0]              o_wr_resp,
    input  logic                             i_rd_req,
    input  addr_t                            i_rd_addr,
    output logic                             o_rd_done,
    output data_t                            o_rd_data,
    output logic       [   1:0]              o_rd_resp,
    output droop_cfg_t                       o_droop_cfg,
    output cap_cfg_t                         o_cap_cfg,
    output thr_cfg_t                         o_thr_cfg,
    output logic       [NS-1:0]              o_sns_stat_clr,
    output logic                             o_peak_clr,
    input  cause_t                           i_cause_set,
    input  dpc_state_e                       i_state,
    input  logic                             i_alert,
    input  logic                             i_tlm_stale,
    input  logic       [NS-1:0]              i_sns_stale,
    input  corr_t      [NS-1:0]              i_min_code,
    input  logic       [NS-1:0][EVENT_W-1:0] i_sns_events,
    input  logic       [  15:0]              i_updates,
    input  power_t                           i_power,
    input  power_t                           i_avg_short,
    input  power_t                           i_avg_long,
    input  curr_t                            i_peak_curr,
    input  demand_t                          i_cap_demand,
    input  demand_t                          i_pl1_demand,
    input  demand_t                          i_pl2_demand,
    input  demand_t                          i_icc_demand,
    input  demand_t                          i_dmax,
    input  logic       [  15:0]              i_overruns,
    input  volt_t                            i_last_volt,
    input  curr_t                            i_last_curr,
    input  interval_t                        i_last_interval,
    input  energy_t                          i_energy,
    input  level_t     [NC-1:0]              i_level,
    input  blocked_t   [NC-1:0]              i_blocked,
    output logic                             o_irq
);

endmodule
