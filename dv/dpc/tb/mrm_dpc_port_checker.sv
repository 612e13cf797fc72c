// =============================================================================
// mrm_dpc_port_checker.sv : throttle and bus rules at the DPC ports
// =============================================================================

module mrm_dpc_port_checker
  import mrm_axil_pkg::*;
  import mrm_dpc_pkg::*;
  import mrm_dpc_reg_pkg::*;
  import mrm_dpc_tb_pkg::*;
#(
    parameter int NC = NC_MAX
) (
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_axil_awvalid,
    input logic            o_axil_awready,
    input addr_t           i_axil_awaddr,
    input logic            i_axil_wvalid,
    input logic            o_axil_wready,
    input data_t           i_axil_wdata,
    input logic   [   3:0] i_axil_wstrb,
    input logic            o_axil_bvalid,
    input logic            i_axil_bready,
    input logic   [   1:0] o_axil_bresp,
    input logic            i_axil_arvalid,
    input logic            o_axil_arready,
    input logic            o_axil_rvalid,
    input logic            i_axil_rready,
    input data_t           o_axil_rdata,
    input logic   [   1:0] o_axil_rresp,
    input logic   [NC-1:0] o_issue_en,
    input level_t [NC-1:0] o_level,
    input logic            o_irq
);

  localparam int WINDOW = 256;

  // Rules are checked from the third cycle after the reset input rises, once
  // the synchronized reset has been released.
  logic [2:0] run_history;
  logic       running;

  // The outputs are judged from the second edge, after the first edge has
  // seen the reset input low
  bit         started = 0;

  always_ff @(posedge i_clk) run_history <= {run_history[1:0], i_rst_n};
  always_ff @(posedge i_clk) started <= 1;
  assign running = i_rst_n && (&run_history);

  // ---------------------------------------------------------------------------
  // Release settings seen on the bus
  // ---------------------------------------------------------------------------
  // A write is applied when its response rises, which is two edges after it
  // took effect, so the next fall of every cluster after a change is not
  // timed. The settings are tracked ahead of the level checks in the same
  // process, so that a fall and the response that explains it are seen in a
  // fixed order.
  addr_t             aw_queue          [$];
  data_t             w_data_queue      [$];
  logic        [3:0] w_strb_queue      [$];
  bit                bvalid_prev;
  bit                bready_prev;
  data_t             hold_word;
  data_t             release_word;
  int unsigned       hold_cfg;
  int unsigned       step_cfg;
  int unsigned       interval_cfg;
  int unsigned       step_prev;
  int unsigned       release_epoch = 0;

  function automatic void track_settings();
    addr_t addr;
    data_t data;
    data_t mask;
    if (!i_rst_n) begin
      aw_queue.delete();
      w_data_queue.delete();
      w_strb_queue.delete();
      bvalid_prev  = 0;
      bready_prev  = 0;
      hold_word    = data_t'(RST_HOLD);
      release_word = {RST_RELEASE_INT, 7'h0, RST_RELEASE_STEP};
      step_prev    = RST_RELEASE_STEP;
    end else begin
      if (o_axil_bvalid && (!bvalid_prev || bready_prev) && aw_queue.size() > 0 &&
          w_data_queue.size() > 0) begin
        addr = aw_queue.pop_front();
        data = w_data_queue.pop_front();
        mask = strobe_mask(w_strb_queue.pop_front());
        if (o_axil_bresp == RESP_OKAY) begin
          if ({addr[ADDR_W-1:2], 2'b00} == DA_HOLD) begin
            hold_word = merge(hold_word, data, mask);
            release_epoch++;
          end
          if ({addr[ADDR_W-1:2], 2'b00} == DA_RELEASE) begin
            step_prev    = step_cfg;
            release_word = merge(release_word, data, mask);
            release_epoch++;
          end
        end
      end
      if (i_axil_awvalid && o_axil_awready) aw_queue.push_back(i_axil_awaddr);
      if (i_axil_wvalid && o_axil_wready) begin
        w_data_queue.push_back(i_axil_wdata);
        w_strb_queue.push_back(i_axil_wstrb);
      end
      bvalid_prev = o_axil_bvalid;
      bready_prev = i_axil_bready;
    end
    hold_cfg     = hold_word[HOLD_W-1:0];
    step_cfg     = release_word[RELEASE_STEP_LO+:LEVEL_W];
    interval_cfg = release_word[RELEASE_INT_LO+:INTERVAL_CNT_W];
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cluster level history
  // ---------------------------------------------------------------------------
  // since_rise and since_fall count edges since the level last rose or fell.
  // A settings change voids the next interval check of every cluster, because
  // its running counter keeps the value it was loaded with, and allows the
  // larger of the old and new step for that fall.
  int unsigned              since_rise     [NC];
  int unsigned              since_fall     [NC];
  bit                       fall_seen      [NC];
  bit                       interval_void  [NC];
  bit                       step_loose     [NC];
  int unsigned              constant_cycles[NC];
  int unsigned              enabled_count  [NC];
  bit          [WINDOW-1:0] enable_history [NC];
  level_t                   level_prev     [NC];
  bit                       rate_ok        [NC];
  bit                       step_ok        [NC];
  bit                       window_ok      [NC];
  int unsigned              epoch_seen = 0;

  always @(posedge i_clk) begin
    bit changed;
    track_settings();
    changed    = release_epoch != epoch_seen;
    epoch_seen = release_epoch;
    for (int c = 0; c < NC; c++) begin
      rate_ok[c]   = 1;
      step_ok[c]   = 1;
      window_ok[c] = 1;
      if (!running) begin
        since_rise[c]      = 0;
        since_fall[c]      = 0;
        fall_seen[c]       = 0;
        interval_void[c]   = 1;
        step_loose[c]      = 1;
        constant_cycles[c] = 0;
        enabled_count[c]   = 0;
        enable_history[c]  = '0;
        level_prev[c]      = o_level[c];
      end else begin
        since_rise[c]++;
        since_fall[c]++;
        if (changed) begin
          interval_void[c] = 1;
          step_loose[c]    = 1;
        end

        if (o_level[c] > level_prev[c]) begin
          since_rise[c] = 0;
          fall_seen[c]  = 0;
        end else if (o_level[c] < level_prev[c]) begin
          step_ok[c] = (level_prev[c] - o_level[c]) <=
              ((step_loose[c] && step_prev > step_cfg) ? step_prev : step_cfg);
          if (!interval_void[c]) begin
            if (fall_seen[c]) rate_ok[c] = since_fall[c] >= interval_cfg;
            else rate_ok[c] = since_rise[c] >= hold_cfg + interval_cfg;
          end
          since_fall[c]    = 0;
          fall_seen[c]     = 1;
          interval_void[c] = 0;
          step_loose[c]    = 0;
        end

        // Enabled count over the last WINDOW cycles at a constant level
        enabled_count[c] += o_issue_en[c];
        enabled_count[c] -= enable_history[c][WINDOW-1];
        enable_history[c] = {enable_history[c][WINDOW-2:0], o_issue_en[c]};
        if (o_level[c] == level_prev[c]) constant_cycles[c]++;
        else constant_cycles[c] = 1;
        if (constant_cycles[c] >= WINDOW) window_ok[c] = enabled_count[c] == WINDOW - o_level[c];
        level_prev[c] = o_level[c];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Issue-enable pattern
  // ---------------------------------------------------------------------------
  // The pattern counter is 0 before edge r + 2 when the reset input is first
  // sampled high at edge r, and the enable loaded at an edge compares it with
  // the level loaded at the same edge.
  longint edge_index = 0;
  longint release_index = -1;
  bit     rst_prev = 0;
  bit     pattern_ok = 1;
  int     pattern_cluster;

  always @(posedge i_clk) begin
    pattern_t count;
    pattern_ok      = 1;
    pattern_cluster = -1;
    if (i_rst_n && !rst_prev) release_index = edge_index;
    if (!i_rst_n) release_index = -1;
    if (release_index >= 0 && edge_index >= release_index + 3) begin
      count = pattern_t'(edge_index - release_index - 3);
      for (int c = 0; c < NC; c++) begin
        if (o_issue_en[c] !== ((9'(bitrev8(count)) + 9'(c * (256 / NC))) % 256 >= o_level[c])) begin
          pattern_ok      = 0;
          pattern_cluster = c;
        end
      end
    end
    rst_prev = i_rst_n;
    edge_index++;
  end

  // Clusters enabled in a cycle in which every level is the same
  int   enabled_now;
  bit   levels_equal;
  logic spread_ok;

  always_comb begin
    enabled_now  = 0;
    levels_equal = 1;
    for (int c = 0; c < NC; c++) begin
      enabled_now += o_issue_en[c];
      if (o_level[c] != o_level[0]) levels_equal = 0;
    end
    spread_ok = !levels_equal ||
        ((256 * enabled_now - NC * (256 - int'(o_level[0]))) <= 256 &&
         (NC * (256 - int'(o_level[0])) - 256 * enabled_now) <= 256);
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar c = 0; c < NC; c++) begin : g_cluster
    a_level_range :
    assert property (@(posedge i_clk) running |-> o_level[c] <= LEVEL_MAX)
    else check(0, $sformatf("cluster %0d level %0d above 256", c, o_level[c]));

    a_level_256_blocks :
    assert property (@(posedge i_clk) running && o_level[c] == LEVEL_MAX |-> !o_issue_en[c])
    else check(0, $sformatf("cluster %0d enabled at level 256", c));

    a_level_0_enables :
    assert property (@(posedge i_clk) running && o_level[c] == 0 |-> o_issue_en[c])
    else check(0, $sformatf("cluster %0d blocked at level 0", c));

    a_release_step :
    assert property (@(posedge i_clk) running |-> step_ok[c])
    else check(0, $sformatf("cluster %0d fell by more than RELEASE.STEP", c));

    a_release_rate :
    assert property (@(posedge i_clk) running |-> rate_ok[c])
    else check(0, $sformatf("cluster %0d fell sooner than HOLD and RELEASE.INTERVAL allow", c));

    a_window_count :
    assert property (@(posedge i_clk) running |-> window_ok[c])
    else
      check(0, $sformatf(
            "cluster %0d: %0d enabled cycles of 256 at level %0d", c, enabled_count[c], o_level[c]
            ));
  end

  a_pattern :
  assert property (@(posedge i_clk) pattern_ok)
  else
    check(0, $sformatf("cluster %0d enable differs from the bit-reversed pattern", pattern_cluster
          ));

  a_equal_level_spread :
  assert property (@(posedge i_clk) running |-> spread_ok)
  else check(0, $sformatf("%0d clusters enabled at common level %0d", enabled_now, o_level[0]));

  // Fail-open from the first edge with the reset input low until the release,
  // and no transfer until the internal reset is released two cycles after the
  // reset input is first sampled high
  a_reset_fail_open :
  assert property (@(posedge i_clk)
      started && !(&run_history) |-> o_issue_en == '1 && o_level == '0 && !o_irq)
  else check(0, "outputs not fail-open in reset");

  a_reset_no_ready :
  assert property (@(posedge i_clk)
      !(i_rst_n && run_history[0] && run_history[1]) |->
      !o_axil_awready && !o_axil_wready && !o_axil_arready && !o_axil_bvalid && !o_axil_rvalid)
  else check(0, "bus ready or response in reset");

  a_bvalid_held :
  assert property (@(posedge i_clk)
      i_rst_n && o_axil_bvalid && !i_axil_bready |=>
      !i_rst_n || (o_axil_bvalid && $stable(
      o_axil_bresp
  )))
  else check(0, "bvalid or bresp changed before bready");

  a_rvalid_held :
  assert property (@(posedge i_clk)
      i_rst_n && o_axil_rvalid && !i_axil_rready |=>
      !i_rst_n || (o_axil_rvalid && $stable(
      o_axil_rdata
  ) && $stable(
      o_axil_rresp
  )))
  else check(0, "rvalid, rdata or rresp changed before rready");

  a_bresp_legal :
  assert property (@(posedge i_clk) i_rst_n && o_axil_bvalid |-> o_axil_bresp != 2'b01)
  else check(0, "EXOKAY on the write response");

  a_rresp_legal :
  assert property (@(posedge i_clk) i_rst_n && o_axil_rvalid |-> o_axil_rresp != 2'b01)
  else check(0, "EXOKAY on the read response");
`endif

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  c_all_stopped :
  cover property (@(posedge i_clk) running && o_level == {NC{level_t'(LEVEL_MAX)}});

  c_common_partial_level :
  cover property (@(posedge i_clk) running && levels_equal && o_level[0] != 0 &&
                  o_level[0] != LEVEL_MAX);

  c_release_fall :
  cover property (@(posedge i_clk) running && o_level[0] < level_prev[0]);

  c_full_window :
  cover property (@(posedge i_clk) running && constant_cycles[0] >= WINDOW && o_level[0] != 0);

  c_irq :
  cover property (@(posedge i_clk) running && o_irq);

  c_slverr :
  cover property (@(posedge i_clk) o_axil_bvalid && i_axil_bready && o_axil_bresp == RESP_SLVERR);

  c_decerr :
  cover property (@(posedge i_clk) o_axil_rvalid && i_axil_rready && o_axil_rresp == RESP_DECERR);

  c_reset_in_transfer :
  cover property (@(posedge i_clk) i_rst_n && (i_axil_awvalid || i_axil_arvalid) ##1 !i_rst_n);

  c_first_cycle_access :
  cover property (@(posedge i_clk) i_rst_n && $past(
      i_rst_n
  ) && $past(
      i_rst_n, 2
  ) && !$past(
      i_rst_n, 3
  ) && i_axil_arvalid && o_axil_arready);
`endif

  // ---------------------------------------------------------------------------
  // Responses only for accepted requests
  // ---------------------------------------------------------------------------
  int writes_open;
  int reads_open;
  int addr_open;
  int data_open;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_open   = 0;
      data_open   = 0;
      writes_open = 0;
      reads_open  = 0;
    end else begin
      if (i_axil_awvalid && o_axil_awready) addr_open++;
      if (i_axil_wvalid && o_axil_wready) data_open++;
      while (addr_open > 0 && data_open > 0) begin
        addr_open--;
        data_open--;
        writes_open++;
      end
      if (o_axil_bvalid && i_axil_bready) begin
        check(writes_open > 0, "write response without a write");
        writes_open--;
      end
      if (i_axil_arvalid && o_axil_arready) reads_open++;
      if (o_axil_rvalid && i_axil_rready) begin
        check(reads_open > 0, "read response without a read");
        reads_open--;
      end
    end
  end

endmodule
