// =============================================================================
// mrm_tests_hint_rules.sv : hint ties, live leads, log reserve, mode entry
// =============================================================================

module mrm_tests_hint_rules
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
  import mrm_dpi_pkg::*;
  import mrm_tb_pkg::*;
(
    input logic i_clk
);

  localparam real CYCLES_PER_US = 360.0;
  localparam int QUARTER_AMPS = 4;
  localparam int STICKY_NO_LOG = 20;
  localparam int LOG_SLACK = 8;
  localparam int PREARM_SLACK = 64;

  function automatic longint tdiff(input time_t a, input time_t b);
    time_t d;
    d = a - b;
    return longint'($signed(d));
  endfunction

  function automatic time_t tnow();
    return tb.u_dut.time_now;
  endfunction

  function automatic longint now();
    return tb.u_lib.cycle_r;
  endfunction

  // ---------------------------------------------------------------------------
  // Target count changes
  // ---------------------------------------------------------------------------
  longint change_q[$];
  int count_q[$];
  int count_r = 0;

  always @(posedge i_clk) begin
    if (int'(tb.u_dut.n_target) != count_r) begin
      change_q.push_back(now());
      count_q.push_back(int'(tb.u_dut.n_target));
    end
    count_r = int'(tb.u_dut.n_target);
  end

  // Log count in every cycle, for the tie and lead rules
  int logged_max = 0;
  bit logged_watch = 0;

  always @(posedge i_clk) begin
    if (logged_watch && int'(tb.u_dut.hint_log_count) > logged_max)
      logged_max = int'(tb.u_dut.hint_log_count);
  end

  // ---------------------------------------------------------------------------
  // hint_tie: two hints with one timestamp are judged on the same sample
  // ---------------------------------------------------------------------------
  task automatic hint_tie();
    bit ok;
    int b;
    int c;
    time_t t0;
    longint lead[NPH];
    longint lead_max;
    logic [NPH-1:0] on_at_t;

    tb.u_hint.auto_defaults(25);
    tb.u_hint.dwell = 7200;
    tb.u_hint.auto_start(40.0, 2, ok);
    if (!ok) return;
    tb.u_hint.read_leads(lead, lead_max);
    check(lead_max == 10800 + 10 * 360, $sformatf("largest lead %0d, expected %0d", lead_max,
                                                  10800 + 10 * 360));

    // B needs 3 ranks and C needs 7, both at one T about 100 us ahead
    tb.u_hint.read_time(t0);
    tb.u_hint.push_hint(t0 + tb.u_hint.ticks(100.0), 22, 60 * QUARTER_AMPS,
                        tb.u_hint.units_for(80.0), HPUSH_OK, HEV_ACTED, b);
    tb.u_hint.push_hint(t0 + tb.u_hint.ticks(100.0), 23, 150 * QUARTER_AMPS,
                        tb.u_hint.units_for(20.0), HPUSH_OK, HEV_ACTED, c);
    check(tb.u_hint.hints[b].need == 3 && tb.u_hint.hints[c].need == 7, $sformatf(
          "needs %0d and %0d, expected 3 and 7", tb.u_hint.hints[b].need,
          tb.u_hint.hints[c].need));

    // Nothing is logged from the fire until T
    tb.u_hint.wait_time(tb.u_hint.hints[b].ts - time_t'(lead_max) - time_t'(20));
    logged_max   = int'(tb.u_dut.hint_log_count);
    logged_watch = 1;
    check(logged_max == 0, $sformatf("%0d events logged before the fire", logged_max));
    tb.u_hint.wait_time(tb.u_hint.hints[b].ts - time_t'(1));
    logged_watch = 0;
    check(logged_max == 0, $sformatf("%0d events logged between the fire and T", logged_max));

    // At T both are ACTED, B first
    tb.u_hint.wait_time(tb.u_hint.hints[b].ts);
    on_at_t = tb.u_dut.rank_on_full;
    check(on_at_t[6:0] == 7'h7F, $sformatf("ranks ON at T 0x%02h, expected 0 to 6", on_at_t));
    tb.u_hint.wait_time(tb.u_hint.hints[b].ts + time_t'(100));
    tb.u_hint.check_outcomes("hint_tie");
    tb.u_hint.check_logged_at(b, tb.u_hint.hints[b].ts, "hint_tie B");
    tb.u_hint.check_logged_at(c, tb.u_hint.hints[c].ts, "hint_tie C");
    check(tdiff(tb.u_hint.hints[c].first_time, tb.u_hint.hints[b].first_time) >= 0,
          "C logged before B");

    tb.u_hint.wait_time(tb.u_hint.hint_end(b) + time_t'(100));
    tb.u_hint.wait_settled(2, 400.0, ok);
    tb.u_hint.finish("hint_tie");
  endtask

  // ---------------------------------------------------------------------------
  // hint_lead: a lead that grows after the fire starts its pre-activation
  // ---------------------------------------------------------------------------
  task automatic hint_lead();
    bit ok;
    int first;
    int index;
    int phase2;
    int phase3;
    time_t t0;
    time_t write_time;
    time_t rise[2];
    bit seen[2];
    longint lead[NPH];
    longint lead_max;
    longint lead_old;
    int target_after;
    logic [NPH-1:0] on_at_t;
    data_t data;

    tb.u_hint.auto_defaults(25);
    tb.u_hint.dwell = 7200;
    tb.u_hint.auto_start(40.0, 2, ok);
    if (!ok) return;

    // A first hint wakes ranks 2 and 3 so that their wake is measured
    tb.u_hint.push_ahead(60.0, 1, 80.0, 20.0, HPUSH_OK, 0, first);
    tb.u_hint.wait_time(tb.u_hint.hint_end(first) + time_t'(100));
    tb.u_hint.wait_settled(2, 600.0, ok);
    tb.u_hint.check_outcomes("hint_lead first hint");
    tb.u_hint.read_leads(lead, lead_max);
    $display("figure: hint_lead leads (ticks) %0d %0d %0d %0d, largest %0d", lead[0], lead[1],
             lead[2], lead[3], lead_max);
    check(lead[2] < lead_max && lead[3] < lead_max, $sformatf(
          "leads of ranks 2 and 3 %0d and %0d, not below L_max %0d", lead[2], lead[3], lead_max));
    lead_old = (lead[2] > lead[3]) ? lead[2] : lead[3];

    // The hint fires at T - L_max and PERIOD grows at T - 10000
    tb.u_hint.read_time(t0);
    tb.u_hint.push_hint(t0 + tb.u_hint.ticks(100.0), 2, 80 * QUARTER_AMPS,
                        tb.u_hint.units_for(40.0), HPUSH_OK, 0, index);
    check(tb.u_hint.hints[index].need == 4, $sformatf(
          "hint needs %0d ranks, expected 4", tb.u_hint.hints[index].need));
    tb.u_hint.wait_time(tb.u_hint.hints[index].ts - time_t'(lead_max) + time_t'(50));
    check(tb.u_dut.hold[3] && !tb.u_dut.prearm[2] && !tb.u_dut.prearm[3], $sformatf(
          "after the fire: hold 0x%02h prearm 0x%02h", tb.u_dut.hold, tb.u_dut.prearm));
    logged_max   = int'(tb.u_dut.hint_log_count);
    logged_watch = 1;
    tb.u_hint.wait_time(tb.u_hint.hints[index].ts - time_t'(10_000));
    tb.u_axi.zero_delay = 1;
    tb.u_lib.wr(A_PERIOD, 32'd900);
    tb.u_axi.zero_delay = 0;
    write_time = tnow();

    // Pre-activation of ranks 2 and 3 starts within a few cycles
    seen = '{0, 0};
    while (tdiff(tnow(), write_time) < 2000 && !(seen[0] && seen[1])) begin
      @(posedge i_clk);
      for (int k = 0; k < 2; k++)
      if (!seen[k] && tb.u_dut.prearm[2+k]) begin
        seen[k] = 1;
        rise[k] = tnow();
      end
    end
    for (int k = 0; k < 2; k++)
      check(seen[k] && tdiff(rise[k], write_time) <= PREARM_SLACK, $sformatf(
            "rank %0d pre-activated %0d ticks after the PERIOD write", 2 + k,
            seen[k] ? tdiff(rise[k], write_time) : -1));
    if (seen[0])
      $display("figure: hint_lead: rank 2 pre-activated %0d ticks after the write, %0d before T - %0d",
               tdiff(rise[0], write_time),
               tdiff(tb.u_hint.hints[index].ts - time_t'(lead_old), rise[0]), lead_old);
    tb.u_lib.wait_cycles(200);
    target_after = int'(tb.u_dut.n_target);
    check(target_after >= 4, $sformatf("target %0d after the write, expected 4", target_after));
    phase2 = tb.u_hint.phase_of_rank(2);
    phase3 = tb.u_hint.phase_of_rank(3);
    tb.u_lib.rd(A_PHASE_STATUS_BASE + addr_t'(4 * phase2), data);
    check(data[8] && data[2:0] != PH_OFF, $sformatf("rank 2 PHASE_STATUS 0x%08h", data));
    tb.u_lib.rd(A_PHASE_STATUS_BASE + addr_t'(4 * phase3), data);
    check(data[8] && data[2:0] != PH_OFF, $sformatf("rank 3 PHASE_STATUS 0x%08h", data));

    // No event until T, then ACTED at T if ranks 0 to 3 are ON and ACTED_LATE otherwise
    tb.u_hint.wait_time(tb.u_hint.hints[index].ts - time_t'(1));
    logged_watch = 0;
    check(logged_max == 0, $sformatf("%0d events logged between the fire and T", logged_max));
    tb.u_hint.wait_time(tb.u_hint.hints[index].ts);
    on_at_t = tb.u_dut.rank_on_full;
    tb.u_hint.hints[index].outcome_exp = (on_at_t[3:0] == 4'hF) ? HEV_ACTED : HEV_ACTED_LATE;
    $display("figure: hint_lead: ranks ON at T 0x%02h", on_at_t);
    tb.u_hint.wait_time(tb.u_hint.hints[index].ts + time_t'(100));
    tb.u_hint.check_outcomes("hint_lead");
    tb.u_hint.check_logged_at(index, tb.u_hint.hints[index].ts, "hint_lead");

    tb.u_hint.wait_time(tb.u_hint.hint_end(index) + time_t'(100));
    tb.u_lib.wr(A_PERIOD, 32'd360);
    tb.u_hint.wait_settled(2, 600.0, ok);
    tb.u_hint.finish("hint_lead");
  endtask

  // ---------------------------------------------------------------------------
  // hint_reserve: no entry is reserved for a hint after its outcome
  // ---------------------------------------------------------------------------
  task automatic read_hint_status(output int live, output int logged, output int sticky,
                                  output int drops);
    data_t data;
    tb.u_lib.rd(A_HINT_STATUS, data);
    live   = int'(data[4:0]);
    logged = int'(data[13:8]);
    sticky = int'(data[20:16]);
    tb.u_lib.rd(A_HINT_DROPS, data);
    drops = int'(data[15:0]);
  endtask

  task automatic push_raw(input time_t ts, input int tag, input int quarters, input int duration,
                          input logic [1:0] resp, input int result);
    data_t data;
    tb.u_lib.wr(A_HINT_TS_LO, data_t'(ts[31:0]));
    tb.u_lib.wr(A_HINT_TS_HI, data_t'(ts[47:32]));
    tb.u_lib.wr_expect(A_HINT_CMD, data_t'((duration << 16) | (quarters << 6) | tag), 4'hF, resp);
    tb.u_lib.rd(A_HINT_CMD, data);
    check(int'(data[2:0]) == result, $sformatf(
          "push of tag %0d: result %0d, expected %0d", tag, data[2:0], result));
  endtask

  task automatic expect_status(input string step, input int live_exp, input int logged_exp,
                               input int drops_exp);
    int live;
    int logged;
    int sticky;
    int drops;
    read_hint_status(live, logged, sticky, drops);
    check(live == live_exp && logged == logged_exp && drops == drops_exp, $sformatf(
          "%s: live %0d logged %0d drops %0d, expected %0d %0d %0d",
          step,
          live,
          logged,
          drops,
          live_exp,
          logged_exp,
          drops_exp
          ));
  endtask

  task automatic hint_reserve();
    bit ok;
    int live;
    int logged;
    int sticky;
    int drops;
    int misses;
    int acted_h;
    int cancelled_g;
    int other;
    time_t t0;
    time_t h_ts;
    data_t data;

    tb.u_hint.auto_defaults(25);
    tb.u_hint.auto_start(40.0, 2, ok);
    if (!ok) return;
    tb.u_hint.auto_check = 0;
    expect_status("start", 0, 0, 0);

    // 1: H, one rank, T ahead and a long D
    tb.u_hint.read_time(t0);
    h_ts = t0 + tb.u_hint.ticks(80.0);
    push_raw(h_ts, 10, 0, tb.u_hint.units_for(1000.0), RESP_OKAY, HPUSH_OK);
    expect_status("1: H pushed", 1, 0, 0);

    // 2: 32 misses, of which the last takes H's reserved entry and is dropped
    for (int k = 0; k < 32; k++) tb.u_lib.wr(A_HINT_CANCEL, 32'd40);
    expect_status("2: 32 misses", 1, 31, 1);

    // 3: ACTED of H takes its reserved entry
    tb.u_hint.wait_time(h_ts + time_t'(100));
    expect_status("3: after T of H", 1, 32, 1);

    // 4: the log is full
    tb.u_hint.read_time(t0);
    push_raw(t0 + tb.u_hint.ticks(200.0), 11, 0, tb.u_hint.units_for(20.0), RESP_SLVERR,
             HPUSH_NO_LOG);
    read_hint_status(live, logged, sticky, drops);
    check(sticky == (1 << (STICKY_NO_LOG - 16)), $sformatf("4: sticky flags 0x%02h", sticky));

    // 5: one pop frees one entry
    tb.u_lib.rd(A_HINT_EVENT, data);
    check(data[31] && int'(data[10:8]) == HEV_CANCEL_MISS, $sformatf("5: popped 0x%08h", data));
    expect_status("5: one pop", 1, 31, 1);

    // 6: G is accepted because H reserves nothing
    tb.u_hint.read_time(t0);
    push_raw(t0 + tb.u_hint.ticks(200.0), 12, 0, tb.u_hint.units_for(20.0), RESP_OKAY, HPUSH_OK);
    expect_status("6: G pushed", 2, 31, 1);

    // 7: RELEASED of H would take G's reserved entry, so it is dropped
    tb.u_lib.wr(A_HINT_CANCEL, 32'd10);
    expect_status("7: H cancelled", 1, 31, 2);

    // 8: CANCELLED of G takes its own entry
    tb.u_lib.wr(A_HINT_CANCEL, 32'd12);
    expect_status("8: G cancelled", 0, 32, 2);

    // 9: the log holds 30 misses, ACTED of H and CANCELLED of G
    misses = 0;
    acted_h = 0;
    cancelled_g = 0;
    other = 0;
    forever begin
      tb.u_lib.rd(A_HINT_EVENT, data);
      if (!data[31]) break;
      if (int'(data[10:8]) == HEV_CANCEL_MISS) misses++;
      else if (int'(data[10:8]) == HEV_ACTED && data[5:0] == 6'd10) acted_h++;
      else if (int'(data[10:8]) == HEV_CANCELLED && data[5:0] == 6'd12) cancelled_g++;
      else other++;
    end
    $display("figure: hint_reserve: popped %0d misses, %0d ACTED of H, %0d CANCELLED of G, %0d other",
             misses, acted_h, cancelled_g, other);
    check(misses == 30 && acted_h == 1 && cancelled_g == 1 && other == 0, $sformatf(
          "9: popped %0d misses, %0d ACTED of H, %0d CANCELLED of G, %0d other",
          misses,
          acted_h,
          cancelled_g,
          other
          ));

    tb.u_lib.wr(A_HINT_DROPS, 32'h1);
    tb.u_lib.wr(A_HINT_STATUS, 32'h1F << 16);
    expect_status("end", 0, 0, 0);
    tb.u_hint.finish("hint_reserve");
  endtask

  // ---------------------------------------------------------------------------
  // auto_entry: automatic mode keeps the count and sheds from it
  // ---------------------------------------------------------------------------
  localparam int ENTRY_DWELL = 14400;

  // Falls after the given cycle, one phase each and more than DWELL apart
  task automatic check_falls(input string what, input longint from, input longint last_change,
                             input int start, input int stop, input longint first_at);
    int expect_count;
    longint previous;
    expect_count = start;
    previous = last_change;
    foreach (change_q[k]) begin
      if (change_q[k] <= from) continue;
      check(count_q[k] == expect_count - 1, $sformatf(
            "%s: count %0d after %0d, expected one phase less", what, count_q[k], expect_count));
      check(change_q[k] - previous > longint'(ENTRY_DWELL), $sformatf(
            "%s: fall to %0d %0d ticks after the previous change, DWELL %0d",
            what,
            count_q[k],
            change_q[k] - previous,
            ENTRY_DWELL
            ));
      if (expect_count == start)
        check(first_at < 0 || change_q[k] <= first_at, $sformatf(
              "%s: first fall %0d ticks after the mode change, expected by %0d",
              what,
              change_q[k] - from,
              first_at - from
              ));
      $display("figure: %s: count %0d at %0d ticks after AUTO, %0d after the previous change",
               what, count_q[k], change_q[k] - from, change_q[k] - previous);
      previous = change_q[k];
      expect_count = count_q[k];
    end
    check(expect_count == stop, $sformatf("%s: count ended at %0d, expected %0d", what,
                                          expect_count, stop));
  endtask

  task automatic auto_entry();
    bit ok;
    data_t data;
    longint entry;
    longint last_change;
    int phase5;

    tb.u_hint.auto_defaults(25);
    tb.u_hint.dwell = ENTRY_DWELL;

    // Fast-path settings inside the ranges of the Block Specification, section
    // 5.9, because a 10 mV entry cycles at a steady load and blocks every shed
    tb.u_lib.fp_entry = 20 * 128;
    tb.u_lib.fp_exit  = 5 * 128;
    tb.u_lib.fp_time  = 'h0020_0002;
    tb.u_lib.auto_mode = 0;
    tb.u_lib.n_phase = 6;
    tb.u_hint.bring_up(ok);
    if (!ok) return;
    tb.u_hint.set_ctrl(1, 0);
    tb.u_lib.set_load(5.0, 5.0, 1);
    tb.u_loop.wait_switching(6, 150.0, ok);

    // Steady for longer than DWELL with the estimate below ADD_TH[2] - HYST, then AUTO
    tb.u_lib.wait_cycles(2 * ENTRY_DWELL);
    for (int k = 0; k < 100; k++) begin
      tb.u_lib.rd(A_EST, data);
      if ($signed(data[19:0]) < 20 * 64) break;
      tb.u_lib.wait_us(10.0);
    end
    check($signed(data[19:0]) < 20 * 64, $sformatf("EST %0d before AUTO", $signed(data[19:0])));
    last_change = change_q[change_q.size()-1];
    phase5 = tb.u_hint.phase_of_rank(5);
    tb.u_lib.auto_mode = 1;
    tb.u_hint.set_ctrl(1, 0);
    entry = now();
    tb.u_lib.rd(A_STATUS, data);
    check(int'(data[15:12]) == 6, $sformatf("target %0d right after AUTO, expected 6",
                                            data[15:12]));

    // First fall at the first total-current update, one master period
    tb.u_lib.wait_cycles(2 * 360);
    tb.u_lib.rd(A_PHASE_STATUS_BASE + addr_t'(4 * phase5), data);
    check(int'(data[2:0]) == PH_RAMP_OUT, $sformatf(
          "rank 5 PHASE_STATUS 0x%08h one period after AUTO, expected RAMP_OUT", data));
    tb.u_lib.wait_cycles(6 * ENTRY_DWELL);
    check_falls("steady entry", entry, last_change, 6, 1, entry + 2 * 360);

    // Fixed mode raises the count again, and AUTO inside DWELL waits for it
    tb.u_lib.auto_mode = 0;
    tb.u_hint.set_ctrl(1, 0);
    while (int'(tb.u_dut.n_target) != 6) @(posedge i_clk);
    @(posedge i_clk);
    last_change = change_q[change_q.size()-1];
    tb.u_lib.wait_cycles(ENTRY_DWELL / 2);
    tb.u_lib.auto_mode = 1;
    tb.u_hint.set_ctrl(1, 0);
    entry = now();
    check(entry - last_change < longint'(ENTRY_DWELL), "AUTO not set inside DWELL");
    tb.u_lib.wait_cycles(6 * ENTRY_DWELL);
    check_falls("entry inside DWELL", entry, last_change, 6, 1, -1);
    tb.u_hint.finish("auto_entry");
  endtask

endmodule
