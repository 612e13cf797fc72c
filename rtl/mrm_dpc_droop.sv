// =============================================================================
// mrm_dpc_droop.sv : droop sensor thresholds, severity and stale detection
// =============================================================================

module mrm_dpc_droop
  import mrm_dpc_pkg::*;
  import mrm_dpc_reg_pkg::*;
#(
    parameter int NS = NS_MAX,
    parameter int NC = NC_MAX
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  droop_cfg_t                       i_cfg,
    input  logic       [NS-1:0]              i_sns_valid,
    input  code_t      [NS-1:0]              i_sns_code,
    input  logic       [NS-1:0]              i_stat_clr,
    output sev_t       [NC-1:0]              o_cluster_sev,
    output logic       [NS-1:0]              o_stale,
    output logic       [NS-1:0]              o_stale_set,
    output logic                             o_sev3_set,
    output corr_t      [NS-1:0]              o_min_code,
    output logic       [NS-1:0][EVENT_W-1:0] o_events
);

  localparam sev_t SEV_3 = sev_t'(3);

  typedef logic [STALE_W-1:0] stale_count_t;
  typedef logic [EVENT_W-1:0] event_t;

  // ---------------------------------------------------------------------------
  // Port registers
  // ---------------------------------------------------------------------------
  logic  [NS-1:0] valid_r;
  code_t [NS-1:0] code_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      code_r  <= '0;
    end else begin
      valid_r <= i_sns_valid;
      code_r  <= i_sns_code;
    end
  end

  // ---------------------------------------------------------------------------
  // Corrected thresholds
  // ---------------------------------------------------------------------------
  corr_t [NS-1:0] thc1_r;
  corr_t [NS-1:0] thc2_r;
  corr_t [NS-1:0] thc3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      thc1_r <= '0;
      thc2_r <= '0;
      thc3_r <= '0;
    end else begin
      for (int s = 0; s < NS; s++) begin
        thc1_r[s] <= corr_t'(i_cfg.th1) - corr_t'(i_cfg.offset[s]);
        thc2_r[s] <= corr_t'(i_cfg.th2) - corr_t'(i_cfg.offset[s]);
        thc3_r[s] <= corr_t'(i_cfg.th3) - corr_t'(i_cfg.offset[s]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sample severity
  // ---------------------------------------------------------------------------
  logic  [NS-1:0] enabled;
  corr_t [NS-1:0] code_ext;
  sev_t  [NS-1:0] sample_sev;

  always_comb begin
    for (int s = 0; s < NS; s++) begin
      enabled[s]  = i_cfg.droop_en && i_cfg.sns_en[s];
      code_ext[s] = corr_t'(code_r[s]);
      if (code_ext[s] <= thc3_r[s]) begin
        sample_sev[s] = sev_t'(3);
      end else if (code_ext[s] <= thc2_r[s]) begin
        sample_sev[s] = sev_t'(2);
      end else if (code_ext[s] <= thc1_r[s]) begin
        sample_sev[s] = sev_t'(1);
      end else begin
        sample_sev[s] = sev_t'(0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stale detection
  // ---------------------------------------------------------------------------
  stale_count_t [NS-1:0] stale_count_r;
  logic         [NS-1:0] stale;
  logic         [NS-1:0] stale_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_count_r <= '0;
      stale_prev_r  <= '0;
    end else begin
      for (int s = 0; s < NS; s++) begin
        if (!enabled[s] || valid_r[s]) begin
          stale_count_r[s] <= '0;
        end else if (stale_count_r[s] != '1) begin
          stale_count_r[s] <= stale_count_r[s] + 1'b1;
        end
      end
      stale_prev_r <= stale;
    end
  end

  always_comb begin
    for (int s = 0; s < NS; s++) begin
      stale[s] = enabled[s] && (i_cfg.stale_timeout != '0) &&
          (stale_count_r[s] >= i_cfg.stale_timeout);
    end
  end

  assign o_stale     = stale;
  assign o_stale_set = stale & ~stale_prev_r;

  // ---------------------------------------------------------------------------
  // Present severity
  // ---------------------------------------------------------------------------
  sev_t [NS-1:0] sev_hold_r;
  sev_t [NS-1:0] sensor_sev;

  always_comb begin
    for (int s = 0; s < NS; s++) begin
      if (!enabled[s]) begin
        sensor_sev[s] = '0;
      end else if (valid_r[s]) begin
        sensor_sev[s] = sample_sev[s];
      end else if (stale[s]) begin
        sensor_sev[s] = i_cfg.stale_sev;
      end else begin
        sensor_sev[s] = sev_hold_r[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sev_hold_r <= '0;
    end else begin
      for (int s = 0; s < NS; s++) begin
        if (!enabled[s]) begin
          sev_hold_r[s] <= '0;
        end else if (valid_r[s]) begin
          sev_hold_r[s] <= sample_sev[s];
        end
      end
    end
  end

  logic [NS-1:0] sev3_seen;

  always_comb begin
    for (int s = 0; s < NS; s++) begin
      sev3_seen[s] = enabled[s] && valid_r[s] && (sample_sev[s] == SEV_3);
    end
  end

  assign o_sev3_set = |sev3_seen;

  // ---------------------------------------------------------------------------
  // Cluster severity
  // ---------------------------------------------------------------------------
  sev_t [NC-1:0] cluster_sev_r;
  sev_t [NC-1:0] cluster_sev;

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      cluster_sev[c] = '0;
      for (int s = 0; s < NS; s++) begin
        if (i_cfg.sns_mask[c][s] && (sensor_sev[s] > cluster_sev[c])) begin
          cluster_sev[c] = sensor_sev[s];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cluster_sev_r <= '0;
    end else begin
      cluster_sev_r <= cluster_sev;
    end
  end

  assign o_cluster_sev = cluster_sev_r;

  // ---------------------------------------------------------------------------
  // Lowest code and event counts
  // ---------------------------------------------------------------------------
  corr_t  [NS-1:0] min_code_r;
  corr_t  [NS-1:0] min_code_nxt;
  event_t [NS-1:0] events_r;
  event_t [NS-1:0] events_nxt;
  corr_t  [NS-1:0] corr_code;
  logic   [NS-1:0] event_seen;

  // The read clear acts first, so a sample in the cycle of the clear is the
  // first one counted after it
  always_comb begin
    for (int s = 0; s < NS; s++) begin
      corr_code[s]    = code_ext[s] + corr_t'(i_cfg.offset[s]);
      event_seen[s]   = enabled[s] && valid_r[s] && sample_sev[s][1] && !sev_hold_r[s][1];
      min_code_nxt[s] = i_stat_clr[s] ? CORR_NONE : min_code_r[s];
      events_nxt[s]   = i_stat_clr[s] ? '0 : events_r[s];

      if (enabled[s] && valid_r[s] && (corr_code[s] < min_code_nxt[s])) begin
        min_code_nxt[s] = corr_code[s];
      end
      if (event_seen[s] && (events_nxt[s] != '1)) begin
        events_nxt[s] = events_nxt[s] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      min_code_r <= {NS{CORR_NONE}};
      events_r   <= '0;
    end else begin
      min_code_r <= min_code_nxt;
      events_r   <= events_nxt;
    end
  end

  assign o_min_code = min_code_r;
  assign o_events   = events_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  logic thresh_ordered;

  assign thresh_ordered = (i_cfg.th1 >= i_cfg.th2) && (i_cfg.th2 >= i_cfg.th3);

  for (genvar s = 0; s < NS; s++) begin : g_sensor_checks
    a_disabled_quiet :
    assert property (!enabled[s] |-> (sensor_sev[s] == '0) && !stale[s]);

    a_stale_ends :
    assert property (enabled[s] && valid_r[s] |=> !stale[s]);

    a_hold_follows :
    assert property (enabled[s] && valid_r[s] |=> sev_hold_r[s] == $past(sample_sev[s]));

    a_thresholds_ordered :
    assert property (thresh_ordered |=> (thc1_r[s] >= thc2_r[s]) && (thc2_r[s] >= thc3_r[s]));

    a_min_code :
    assert property (enabled[s] && valid_r[s] |=> min_code_r[s] <= $past(corr_code[s]));

    a_min_code_clear :
    assert property (i_stat_clr[s] && !(enabled[s] && valid_r[s]) |=> min_code_r[s] == CORR_NONE);
  end

  for (genvar c = 0; c < NC; c++) begin : g_cluster_checks
    a_empty_mask :
    assert property (i_cfg.sns_mask[c][NS-1:0] == '0 |=> cluster_sev_r[c] == '0);

    for (genvar s = 0; s < NS; s++) begin : g_member
      a_member_covered :
      assert property (i_cfg.sns_mask[c][s] |=> cluster_sev_r[c] >= $past(sensor_sev[s]));
    end
  end
`endif

endmodule
