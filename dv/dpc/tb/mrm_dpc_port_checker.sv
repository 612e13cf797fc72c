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

  always_ff @(posedge i_clk) run_history <= {run_history[1:0], i_rst_n};
  assign running = i_rst_n && (&run_history);

  // ---------------------------------------------------------------------------
  // Release settings seen on the bus
  // ---------------------------------------------------------------------------
  addr_t       aw_addr_r;
  bit          aw_held;
  data_t       w_data_r;
  bit          w_held;
  int unsigned hold_cfg;
  int unsigned step_cfg;
  int unsigned interval_cfg;
  int unsigned step_prev;
  bit          release_changed;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held         <= 0;
      w_held          <= 0;
      hold_cfg        <= RST_HOLD;
      step_cfg        <= RST_RELEASE_STEP;
      step_prev       <= RST_RELEASE_STEP;
      interval_cfg    <= RST_RELEASE_INT;
      release_changed <= 0;
    end else begin
      if (i_axil_awvalid && o_axil_awready) begin
        aw_addr_r <= i_axil_awaddr;
        aw_held   <= 1;
      end
      if (i_axil_wvalid && o_axil_wready) begin
        w_data_r <= i_axil_wdata;
        w_held   <= 1;
      end
      if (o_axil_bvalid && i_axil_bready) begin
        aw_held <= 0;
        w_held  <= 0;
        if (o_axil_bresp == RESP_OKAY && aw_held && w_held) begin
          if (aw_addr_r == DA_HOLD) begin
            hold_cfg        <= w_data_r[HOLD_W-1:0];
            release_changed <= 1;
          end
          if (aw_addr_r == DA_RELEASE) begin
            step_prev       <= step_cfg;
            step_cfg        <= w_data_r[RELEASE_STEP_LO+:LEVEL_W];
            interval_cfg    <= w_data_r[RELEASE_INT_LO+:INTERVAL_CNT_W];
            release_changed <= 1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Per-cluster level history
  // ---------------------------------------------------------------------------
  // last_rise and last_fall count edges since the level last rose or fell,
  // and a settings write voids the next interval check because the running
  // counter keeps the interval it was loaded with.
  int unsigned       since_rise     [NC];
  int unsigned       since_fall     [NC];
  bit                fall_seen      [NC];
  bit                interval_void  [NC];
  int unsigned       constant_cycles[NC];
  int unsigned       enabled_count  [NC];
  bit          [WINDOW-1:0] enable_history[NC];
  level_t            level_prev     [NC];
  bit                rate_ok        [NC];
  bit                step_ok        [NC];
  bit                window_ok      [NC];
  bit                window_full    [NC];

  always @(posedge i_clk) begin
    for (int c = 0; c < NC; c++) begin
      rate_ok[c]     = 1;
      step_ok[c]     = 1;
      window_ok[c]   = 1;
      window_full[c] = 0;
      if (!running) begin
        since_rise[c]      = 0;
        since_fall[c]      = 0;
        fall_seen[c]       = 0;
        interval_void[c]   = 1;
        constant_cycles[c] = 0;
        enabled_count[c]   = 0;
        enable_history[c]  = '0;
        level_prev[c]      = o_level[c];
      end else begin
        since_rise[c]++;
        since_fall[c]++;
        if (release_changed) interval_void[c] = 1;

        if (o_level[c] > level_prev[c]) begin
          since_rise[c]    = 0;
          fall_seen[c]     = 0;
          interval_void[c] = release_changed;
        end else if (o_level[c] < level_prev[c]) begin
          step_ok[c] = (level_prev[c] - o_level[c]) <=
              ((step_cfg > step_prev) ? step_cfg : step_prev);
          if (!interval_void[c]) begin
            if (fall_seen[c]) rate_ok[c] = since_fall[c] >= interval_cfg;
            else rate_ok[c] = since_rise[c] >= hold_cfg + interval_cfg;
          end
          since_fall[c]    = 0;
          fall_seen[c]     = 1;
          interval_void[c] = 0;
        end

        // Enabled count over the last WINDOW cycles at a constant level
        enabled_count[c] += o_issue_en[c];
        enabled_count[c] -= enable_history[c][WINDOW-1];
        enable_history[c] = {enable_history[c][WINDOW-2:0], o_issue_en[c]};
        if (o_level[c] == level_prev[c]) constant_cycles[c]++;
        else constant_cycles[c] = 1;
        if (constant_cycles[c] >= WINDOW) begin
          window_full[c] = 1;
          window_ok[c]   = enabled_count[c] == WINDOW - o_level[c];
        end
        level_prev[c] = o_level[c];
      end
    end
    if (running) release_changed <= 0;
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
    assert property (@(posedge i_clk) disable iff (!running) o_level[c] <= LEVEL_MAX)
    else check(0, $sformatf("cluster %0d level %0d above 256", c, o_level[c]));

    a_level_256_blocks :
    assert property (@(posedge i_clk) disable iff (!running)
        o_level[c] == LEVEL_MAX |-> !o_issue_en[c])
    else check(0, $sformatf("cluster %0d enabled at level 256", c));

    a_level_0_enables :
    assert property (@(posedge i_clk) disable iff (!running)
        o_level[c] == 0 |-> o_issue_en[c])
    else check(0, $sformatf("cluster %0d blocked at level 0", c));

    a_release_step :
    assert property (@(posedge i_clk) disable iff (!running) step_ok[c])
    else check(0, $sformatf("cluster %0d fell by more than RELEASE.STEP", c));

    a_release_rate :
    assert property (@(posedge i_clk) disable iff (!running) rate_ok[c])
    else check(0, $sformatf("cluster %0d fell sooner than HOLD and RELEASE.INTERVAL allow", c));

    a_window_count :
    assert property (@(posedge i_clk) disable iff (!running) window_ok[c])
    else check(0, $sformatf("cluster %0d: %0d enabled cycles of 256 at level %0d",
                            c, enabled_count[c], o_level[c]));
  end

  a_equal_level_spread :
  assert property (@(posedge i_clk) disable iff (!running) spread_ok)
  else check(0, $sformatf("%0d clusters enabled at common level %0d", enabled_now, o_level[0]));

  // Fail-open from the first edge with the reset input low
  a_reset_fail_open :
  assert property (@(posedge i_clk) $past(!i_rst_n) |->
      o_issue_en == '1 && o_level == '0 && !o_irq)
  else check(0, "outputs not fail-open in reset");

  a_reset_no_ready :
  assert property (@(posedge i_clk) $past(!i_rst_n) |->
      !o_axil_awready && !o_axil_wready && !o_axil_arready && !o_axil_bvalid && !o_axil_rvalid)
  else check(0, "bus ready or response in reset");

  a_bvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid && $stable(o_axil_bresp))
  else check(0, "bvalid or bresp changed before bready");

  a_rvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_rvalid && !i_axil_rready |=>
      o_axil_rvalid && $stable(o_axil_rdata) && $stable(o_axil_rresp))
  else check(0, "rvalid, rdata or rresp changed before rready");

  a_bresp_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_bvalid |-> o_axil_bresp != 2'b01)
  else check(0, "EXOKAY on the write response");

  a_rresp_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_rvalid |-> o_axil_rresp != 2'b01)
  else check(0, "EXOKAY on the read response");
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
