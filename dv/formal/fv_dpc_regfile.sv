// =============================================================================
// fv_dpc_regfile.sv : refused writes and threshold order properties
// =============================================================================

module fv_dpc_regfile
  import mrm_axil_pkg::*;
  import mrm_dpc_pkg::*;
  import mrm_dpc_reg_pkg::*;
#(
    parameter int NS = NS_MAX,
    parameter int NC = NC_MAX
) (
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic                             i_wr_req,
    input addr_t                            i_wr_addr,
    input data_t                            i_wr_data,
    input logic       [   3:0]              i_wr_strb,
    input logic                             i_rd_req,
    input addr_t                            i_rd_addr,
    input cause_t                           i_cause_set,
    input dpc_state_e                       i_state,
    input logic                             i_alert,
    input logic                             i_tlm_stale,
    input logic       [NS-1:0]              i_sns_stale,
    input corr_t      [NS-1:0]              i_min_code,
    input logic       [NS-1:0][EVENT_W-1:0] i_sns_events,
    input energy_t                          i_energy,
    input level_t     [NC-1:0]              i_level,
    input blocked_t   [NC-1:0]              i_blocked
);

  localparam addr_t THRESH_ADDR = 12'h018;
  localparam int TH1_LO = 0;
  localparam int TH2_LO = 8;
  localparam int TH3_LO = 16;

  logic                wr_done;
  logic       [   1:0] wr_resp;
  logic                rd_done;
  data_t               rd_data;
  logic       [   1:0] rd_resp;
  droop_cfg_t          droop_cfg;
  cap_cfg_t            cap_cfg;
  thr_cfg_t            thr_cfg;
  logic       [NS-1:0] sns_stat_clr;
  logic                peak_clr;
  logic                irq;

  mrm_dpc_regfile #(
      .NS(NS),
      .NC(NC)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr_req       (i_wr_req),
      .i_wr_addr      (i_wr_addr),
      .i_wr_data      (i_wr_data),
      .i_wr_strb      (i_wr_strb),
      .o_wr_done      (wr_done),
      .o_wr_resp      (wr_resp),
      .i_rd_req       (i_rd_req),
      .i_rd_addr      (i_rd_addr),
      .o_rd_done      (rd_done),
      .o_rd_data      (rd_data),
      .o_rd_resp      (rd_resp),
      .o_droop_cfg    (droop_cfg),
      .o_cap_cfg      (cap_cfg),
      .o_thr_cfg      (thr_cfg),
      .o_sns_stat_clr (sns_stat_clr),
      .o_peak_clr     (peak_clr),
      .i_cause_set    (i_cause_set),
      .i_state        (i_state),
      .i_alert        (i_alert),
      .i_tlm_stale    (i_tlm_stale),
      .i_sns_stale    (i_sns_stale),
      .i_min_code     (i_min_code),
      .i_sns_events   (i_sns_events),
      .i_updates      (16'd0),
      .i_power        ('0),
      .i_avg_short    ('0),
      .i_avg_long     ('0),
      .i_peak_curr    ('0),
      .i_cap_demand   ('0),
      .i_pl1_demand   ('0),
      .i_pl2_demand   ('0),
      .i_icc_demand   ('0),
      .i_dmax         ('0),
      .i_overruns     (16'd0),
      .i_last_volt    ('0),
      .i_last_curr    ('0),
      .i_last_interval('0),
      .i_energy       (i_energy),
      .i_level        (i_level),
      .i_blocked      (i_blocked),
      .o_irq          (irq)
  );

  // ---------------------------------------------------------------------------
  // State of the cycle before, and the THRESH rule
  // ---------------------------------------------------------------------------
  // A write is answered in the cycle after its request, so the state of the
  // request cycle is compared with the state in the cycle of the answer.
  droop_cfg_t droop_cfg_q;
  cap_cfg_t   cap_cfg_q;
  thr_cfg_t   thr_cfg_q;
  cause_t     irq_en_q;
  cause_t     cause_q;
  cause_t     cause_set_q;
  logic       peak_clr_q;
  logic       live_r;
  logic       thresh_wr_r;
  logic       thresh_order_r;
  data_t      thresh_new_r;
  data_t      thresh_old;
  data_t      thresh_new;
  data_t      strobe_bits;

  assign thresh_old = data_t'({droop_cfg.th3, droop_cfg.th2, droop_cfg.th1});

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      strobe_bits[8*b+:8] = {8{i_wr_strb[b]}};
    end
  end

  assign thresh_new = (thresh_old & ~strobe_bits) | (i_wr_data & strobe_bits);

  always_ff @(posedge i_clk) begin
    live_r <= i_rst_n;
    droop_cfg_q <= droop_cfg;
    cap_cfg_q <= cap_cfg;
    thr_cfg_q <= thr_cfg;
    irq_en_q <= u_dut.irq_en_r;
    cause_q <= u_dut.cause_r;
    cause_set_q <= i_cause_set;
    peak_clr_q <= peak_clr;
    thresh_wr_r <= i_rst_n && i_wr_req && ((i_wr_addr & ~addr_t'(3)) == THRESH_ADDR);
    thresh_new_r <= thresh_new;
    thresh_order_r <= (thresh_new[TH1_LO+:8] >= thresh_new[TH2_LO+:8]) &&
        (thresh_new[TH2_LO+:8] >= thresh_new[TH3_LO+:8]);
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic refused;
  logic keep_ok;
  logic order_ok;
  logic thresh_ok;

  assign refused = live_r && wr_done && (wr_resp != RESP_OKAY);
  assign keep_ok  = !refused || ((droop_cfg == droop_cfg_q) && (cap_cfg == cap_cfg_q) &&
      (thr_cfg == thr_cfg_q) && (u_dut.irq_en_r == irq_en_q) &&
      (u_dut.cause_r == (cause_q | cause_set_q)) && !peak_clr_q);
  assign order_ok = (droop_cfg.th1 >= droop_cfg.th2) && (droop_cfg.th2 >= droop_cfg.th3);
  assign thresh_ok = !thresh_wr_r || (thresh_order_r ?
      (wr_resp == RESP_OKAY && thresh_old[23:0] == thresh_new_r[23:0]) :
      (wr_resp == RESP_SLVERR));

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  a_keep :
  assert property (@(posedge i_clk) init_r || keep_ok);
  a_order :
  assert property (@(posedge i_clk) init_r || order_ok);
  a_thresh :
  assert property (@(posedge i_clk) init_r || thresh_ok);
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  int unsigned fails[3];
  int unsigned hits [3];

  a_keep :
  assert property (i_rst_n && i_wr_req ##1 wr_resp != RESP_OKAY |-> droop_cfg == $past(
      droop_cfg
  ) && cap_cfg == $past(
      cap_cfg
  ) && thr_cfg == $past(
      thr_cfg
  ) && u_dut.irq_en_r == $past(
      u_dut.irq_en_r
  ) && u_dut.cause_r == ($past(
      u_dut.cause_r
  ) | $past(
      i_cause_set
  )) && !$past(
      peak_clr
  ))
  else fails[0]++;
  a_order :
  assert property (droop_cfg.th1 >= droop_cfg.th2 && droop_cfg.th2 >= droop_cfg.th3)
  else fails[1]++;
  a_thresh :
  assert property (thresh_ok)
  else fails[2]++;

  // Attempts of each property, for the summary of the run
  always @(posedge i_clk) begin
    hits[0] += 32'(refused);
    hits[1] += 32'(live_r && droop_cfg.th1 > droop_cfg.th3);
    hits[2] += 32'(thresh_wr_r && !thresh_order_r);
  end
`endif

endmodule
