// =============================================================================
// mrm_dpc_top.sv : droop-response and power-capping controller
// =============================================================================

module mrm_dpc_top
  import mrm_axil_pkg::*;
  import mrm_dpc_pkg::*;
  import mrm_dpc_reg_pkg::*;
#(
    parameter int NS = NS_MAX,
    parameter int NC = NC_MAX
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    // AXI4-Lite
    input  logic            i_axil_awvalid,
    output logic            o_axil_awready,
    input  addr_t           i_axil_awaddr,
    input  logic   [   2:0] i_axil_awprot,
    input  logic            i_axil_wvalid,
    output logic            o_axil_wready,
    input  data_t           i_axil_wdata,
    input  logic   [   3:0] i_axil_wstrb,
    output logic            o_axil_bvalid,
    input  logic            i_axil_bready,
    output logic   [   1:0] o_axil_bresp,
    input  logic            i_axil_arvalid,
    output logic            o_axil_arready,
    input  addr_t           i_axil_araddr,
    input  logic   [   2:0] i_axil_arprot,
    output logic            o_axil_rvalid,
    input  logic            i_axil_rready,
    output data_t           o_axil_rdata,
    output logic   [   1:0] o_axil_rresp,
    // Droop sensors
    input  logic   [NS-1:0] i_sns_valid,
    input  code_t  [NS-1:0] i_sns_code,
    // Telemetry
    input  logic            i_tlm_valid,
    input  volt_t           i_tlm_volt,
    input  curr_t           i_tlm_curr,
    // Alert, asynchronous
    input  logic            i_alert,
    // Throttle
    output logic   [NC-1:0] o_issue_en,
    output level_t [NC-1:0] o_level,
    output logic            o_irq
);

  // ---------------------------------------------------------------------------
  // Reset and alert synchronizers
  // ---------------------------------------------------------------------------
  logic rst_n;
  logic alert_sync;

  mrm_rst_sync u_rst_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_n)
  );

  mrm_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_alert_sync (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_async(i_alert),
      .o_sync (alert_sync)
  );

  // ---------------------------------------------------------------------------
  // Bus slave
  // ---------------------------------------------------------------------------
  logic        wr_req;
  addr_t       wr_addr;
  data_t       wr_data;
  logic  [3:0] wr_strb;
  logic        wr_done;
  logic  [1:0] wr_resp;
  logic        rd_req;
  addr_t       rd_addr;
  logic        rd_done;
  data_t       rd_data;
  logic  [1:0] rd_resp;

  mrm_axil_slave u_axil_slave (
      .i_clk    (i_clk),
      .i_rst_n  (rst_n),
      .i_awvalid(i_axil_awvalid),
      .o_awready(o_axil_awready),
      .i_awaddr (i_axil_awaddr),
      .i_awprot (i_axil_awprot),
      .i_wvalid (i_axil_wvalid),
      .o_wready (o_axil_wready),
      .i_wdata  (i_axil_wdata),
      .i_wstrb  (i_axil_wstrb),
      .o_bvalid (o_axil_bvalid),
      .i_bready (i_axil_bready),
      .o_bresp  (o_axil_bresp),
      .i_arvalid(i_axil_arvalid),
      .o_arready(o_axil_arready),
      .i_araddr (i_axil_araddr),
      .i_arprot (i_axil_arprot),
      .o_rvalid (o_axil_rvalid),
      .i_rready (i_axil_rready),
      .o_rdata  (o_axil_rdata),
      .o_rresp  (o_axil_rresp),
      .o_wr_req (wr_req),
      .o_wr_addr(wr_addr),
      .o_wr_data(wr_data),
      .o_wr_strb(wr_strb),
      .i_wr_done(wr_done),
      .i_wr_resp(wr_resp),
      .o_rd_req (rd_req),
      .o_rd_addr(rd_addr),
      .i_rd_done(rd_done),
      .i_rd_data(rd_data),
      .i_rd_resp(rd_resp)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  droop_cfg_t                       droop_cfg;
  cap_cfg_t                         cap_cfg;
  thr_cfg_t                         thr_cfg;
  logic       [NS-1:0]              sns_stat_clr;
  logic                             peak_clr;

  // Droop path
  sev_t       [NC-1:0]              cluster_sev;
  logic       [NS-1:0]              sns_stale;
  logic       [NS-1:0]              sns_stale_set;
  logic                             sev3_set;
  corr_t      [NS-1:0]              min_code;
  logic       [NS-1:0][EVENT_W-1:0] sns_events;

  // Telemetry and cap path
  logic                             launch;
  logic                             launch_tlm;
  volt_t                            seq_volt;
  curr_t                            seq_curr;
  interval_t                        seq_interval;
  logic                             seq_busy;
  logic                             tlm_stale;
  logic                             tlm_stale_set;
  logic                             overrun_set;
  logic       [  15:0]              overruns;
  volt_t                            last_volt;
  curr_t                            last_curr;
  interval_t                        last_interval;
  curr_t                            peak_curr;
  level_t     [NC-1:0]              cap_level;
  logic       [  15:0]              updates;
  power_t                           power;
  power_t                           avg_short;
  power_t                           avg_long;
  energy_t                          energy;
  demand_t                          cap_demand;
  demand_t                          pl1_demand;
  demand_t                          pl2_demand;
  demand_t                          icc_demand;
  demand_t                          dmax;
  logic                             pl1_set;
  logic                             pl2_set;
  logic                             icc_set;

  // Throttle
  dpc_state_e                       state;
  logic                             alert_set;
  level_t     [NC-1:0]              level;
  blocked_t   [NC-1:0]              blocked;

  cause_t                           cause_set;

  always_comb begin
    cause_set                      = '0;
    cause_set[CAUSE_SNS_STALE+:NS] = sns_stale_set;
    cause_set[CAUSE_SEV3]          = sev3_set;
    cause_set[CAUSE_TLM_STALE]     = tlm_stale_set;
    cause_set[CAUSE_OVERRUN]       = overrun_set;
    cause_set[CAUSE_PL1]           = pl1_set;
    cause_set[CAUSE_PL2]           = pl2_set;
    cause_set[CAUSE_ICC]           = icc_set;
    cause_set[CAUSE_ALERT]         = alert_set;
  end

  mrm_dpc_regfile #(
      .NS(NS),
      .NC(NC)
  ) u_regfile (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_wr_req       (wr_req),
      .i_wr_addr      (wr_addr),
      .i_wr_data      (wr_data),
      .i_wr_strb      (wr_strb),
      .o_wr_done      (wr_done),
      .o_wr_resp      (wr_resp),
      .i_rd_req       (rd_req),
      .i_rd_addr      (rd_addr),
      .o_rd_done      (rd_done),
      .o_rd_data      (rd_data),
      .o_rd_resp      (rd_resp),
      .o_droop_cfg    (droop_cfg),
      .o_cap_cfg      (cap_cfg),
      .o_thr_cfg      (thr_cfg),
      .o_sns_stat_clr (sns_stat_clr),
      .o_peak_clr     (peak_clr),
      .i_cause_set    (cause_set),
      .i_state        (state),
      .i_alert        (alert_sync),
      .i_tlm_stale    (tlm_stale),
      .i_sns_stale    (sns_stale),
      .i_min_code     (min_code),
      .i_sns_events   (sns_events),
      .i_updates      (updates),
      .i_power        (power),
      .i_avg_short    (avg_short),
      .i_avg_long     (avg_long),
      .i_peak_curr    (peak_curr),
      .i_cap_demand   (cap_demand),
      .i_pl1_demand   (pl1_demand),
      .i_pl2_demand   (pl2_demand),
      .i_icc_demand   (icc_demand),
      .i_dmax         (dmax),
      .i_overruns     (overruns),
      .i_last_volt    (last_volt),
      .i_last_curr    (last_curr),
      .i_last_interval(last_interval),
      .i_energy       (energy),
      .i_level        (level),
      .i_blocked      (blocked),
      .o_irq          (o_irq)
  );

  // ---------------------------------------------------------------------------
  // Droop detector
  // ---------------------------------------------------------------------------
  mrm_dpc_droop #(
      .NS(NS),
      .NC(NC)
  ) u_droop (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_cfg        (droop_cfg),
      .i_sns_valid  (i_sns_valid),
      .i_sns_code   (i_sns_code),
      .i_stat_clr   (sns_stat_clr),
      .o_cluster_sev(cluster_sev),
      .o_stale      (sns_stale),
      .o_stale_set  (sns_stale_set),
      .o_sev3_set   (sev3_set),
      .o_min_code   (min_code),
      .o_events     (sns_events)
  );

  // ---------------------------------------------------------------------------
  // Telemetry capture and power cap
  // ---------------------------------------------------------------------------
  mrm_dpc_tlm u_tlm (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_tlm_valid    (i_tlm_valid),
      .i_tlm_volt     (i_tlm_volt),
      .i_tlm_curr     (i_tlm_curr),
      .i_timeout      (cap_cfg.tlm_timeout),
      .i_peak_clr     (peak_clr),
      .i_seq_busy     (seq_busy),
      .o_launch       (launch),
      .o_launch_tlm   (launch_tlm),
      .o_volt         (seq_volt),
      .o_curr         (seq_curr),
      .o_interval     (seq_interval),
      .o_stale        (tlm_stale),
      .o_stale_set    (tlm_stale_set),
      .o_overrun_set  (overrun_set),
      .o_overruns     (overruns),
      .o_last_volt    (last_volt),
      .o_last_curr    (last_curr),
      .o_last_interval(last_interval),
      .o_peak_curr    (peak_curr)
  );

  mrm_dpc_cap #(
      .NC(NC)
  ) u_cap (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_cfg       (cap_cfg),
      .i_launch    (launch),
      .i_launch_tlm(launch_tlm),
      .i_volt      (seq_volt),
      .i_curr      (seq_curr),
      .i_interval  (seq_interval),
      .i_stale     (tlm_stale),
      .o_busy      (seq_busy),
      .o_cap_level (cap_level),
      .o_updates   (updates),
      .o_power     (power),
      .o_avg_short (avg_short),
      .o_avg_long  (avg_long),
      .o_energy    (energy),
      .o_cap_demand(cap_demand),
      .o_pl1_demand(pl1_demand),
      .o_pl2_demand(pl2_demand),
      .o_icc_demand(icc_demand),
      .o_dmax      (dmax),
      .o_pl1_set   (pl1_set),
      .o_pl2_set   (pl2_set),
      .o_icc_set   (icc_set)
  );

  // ---------------------------------------------------------------------------
  // Throttle
  // ---------------------------------------------------------------------------
  mrm_dpc_throttle #(
      .NC(NC)
  ) u_throttle (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_cfg        (thr_cfg),
      .i_cluster_sev(cluster_sev),
      .i_cap_level  (cap_level),
      .i_alert      (alert_sync),
      .o_state      (state),
      .o_alert_set  (alert_set),
      .o_level      (level),
      .o_issue_en   (o_issue_en),
      .o_blocked    (blocked)
  );

  assign o_level = level;

endmodule
