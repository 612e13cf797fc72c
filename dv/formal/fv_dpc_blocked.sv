// =============================================================================
// fv_dpc_blocked.sv : blocked-cycle count and snapshot read properties
// =============================================================================

module fv_dpc_blocked
  import mrm_axil_pkg::*;
  import mrm_dpc_pkg::*;
  import mrm_dpc_reg_pkg::*;
#(
    parameter int NC = 2
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input thr_cfg_t          i_cfg,
    input sev_t     [NC-1:0] i_cluster_sev,
    input level_t   [NC-1:0] i_cap_level,
    input logic              i_alert,
    input logic              i_wr_req,
    input addr_t             i_wr_addr,
    input data_t             i_wr_data,
    input logic     [   3:0] i_wr_strb,
    input logic              i_rd_req,
    input addr_t             i_rd_addr
);

  localparam int NS = 1;
  localparam int HALF_W = BLOCKED_W / 2;
  localparam addr_t BLOCKED_BASE = 12'h200;

  typedef logic [HALF_W-1:0] half_t;

  // ---------------------------------------------------------------------------
  // Throttle and register file, joined as in the top level
  // ---------------------------------------------------------------------------
  dpc_state_e          state;
  logic                alert_set;
  level_t     [NC-1:0] level;
  logic       [NC-1:0] issue_en;
  blocked_t   [NC-1:0] blocked;

  mrm_dpc_throttle #(
      .NC(NC)
  ) u_throttle (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_cluster_sev(i_cluster_sev),
      .i_cap_level  (i_cap_level),
      .i_alert      (i_alert),
      .o_state      (state),
      .o_alert_set  (alert_set),
      .o_level      (level),
      .o_issue_en   (issue_en),
      .o_blocked    (blocked)
  );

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
  ) u_regfile (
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
      .i_cause_set    ('0),
      .i_state        (state),
      .i_alert        (i_alert),
      .i_tlm_stale    (1'b0),
      .i_sns_stale    ('0),
      .i_min_code     ('0),
      .i_sns_events   ('0),
      .i_updates      ('0),
      .i_power        ('0),
      .i_avg_short    ('0),
      .i_avg_long     ('0),
      .i_peak_curr    ('0),
      .i_cap_demand   ('0),
      .i_pl1_demand   ('0),
      .i_pl2_demand   ('0),
      .i_icc_demand   ('0),
      .i_dmax         ('0),
      .i_overruns     ('0),
      .i_last_volt    ('0),
      .i_last_curr    ('0),
      .i_last_interval('0),
      .i_energy       ('0),
      .i_level        (level),
      .i_blocked      (blocked),
      .o_irq          (irq)
  );

  // ---------------------------------------------------------------------------
  // Reference count, two cycles behind the enables
  // ---------------------------------------------------------------------------
  logic     [NC-1:0] low_r;
  blocked_t [NC-1:0] count_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NC; c++) begin
      if (!i_rst_n) begin
        low_r[c]   <= 1'b0;
        count_r[c] <= '0;
      end else begin
        low_r[c]   <= !issue_en[c];
        count_r[c] <= count_r[c] + blocked_t'(low_r[c]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reads of each cluster
  // ---------------------------------------------------------------------------
  // The register file answers in the cycle after the request. A low read
  // records the count of its cycle, and a high read pairs with the last low
  // read that was answered before it.
  addr_t             rd_word;
  logic     [NC-1:0] lo_req;
  logic     [NC-1:0] hi_req;
  logic     [NC-1:0] lo_req_r;
  logic     [NC-1:0] hi_req_r;
  blocked_t [NC-1:0] lo_count_r;
  blocked_t [NC-1:0] pair_count_r;
  half_t    [NC-1:0] pair_low_r;
  logic     [NC-1:0] paired_r;
  logic              live_r;

  assign rd_word = i_rd_addr & ~addr_t'(3);

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      lo_req[c] = i_rd_req && (rd_word == BLOCKED_BASE + addr_t'(8 * c));
      hi_req[c] = i_rd_req && (rd_word == BLOCKED_BASE + addr_t'(8 * c + 4));
    end
  end

  always_ff @(posedge i_clk) begin
    live_r <= i_rst_n;
    for (int c = 0; c < NC; c++) begin
      if (lo_req[c]) begin
        lo_count_r[c] <= count_r[c];
      end
      if (!i_rst_n) begin
        lo_req_r[c] <= 1'b0;
        hi_req_r[c] <= 1'b0;
        paired_r[c] <= 1'b0;
      end else begin
        lo_req_r[c] <= lo_req[c];
        hi_req_r[c] <= hi_req[c];
        if (lo_req_r[c]) begin
          paired_r[c]     <= 1'b1;
          pair_count_r[c] <= lo_count_r[c];
          pair_low_r[c]   <= rd_data;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic  [NC-1:0] low_ok;
  logic  [NC-1:0] pair_ok;
  logic  [NC-1:0] count_ok;
  logic  [NC-1:0] helper_ok;
  half_t [NC-1:0] snapshot;

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      low_ok[c] = !lo_req_r[c] || (rd_data == lo_count_r[c][HALF_W-1:0]);
      pair_ok[c] = !hi_req_r[c] || (paired_r[c] ?
          ({rd_data, pair_low_r[c]} == pair_count_r[c]) : (rd_data == '0));
      count_ok[c] = blocked[c] == count_r[c];

      // The snapshot holds the high word of the last low read
      snapshot[c]  = lo_req_r[c] ? lo_count_r[c][BLOCKED_W-1:HALF_W] :
          paired_r[c] ? pair_count_r[c][BLOCKED_W-1:HALF_W] : '0;
      helper_ok[c] = (u_throttle.blocked_r[c] == low_r[c]) &&
          (u_throttle.lo_full_r[c] == (&u_throttle.blocked_lo_r[c])) &&
          (u_regfile.blocked_snap_r[c] == snapshot[c]) &&
          (blocked[c] == count_r[c]) &&
          (!paired_r[c] || (pair_low_r[c] == pair_count_r[c][HALF_W-1:0]));
    end
  end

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

  a_low :
  assert property (@(posedge i_clk) init_r || (&low_ok));
  a_pair :
  assert property (@(posedge i_clk) init_r || (&pair_ok));
  a_count :
  assert property (@(posedge i_clk) init_r || (&count_ok));
  // Controls leave the helper out, so that a property shows the fault
`ifndef FORMAL_NO_HELPER
  a_helper :
  assert property (@(posedge i_clk) init_r || (&helper_ok));
`endif
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  int unsigned fails[4];
  int unsigned hits [4];

  for (genvar c = 0; c < NC; c++) begin : g_cluster
    a_low :
    assert property (i_rst_n && lo_req[c] |=> rd_data == $past(count_r[c][HALF_W-1:0]))
    else fails[0]++;
    a_pair :
    assert property (hi_req_r[c] |-> pair_ok[c])
    else fails[1]++;
    a_count :
    assert property (blocked[c] == count_r[c])
    else fails[2]++;
    a_helper :
    assert property (helper_ok[c])
    else fails[3]++;
  end

  // Attempts of each property, for the summary of the run
  always @(posedge i_clk) begin
    for (int c = 0; c < NC; c++) begin
      hits[0] += 32'(lo_req_r[c] && lo_count_r[c][HALF_W-1:0] != '0);
      hits[1] += 32'(hi_req_r[c] && paired_r[c] && pair_count_r[c][BLOCKED_W-1:HALF_W] != '0);
      hits[2] += 32'(live_r && low_r[c]);
      hits[3] += 32'(live_r && u_throttle.lo_full_r[c]);
    end
  end
`endif

endmodule
