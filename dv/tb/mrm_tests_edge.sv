// =============================================================================
// mrm_tests_edge.sv : register writes at exact loop and DPWM timings
// =============================================================================

module mrm_tests_edge
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
  import mrm_dpi_pkg::*;
  import mrm_tb_pkg::*;
(
    input logic i_clk
);

  localparam real CYCLES_PER_US = 360.0;
  localparam int SAMPLE_SPAN = 36;
  localparam int PERIOD_SAMPLE_LEAD = 32;

  function automatic longint now();
    return tb.u_lib.cycle_r;
  endfunction

  // ---------------------------------------------------------------------------
  // Sample, rail and duty edges
  // ---------------------------------------------------------------------------
  longint accept_cycle = -1;
  longint duty_cycle = -1;
  longint rise_cycle = -1;
  longint rise_accept = -1;
  bit     rise_pending = 0;
  logic   rail_run_r = 1'b0;

  always @(posedge i_clk) begin
    if (tb.u_dut.err_valid) accept_cycle = now();
    if (tb.u_dut.duty_valid) duty_cycle = now();
    if (tb.u_dut.rail_run && !rail_run_r) begin
      rise_cycle   = now();
      rise_accept  = accept_cycle;
      rise_pending = accept_cycle >= 0 && duty_cycle < accept_cycle;
    end
    rail_run_r = tb.u_dut.rail_run;
  end

  task automatic wait_vin_seen();
    data_t data;
    int polls;
    polls = 0;
    do begin
      tb.u_lib.rd(A_STATUS, data);
      if (data[4]) tb.u_lib.wait_cycles(100);
      polls++;
    end while (data[4] && polls < 100);
    check(!data[4], "STATUS VIN_UV still set before RAIL_EN");
  endtask

  // ---------------------------------------------------------------------------
  // rail_sample: RAIL_EN written at every offset from an accepted sample
  // ---------------------------------------------------------------------------
  // Each offset of the write against the sample grid is taken once. The
  // update of the sample before the rise is then in flight when the loop
  // enters WAIT for every offset shorter than the sample-to-duty latency.
  task automatic rail_sample();
    data_t  data;
    bit     ok;
    longint sample;
    int     in_flight;
    int     checked_before;

    tb.u_lib.set_defaults();
    tb.u_lib.n_phase = 2;
    tb.u_lib.configure();
    wait_vin_seen();
    in_flight = 0;
    tb.u_axi.zero_delay = 1;
    for (int offset = 0; offset < SAMPLE_SPAN; offset++) begin
      @(posedge i_clk iff tb.u_dut.err_valid);
      sample = now();
      tb.u_lib.wait_cycles(offset);
      tb.u_lib.wr(A_CTRL, tb.u_lib.ctrl_word(1));
      while (!tb.u_dut.rail_run && now() < sample + 200) @(posedge i_clk);
      check(tb.u_dut.rail_run, $sformatf("offset %0d: rail not running after RAIL_EN", offset));
      checked_before = tb.u_dut.u_checker.updates_checked;
      tb.u_lib.wait_cycles(2 * SAMPLE_SPAN);
      if (rise_pending) in_flight++;
      tb.u_lib.rd(A_STATUS, data);
      check(loop_state_e'(data[1:0]) == LOOP_WAIT, $sformatf(
            "offset %0d: loop state %0d after RAIL_EN, expected WAIT", offset, data[1:0]));
      check(tb.u_dut.u_checker.updates_checked > checked_before, $sformatf(
            "offset %0d: no update compared after the rise", offset));
      note($sformatf(
           "offset %0d: sample at %0d, rail runs at %0d, %0d cycles after the sample %0d%s",
           offset,
           sample,
           rise_cycle,
           rise_cycle - rise_accept,
           rise_accept,
           rise_pending ? ", its update in flight" : ""
           ));
      tb.u_lib.wr(A_CTRL, tb.u_lib.ctrl_word(0));
      tb.u_lib.wait_cycles(3 * SAMPLE_SPAN);
    end
    tb.u_axi.zero_delay = 0;
    $display("rail_sample: %0d rises, %0d with the update of the last sample in flight",
             SAMPLE_SPAN, in_flight);
    check(in_flight >= 8, $sformatf("only %0d rises met an update in flight", in_flight));

    // A normal start after the sweep
    tb.u_lib.rail_up(600.0, ok);
    tb.u_lib.wait_us(20.0);
    tb.u_lib.check_no_fault("end of rail_sample");
  endtask

  // ---------------------------------------------------------------------------
  // period_edge: PERIOD writes at every count around the sampling point
  // ---------------------------------------------------------------------------
  // The write is placed so that the new value is first in the register at
  // master count P + shift, shift from -40 to -1. The register is sampled at
  // count P - 32, so a value that arrives at that count is still taken at the
  // next wrap and a later one a master period after it. The spacing of the two
  // wraps after the write shows which period took it.
  longint wrap_q[$];

  always @(posedge i_clk) begin
    if (tb.u_dut.wrap) begin
      wrap_q.push_back(now());
      if (wrap_q.size() > 6) void'(wrap_q.pop_front());
    end
  end

  task automatic period_edge();
    bit     ok;
    int     others         [3] = '{400, 900, 620};
    int     first;
    int     old_period;
    int     new_period;
    int     latency;
    int     seen_count;
    int     late_exp;
    int     first_len;
    int     second_len;
    int     target;
    int     count_now;
    longint write_start;
    longint visible;
    int     same_wrap;
    int     next_wrap;
    int     offsets_before;

    tb.u_lib.set_defaults();
    tb.u_lib.n_phase = 8;
    tb.u_lib.configure();
    tb.u_lib.rail_up(600.0, ok);
    if (!ok) return;
    tb.u_lib.set_load(100.0, 5.0, 1);
    tb.u_lib.wait_us(50.0);

    // Write-to-register latency with no bus delay
    tb.u_axi.zero_delay = 1;
    @(posedge i_clk iff tb.u_dut.wrap);
    write_start = now();
    tb.u_lib.wr(A_PERIOD, 32'd360);
    latency = 0;
    same_wrap = 0;
    next_wrap = 0;
    offsets_before = tb.u_dut.u_checker.u_dpwm_check.offsets_checked;

    for (int pair = 0; pair < 3; pair++)
    for (int shift = -40; shift <= -1; shift++) begin
      for (int k = 0; k < 2; k++) begin
        old_period = int'(tb.u_dut.cfg.period);
        new_period = (old_period == 360) ? others[pair] : 360;
        tb.u_lib.wait_cycles(3 * 900);

        // Wait until the write lands at the chosen count
        @(posedge i_clk iff tb.u_dut.wrap);
        target = old_period + shift - latency;
        while (int'(tb.u_dut.u_dpwm.master_cnt_r) != target) @(posedge i_clk);
        write_start = now();
        fork
          tb.u_lib.wr(A_PERIOD, data_t'(new_period));
          begin
            while (int'(tb.u_dut.cfg.period) != new_period) @(posedge i_clk);
            visible   = now();
            count_now = int'(tb.u_dut.u_dpwm.master_cnt_r);
          end
        join
        if (latency == 0) latency = int'(visible - write_start);
        seen_count = count_now;

        // Two wraps after the write give the two following master periods
        first = -1;
        while (first < 0 || wrap_q.size() < first + 3) begin
          @(posedge i_clk);
          first = -1;
          foreach (wrap_q[m]) if (first < 0 && wrap_q[m] > visible) first = m;
        end
        first_len  = int'(wrap_q[first+1] - wrap_q[first]);
        second_len = int'(wrap_q[first+2] - wrap_q[first+1]);
        late_exp   = seen_count > old_period - PERIOD_SAMPLE_LEAD;
        if (first_len == new_period) same_wrap++;
        else next_wrap++;
        check(first_len == (late_exp ? old_period : new_period) && second_len == new_period,
              $sformatf(
              "PERIOD %0d to %0d visible at count %0d: periods %0d then %0d, expected %0d then %0d",
              old_period,
              new_period,
              seen_count,
              first_len,
              second_len,
              late_exp ? old_period : new_period,
              new_period
              ));
      end
    end
    tb.u_axi.zero_delay = 0;
    $display("period_edge: %0d writes taken at the next wrap, %0d one master period later",
             same_wrap, next_wrap);
    check(same_wrap >= 2 && next_wrap >= 2, "the sweep did not reach both sides of the sample");
    check(tb.u_dut.u_checker.u_dpwm_check.offsets_checked > offsets_before,
          "no period start checked during the sweep");
    tb.u_lib.check_no_fault("end of period_edge");
  endtask

endmodule
