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

  localparam interval_t INTERVAL_MAX = '1;
  localparam logic [15:0] OVERRUNS_MAX = '1;

  // ---------------------------------------------------------------------------
  // Cycles since the previous strobe
  // ---------------------------------------------------------------------------
  interval_t since_r;
  interval_t since_inc;

  assign since_inc = (since_r == INTERVAL_MAX) ? INTERVAL_MAX : since_r + INTERVAL_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_r <= '0;
    end else if (i_tlm_valid) begin
      since_r <= '0;
    end else begin
      since_r <= since_inc;
    end
  end

  // ---------------------------------------------------------------------------
  // Telemetry stale
  // ---------------------------------------------------------------------------
  logic stale;
  logic stale_prev_r;

  // Compared every cycle, so a timeout written below the count acts at once
  assign stale = (i_timeout != '0) && (since_r >= i_timeout);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_prev_r <= 1'b0;
    end else begin
      stale_prev_r <= stale;
    end
  end

  // ---------------------------------------------------------------------------
  // Port registers
  // ---------------------------------------------------------------------------
  logic      strobe_r;
  volt_t     volt_r;
  curr_t     curr_r;
  interval_t interval_r;
  curr_t     peak_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      strobe_r   <= 1'b0;
      volt_r     <= '0;
      curr_r     <= '0;
      interval_r <= '0;
    end else begin
      strobe_r <= i_tlm_valid;
      if (i_tlm_valid) begin
        volt_r     <= i_tlm_volt;
        curr_r     <= i_tlm_curr;
        interval_r <= since_inc;
      end
    end
  end

  // A strobe in the cycle of a clear is taken after the clear
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      peak_r <= '0;
    end else if (i_tlm_valid && (i_peak_clr || (i_tlm_curr > peak_r))) begin
      peak_r <= i_tlm_curr;
    end else if (i_peak_clr) begin
      peak_r <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Launch and holding register
  // ---------------------------------------------------------------------------
  logic             held_r;
  volt_t            held_volt_r;
  curr_t            held_curr_r;
  interval_t        held_interval_r;
  logic             to_hold;
  logic             overrun;
  logic      [15:0] overruns_r;

  assign o_launch_tlm = !i_seq_busy && (held_r || strobe_r);
  assign o_launch = !i_seq_busy && (held_r || strobe_r || stale);

  // A strobe that replaces the held one at its launch is no overrun
  assign to_hold = strobe_r && (i_seq_busy || held_r);
  assign overrun = strobe_r && i_seq_busy && held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
    end else if (to_hold) begin
      held_r <= 1'b1;
    end else if (o_launch_tlm) begin
      held_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (to_hold) begin
      held_volt_r     <= volt_r;
      held_curr_r     <= curr_r;
      held_interval_r <= interval_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overruns_r <= '0;
    end else if (overrun && (overruns_r != OVERRUNS_MAX)) begin
      overruns_r <= overruns_r + 16'd1;
    end
  end

  assign o_volt          = held_r ? held_volt_r : volt_r;
  assign o_curr          = held_r ? held_curr_r : curr_r;
  assign o_interval      = held_r ? held_interval_r : interval_r;

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_stale         = stale;
  assign o_stale_set     = stale && !stale_prev_r;
  assign o_overrun_set   = overrun;
  assign o_overruns      = overruns_r;
  assign o_last_volt     = volt_r;
  assign o_last_curr     = curr_r;
  assign o_last_interval = interval_r;
  assign o_peak_curr     = peak_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [15:0] overruns_prev_r;

  always_ff @(posedge i_clk) begin
    overruns_prev_r <= overruns_r;
  end

  a_launch_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_launch |-> !i_seq_busy);
  a_launch_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_launch_tlm |-> o_launch);
  a_strobe_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) strobe_r && !o_launch_tlm |=> held_r);
  a_held_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_r && !i_seq_busy |-> o_launch_tlm && (o_volt == held_volt_r));
  a_overrun_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      overrun && (overruns_r != OVERRUNS_MAX) |=> (overruns_r == overruns_prev_r + 16'd1));
  a_stale_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tlm_valid |=> !stale);
`endif

endmodule
