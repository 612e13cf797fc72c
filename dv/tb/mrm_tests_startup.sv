// =============================================================================
// mrm_tests_startup.sv : start-up, overload recovery and phase spread tests
// =============================================================================

module mrm_tests_startup
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
  import mrm_dpi_pkg::*;
  import mrm_tb_pkg::*;
(
    input logic i_clk
);

  // ---------------------------------------------------------------------------
  // Plant and units
  // ---------------------------------------------------------------------------
  localparam real VREF_V = 0.75;
  localparam real CYCLES_PER_US = 360.0;
  localparam real PLANT_L = 100.0e-9;
  localparam real PLANT_FCLK = 360.0e6;
  localparam int CODES_PER_A = 16;
  localparam int ZERO_CODE = 2048;
  localparam real RAIL_UP_US = 800.0;

  // ---------------------------------------------------------------------------
  // Start-up limits and settings
  // ---------------------------------------------------------------------------
  localparam real START_OVERSHOOT_V = 0.010;
  localparam real SINK_LIMIT_A = 1.0;
  localparam real STATIC_LIMIT_MV = 0.5;
  localparam real SETTLE_BAND_V = 0.003;
  localparam real SETTLE_HOLD_US = 50.0;
  localparam real START_TIMEOUT_US = 1000.0;
  localparam real WINDOW_US = 200.0;
  localparam real PHASE_LIMIT_A = 60.0;

  // SS_STEP of each start by the rule of the Block Specification, section 5.5
  localparam real PLANT_COUT = 4.0e-3;
  localparam real F_ADC = 10.0e6;
  localparam real RAMP_FULL = 65536.0;

  // Above about 43 the closed-ramp end band B = max(16 x tstep, 1024) exceeds
  // 8 mV (11.75 mV at 64), so with skipping off diode emulation can be
  // released with the output more than the 10 mV limit from its target.
  localparam int SS_STEP_CAP = 32;
  localparam int ZC_TH_QUARTER_A = 16;

  // Balance loop settings from the recommended ranges (Block Specification,
  // section 8.7). The tests with per-phase limits run with them, because the
  // phases spread far apart without the loop.
  localparam int BAL_KP = 832;
  localparam int BAL_KI = 4096;
  localparam int BAL_LIM = 64;

  // Forced conduction at light load has a negative valley current, so the sink
  // check runs only in diode emulation. After emulation is released with skipping
  // off, Vout must stay within RELEASE_BAND_V of its target instead.
  localparam real RELEASE_BAND_V = 0.010;

  // ---------------------------------------------------------------------------
  // Overload limits and settings
  // ---------------------------------------------------------------------------
  localparam real RECOVERY_OVERSHOOT_V = 0.020;
  localparam real BASE_LOAD_A = 120.0;
  localparam real LIMIT_MARGIN_A = 3.5;
  localparam real OVERLOAD_FACTOR = 1.4;
  localparam real LOAD_SLEW_A_PER_US = 50.0;
  localparam real RECOVERY_US = 250.0;
  localparam real SAG_MIN_V = 0.030;
  localparam real BALANCE_SETTLE_US = 200.0;
  localparam int UV_OFF = 'h0004_0200;
  localparam int OC_NEVER = 0;

  // Unhinted step: thresholds that take two phases at 40 A and all eight once two
  // phases run at their limit
  localparam real STEP_FROM_A = 40.0;
  localparam real STEP_TO_A = 200.0;
  localparam real ADD_TH2_A = 25.0;
  localparam real ADD_TH3_A = 47.0;

  // ---------------------------------------------------------------------------
  // Phase spread without the balance loop
  // ---------------------------------------------------------------------------
  // The limit is the largest DCR share deviation plus SPREAD_ALLOWANCE_A over the
  // per-phase mean (Block Specification, section 8.8), with the load held for
  // SPREAD_HOLD_US, five times L / DCR.
  localparam real SPREAD_ALLOWANCE_A = 0.3;
  localparam real SPREAD_HOLD_US = 1000.0;
  localparam real SPREAD_WINDOW_US = 100.0;

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  function automatic bit own_test(input string name);
    case (name)
      "startup", "overload_recovery", "overload_step", "spread_nobal", "edge_settings",
          "rl3_prebias", "ss_noload", "fp_exit", "ramp_nobal":
      return 1;
      default: return 0;
    endcase
  endfunction

  function automatic longint now();
    return tb.cycle;
  endfunction

  function automatic real us_since(input longint at);
    return real'(now() - at) / CYCLES_PER_US;
  endfunction

  function automatic int limit_code(input real amps);
    return ZERO_CODE + int'(amps * CODES_PER_A);
  endfunction

  function automatic real max_real(input real a, input real b);
    return (a > b) ? a : b;
  endfunction

  function automatic real abs_real(input real a);
    return (a < 0.0) ? -a : a;
  endfunction

  // The open ramp raises Vout by VREF x SS_STEP / 65536 per error sample, so
  // the charge current of the output capacitance is COUT x that rate. It and
  // the load, with half the ripple of each phase, must stay below the limits of
  // the phases that start. The step is the largest that does, and at most
  // SS_STEP_CAP.
  function automatic int ss_step_for(input int count, input real amps, input int period,
                                     input real vin);
    real per_step_a;
    real room_a;
    int  step;
    per_step_a = PLANT_COUT * VREF_V * F_ADC / RAMP_FULL;
    room_a = real'(count) * (PHASE_LIMIT_A - half_ripple(period, vin) - amps);
    step = int'($floor(room_a / per_step_a));
    if (real'(step) * per_step_a >= room_a) step--;
    if (step > SS_STEP_CAP) step = SS_STEP_CAP;
    if (step < 1) step = 1;
    return step;
  endfunction

  // Half the peak-to-peak inductor ripple of a phase at Vref
  function automatic real half_ripple(input int period, input real vin);
    real duty;
    duty = VREF_V / vin;
    return (vin - VREF_V) * duty * real'(period) / PLANT_FCLK / PLANT_L / 2.0;
  endfunction

  // ---------------------------------------------------------------------------
  // Output and phase current monitor
  // ---------------------------------------------------------------------------
  bit     mon_on = 0;
  real    mon_target;
  real    mon_vmax;
  real    mon_vmin;
  real    mon_il_max;
  real    mon_il_max_phase  [NPH];
  real    mon_sink_min;
  real    mon_forced_il_min;
  real    mon_release_dev;
  int     mon_ss_truncations;
  longint mon_il_max_at;
  int     mon_il_max_state;
  longint mon_closed_at;
  longint mon_last_out_at;
  real    mon_il_sum        [NPH];
  longint mon_samples;
  int     mon_trim_min      [NPH];
  real    mon_trim_sum      [NPH];
  real    mon_trim_sq       [NPH];
  longint mon_trim_count;
  int     mon_trim_max      [NPH];
  int     mon_fast_rises;
  bit     mon_fast_r = 0;

  task automatic mon_start(input real target);
    mon_target        = target;
    mon_vmax          = -1.0e9;
    mon_vmin          = 1.0e9;
    mon_il_max        = -1.0e9;
    mon_sink_min       = 0.0;
    mon_forced_il_min  = 1.0e9;
    mon_release_dev    = 0.0;
    mon_ss_truncations = 0;
    mon_closed_at     = -1;
    mon_il_max_at     = now();
    mon_il_max_state  = 0;
    mon_last_out_at   = now();
    mon_fast_rises    = 0;
    mon_trim_count    = 0;
    for (int p = 0; p < NPH; p++) begin
      mon_il_max_phase[p] = -1.0e9;
      mon_trim_min[p]     = 1 << 20;
      mon_trim_max[p]     = -(1 << 20);
      mon_trim_sum[p]     = 0.0;
      mon_trim_sq[p]      = 0.0;
    end
    mon_clear_sums();
    mon_on = 1;
  endtask

  function automatic void mon_clear_sums();
    for (int p = 0; p < NPH; p++) mon_il_sum[p] = 0.0;
    mon_samples = 0;
  endfunction

  always @(posedge i_clk) begin : output_monitor
    real v;
    real il;
    bit  emulation;
    if (mon_on) begin
      v = mrm_plant_get("vout");
      emulation = tb.u_dut.loop_state != LOOP_CLOSED || tb.u_dut.cfg.skip_en;
      if (tb.u_dut.loop_state != LOOP_CLOSED && tb.u_dut.truncated != '0) mon_ss_truncations++;
      if (!emulation && abs_real(v - mon_target) > mon_release_dev)
        mon_release_dev = abs_real(v - mon_target);
      if (v > mon_vmax) mon_vmax = v;
      if (v < mon_vmin && tb.u_dut.rail_run) mon_vmin = v;
      for (int p = 0; p < NPH; p++) begin
        il = mrm_plant_get(tb.u_lib.il_name[p]);
        if (il > mon_il_max) begin
          mon_il_max       = il;
          mon_il_max_at    = now();
          mon_il_max_state = int'(tb.u_dut.loop_state);
        end
        if (il > mon_il_max_phase[p]) mon_il_max_phase[p] = il;
        if (emulation && v > mon_target && il < mon_sink_min) mon_sink_min = il;
        if (!emulation && p < tb.u_lib.n_phase && il < mon_forced_il_min) mon_forced_il_min = il;
        mon_il_sum[p] += il;
        if (int'(tb.u_dut.trim[p]) < mon_trim_min[p]) mon_trim_min[p] = int'(tb.u_dut.trim[p]);
        if (int'(tb.u_dut.trim[p]) > mon_trim_max[p]) mon_trim_max[p] = int'(tb.u_dut.trim[p]);
        mon_trim_sum[p] += real'(tb.u_dut.trim[p]);
        mon_trim_sq[p] += real'(tb.u_dut.trim[p]) * real'(tb.u_dut.trim[p]);
      end
      mon_samples++;
      mon_trim_count++;
      if (tb.u_dut.fast && !mon_fast_r) mon_fast_rises++;
      if (mon_closed_at < 0 && tb.u_dut.loop_state == LOOP_CLOSED) mon_closed_at = now();
      if (mon_closed_at < 0 || abs_real(v - mon_target) > SETTLE_BAND_V) mon_last_out_at = now();
    end
    mon_fast_r = tb.u_dut.fast;
  end

  // ---------------------------------------------------------------------------
  // Resistive load blend
  // ---------------------------------------------------------------------------
  // The plant's current load is stepped every few cycles together with its
  // resistive load, so that one moves from a current to a resistance at a slew.
  localparam int BLEND_STEP = 9;

  task automatic blend_load(input real amps_from, input real amps_to, input real ohms_from,
                            input real ohms_to, input real us);
    int  steps;
    real f;
    real g;
    real g_from;
    real g_to;
    g_from = (ohms_from > 0.0) ? 1.0 / ohms_from : 0.0;
    g_to   = (ohms_to > 0.0) ? 1.0 / ohms_to : 0.0;
    steps  = int'(us * CYCLES_PER_US) / BLEND_STEP;
    if (steps < 1) steps = 1;
    mrm_plant_set("slew", 1.0e3);
    for (int k = 1; k <= steps; k++) begin
      f = real'(k) / real'(steps);
      g = g_from + (g_to - g_from) * f;
      mrm_plant_set("iload", amps_from + (amps_to - amps_from) * f);
      mrm_plant_set("rload", (g > 0.0) ? 1.0 / g : 0.0);
      tb.u_lib.wait_cycles(BLEND_STEP);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Shared steps
  // ---------------------------------------------------------------------------
  task automatic wait_vin_seen();
    data_t data;
    for (int k = 0; k < 100; k++) begin
      tb.u_lib.rd(A_STATUS, data);
      if (!data[4]) break;
      tb.u_lib.wait_cycles(100);
    end
    check(!data[4], "STATUS VIN_UV set before RAIL_EN");
  endtask

  // The write follows an update at once, so that no update accepted in OFF is in
  // flight when the loop leaves OFF. The top checker reports such an update as a
  // loop-state mismatch.
  task automatic write_rail_en();
    longint deadline;
    deadline = now() + 200;
    while (!tb.u_dut.duty_valid && now() < deadline) @(posedge i_clk);
    tb.u_axi.zero_delay = 1;
    tb.u_lib.wr(A_CTRL, tb.u_lib.ctrl_word(1));
    tb.u_axi.zero_delay = 0;
  endtask

  task automatic wait_closed(input real timeout_us, output bit ok);
    tb.u_lib.wait_loop_state(LOOP_CLOSED, timeout_us, ok);
    check(ok, $sformatf("loop not CLOSED within %.0f us of RAIL_EN", timeout_us));
  endtask

  task automatic rail_start(output bit ok);
    wait_vin_seen();
    write_rail_en();
    wait_closed(RAIL_UP_US, ok);
  endtask

  // AVG_SHIFT from 8 x 2^AVG_SHIFT >= 2 P (Block Specification, section 8.7)
  function automatic int avg_shift_for(input int period);
    int shift;
    shift = 6;
    while (8 * (1 << shift) < 2 * period) shift++;
    return shift;
  endfunction

  task automatic set_avg_shift(input int shift);
    tb.u_lib.sense_cfg = (tb.u_lib.sense_cfg & ~'hF) | shift;
  endtask

  // AVG_SHIFT keeps its reset value, because the sense checker stops its average
  // checks at a change of AVG_SHIFT
  task automatic set_balance();
    tb.u_lib.bal_gain = (BAL_KI << 16) | BAL_KP;
    tb.u_lib.bal_lim  = BAL_LIM;
  endtask

  task automatic write_limits(input real amps);
    for (int p = 0; p < NPH; p++)
      tb.u_lib.wr(A_OCL_BASE + addr_t'(4 * p), data_t'(limit_code(amps)));
  endtask

  // An update in flight when the rail stops writes nothing and is not compared,
  // and one more may be in flight at the end
  function automatic bit model_ran_ok(input longint checked, input longint model_updates,
                                      input bit stopped);
    return model_updates > 0 && checked + 1 + (stopped ? 1 : 0) >= model_updates;
  endfunction

  function automatic bit rail_stopped();
    return tb.u_dut.rail_cause != 0;
  endfunction

  task automatic check_model(input string what);
    longint model_updates;
    model_updates = mrm_ref_comp_get("updates");
    check(model_ran_ok(tb.u_dut.u_checker.updates_checked, model_updates, rail_stopped()),
          $sformatf(
          "%s: %0d updates checked against the model, model ran %0d",
          what,
          tb.u_dut.u_checker.updates_checked,
          model_updates
          ));
  endtask

  // After a rail trip the load comes off, and the output is not measured further
  task automatic measure_if_running(input string what, output string error_text,
                                    output real error_mv);
    real mean;
    real vmin;
    real vmax;
    error_mv = 0.0;
    if (rail_stopped()) begin
      tb.u_lib.set_load(0.0, 1000.0, 0);
      mrm_plant_set("rload", 0.0);
      error_text = "not measured";
      check(0, $sformatf("%s: rail stopped, RAIL_CAUSE 0x%0h", what, tb.u_dut.rail_cause));
      return;
    end
    tb.u_lib.measure(WINDOW_US, mean, vmin, vmax);
    error_mv   = (mean - VREF_V) * 1.0e3;
    error_text = $sformatf("%.3f mV", error_mv);
    check(abs_real(error_mv) <= STATIC_LIMIT_MV, $sformatf(
          "%s: mean error %.3f mV over %.0f us", what, error_mv, WINDOW_US));
  endtask

  // ---------------------------------------------------------------------------
  // startup: soft start from 0 V or a pre-biased output
  // ---------------------------------------------------------------------------
  real worst_overshoot_mv;
  real worst_sink_a;
  real worst_release_dev;
  real worst_il_max_a;
  real worst_error_mv;
  real worst_settle_us;
  int  starts_failed;
  int  starts_unsettled;

  task automatic one_start(input int index, input int count, input real prebias, input int period,
                           input bit skip, input real amps, input real vin);
    bit ok;
    bit settled;
    int fails_before;
    int checked_before;
    longint rail_at;
    longint deadline;
    longint model_updates;
    real reference;
    real overshoot_mv;
    real error_mv;
    string error_text;
    real settle_us;
    real closed_us;
    string what;

    what = $sformatf(
        "start %0d: %0d ph from %.2f V, P %0d, skip %0d, %.0f A/ph, Vin %.1f V, SS_STEP %0d",
        index,
        count,
        prebias,
        period,
        skip,
        amps,
        vin,
        ss_step_for(count, amps, period, vin)
    );

    // Fresh block and plant
    tb.u_lib.hold_reset();
    tb.u_lib.wait_cycles(4);
    mrm_plant_init(tb.seed * 1000 + index);
    tb.u_lib.reset_dut(8);
    fails_before   = fail_count;
    checked_before = tb.u_dut.u_checker.updates_checked;

    // Settings
    tb.u_lib.set_defaults();
    tb.u_lib.n_phase   = count;
    tb.u_lib.populated = (1 << count) - 1;
    tb.u_lib.period    = period;
    tb.u_lib.vin       = vin;
    tb.u_lib.skip_en   = skip;
    tb.u_lib.ss_step   = ss_step_for(count, amps, period, vin);
    tb.u_lib.zc_th     = ZC_TH_QUARTER_A;
    set_balance();
    tb.u_lib.configure();
    write_limits(PHASE_LIMIT_A);
    wait_vin_seen();

    // Pre-bias and a load that draws the per-phase current at Vref. The load is a
    // resistance, so that it takes nothing at 0 V and a pre-bias decays through it.
    // OV_CFG and UV_CFG keep their reset values, also over a pre-bias.
    while (!tb.u_dut.duty_valid) @(posedge i_clk);
    mrm_plant_set("vc", prebias);
    mrm_plant_set("rload", VREF_V / (amps * real'(count)));
    mon_start(VREF_V);
    rail_at = now();
    tb.u_axi.zero_delay = 1;
    tb.u_lib.wr(A_CTRL, tb.u_lib.ctrl_word(1));
    tb.u_axi.zero_delay = 0;

    // Close, then settle within the band for SETTLE_HOLD_US
    settled = 0;
    deadline = rail_at + longint'(START_TIMEOUT_US * CYCLES_PER_US);
    while (!settled && !rail_stopped() && now() < deadline) begin
      tb.u_lib.wait_cycles(100);
      settled = mon_closed_at >= 0 && us_since(mon_last_out_at) >= SETTLE_HOLD_US;
    end
    ok = mon_closed_at >= 0;
    closed_us = ok ? real'(mon_closed_at - rail_at) / CYCLES_PER_US : -1.0;
    settle_us = settled ? real'(mon_last_out_at - rail_at) / CYCLES_PER_US : -1.0;
    measure_if_running(what, error_text, error_mv);
    mon_on = 0;

    // Figures
    reference    = max_real(VREF_V, prebias);
    overshoot_mv  = (mon_vmax - reference) * 1.0e3;
    model_updates = mrm_ref_comp_get("updates");
    $display(
        "figure: %s: peak %.4f V (%.2f mV over %.3f V), lowest phase current above target in diode emulation %.2f A, Vout within %.2f mV of target after release, %0d truncations in soft start, peak phase current %.1f A at %.1f us (loop state %0d), closed %.1f us, settled %.1f us, mean error %s, %0d updates checked",
        what, mon_vmax, overshoot_mv, reference, mon_sink_min, mon_release_dev * 1.0e3,
        mon_ss_truncations, mon_il_max, real'(mon_il_max_at - rail_at) / CYCLES_PER_US,
        mon_il_max_state, closed_us, settle_us, error_text,
        tb.u_dut.u_checker.updates_checked - checked_before);

    // Checks
    check(ok, $sformatf("%s: loop not CLOSED within %.0f us", what, START_TIMEOUT_US));
    check(settled, $sformatf(
          "%s: Vout not within %.0f mV of %.3f V for %.0f us by %.0f us after RAIL_EN",
          what,
          SETTLE_BAND_V * 1.0e3,
          VREF_V,
          SETTLE_HOLD_US,
          START_TIMEOUT_US
          ));
    check(overshoot_mv <= START_OVERSHOOT_V * 1.0e3, $sformatf(
          "%s: Vout %.4f V, %.2f mV over %.3f V", what, mon_vmax, overshoot_mv, reference));
    check(mon_sink_min >= -SINK_LIMIT_A, $sformatf(
          "%s: a phase sank %.2f A in diode emulation with Vout over its target",
          what,
          -mon_sink_min
          ));
    check(mon_release_dev <= RELEASE_BAND_V, $sformatf(
          "%s: Vout %.2f mV from its target after diode emulation was released",
          what,
          mon_release_dev * 1.0e3
          ));
    check(mon_ss_truncations == 0, $sformatf(
          "%s: %0d cycles with a truncation during soft start", what, mon_ss_truncations));
    check(mon_il_max < PHASE_LIMIT_A, $sformatf(
          "%s: phase current %.1f A reached the %.0f A limit", what, mon_il_max, PHASE_LIMIT_A));
    tb.u_lib.check_no_fault(what);
    check(model_ran_ok(
          tb.u_dut.u_checker.updates_checked - checked_before, model_updates, rail_stopped()),
          $sformatf(
          "%s: %0d updates checked, model ran %0d",
          what,
          tb.u_dut.u_checker.updates_checked - checked_before,
          model_updates
          ));

    // Worst figures of the line
    if (overshoot_mv > worst_overshoot_mv) worst_overshoot_mv = overshoot_mv;
    if (mon_sink_min < worst_sink_a) worst_sink_a = mon_sink_min;
    if (mon_release_dev > worst_release_dev) worst_release_dev = mon_release_dev;
    if (mon_il_max > worst_il_max_a) worst_il_max_a = mon_il_max;
    if (abs_real(error_mv) > abs_real(worst_error_mv)) worst_error_mv = error_mv;
    if (!settled) starts_unsettled++;
    else if (settle_us > worst_settle_us) worst_settle_us = settle_us;
    if (fail_count != fails_before) starts_failed++;
  endtask

  task automatic startup();
    int count;
    real prebias;
    int periods[2] = '{900, 360};
    real loads[2] = '{5.0, 30.0};
    real vins[2] = '{10.8, 13.2};
    int index;
    int only;
    int starts_run;

    count              = tb.u_loop.arg_int("NPH", 1);
    prebias            = tb.u_loop.arg_real("PREBIAS", 0.0);
    only               = tb.u_loop.arg_int("START", -1);
    worst_overshoot_mv = -1.0e9;
    worst_sink_a       = 0.0;
    worst_release_dev  = 0.0;
    worst_il_max_a     = 0.0;
    worst_error_mv     = 0.0;
    worst_settle_us    = 0.0;
    starts_failed      = 0;
    starts_unsettled   = 0;
    index              = 0;
    starts_run         = 0;
    foreach (periods[f])
      for (int skip = 1; skip >= 0; skip--)
        foreach (loads[l])
          foreach (vins[v]) begin
            if (only < 0 || only == index) begin
              one_start(index, count, prebias, periods[f], skip[0], loads[l], vins[v]);
              starts_run++;
            end
            index++;
          end
    $display(
        "figure: startup %0d ph from %.2f V: %0d of %0d starts failed, %0d not settled, worst overshoot %.2f mV, worst sink in diode emulation %.2f A, worst Vout after release %.2f mV from target, peak phase current %.1f A, worst mean error %.3f mV, latest settling %.1f us",
        count, prebias, starts_failed, starts_run, starts_unsettled, worst_overshoot_mv, worst_sink_a,
        worst_release_dev * 1.0e3, worst_il_max_a, worst_error_mv, worst_settle_us);
    tb.u_loop.report_checker();
  endtask

  // ---------------------------------------------------------------------------
  // overload_recovery: cycle-by-cycle limit for a while, then back to 120 A
  // ---------------------------------------------------------------------------
  // Each limit sits LIMIT_MARGIN_A over the peak current of its phase at 120 A, so
  // the phases deliver about 8 x (15 A + LIMIT_MARGIN_A) in current limit. The
  // overload is a resistance that draws OVERLOAD_FACTOR times that at Vref, so
  // the output sags to where the resistance takes what the limits deliver.
  task automatic overload_recovery();
    bit ok;
    int period;
    real hold_us;
    real limit_a;
    real limits[8];
    real capacity_a;
    real ohms;
    real sag_vmin;
    real overshoot_mv;
    real error_mv;
    string error_text;
    real recovered_us;
    real il_now;
    longint fall_at;
    string what;
    bit truncated;

    period  = tb.u_loop.arg_int("PERIOD", 360);
    hold_us = tb.u_loop.arg_real("OVERLOAD_US", 15.0);
    what    = $sformatf("overload_recovery P %0d, %.0f us", period, hold_us);
    tb.u_lib.set_defaults();
    tb.u_lib.n_phase = 8;
    tb.u_lib.period  = period;
    tb.u_lib.uv_cfg  = UV_OFF;
    set_balance();
    tb.u_lib.configure();
    rail_start(ok);
    if (!ok) return;
    tb.u_lib.wr(A_OC_CFG, OC_NEVER);
    tb.u_lib.set_load(BASE_LOAD_A, 5.0, 1);
    tb.u_lib.wait_us(BALANCE_SETTLE_US);

    // Each limit LIMIT_MARGIN_A over the peak current of its phase at 120 A
    mon_start(VREF_V);
    tb.u_lib.wait_us(20.0);
    mon_on  = 0;
    limit_a = 0.0;
    for (int p = 0; p < 8; p++) begin
      limits[p] = mon_il_max_phase[p] + LIMIT_MARGIN_A;
      tb.u_lib.wr(A_OCL_BASE + addr_t'(4 * p), data_t'(limit_code(limits[p])));
      limit_a = max_real(limit_a, limits[p]);
    end
    mon_start(VREF_V);
    tb.u_lib.wait_us(20.0);
    mon_on = 0;
    truncated = 0;
    for (int p = 0; p < 8; p++) if (mon_il_max_phase[p] >= limits[p]) truncated = 1;
    $display(
        "figure: %s: limits %.1f A and below, peak phase current %.1f A at %.0f A (%.1f A from the mean and half the ripple)",
        what, limit_a, mon_il_max, BASE_LOAD_A, BASE_LOAD_A / 8.0 + half_ripple(
        period, tb.u_lib.vin));
    check(!truncated, $sformatf(
          "%s: stimulus: a phase reached its limit at %.0f A", what, BASE_LOAD_A));

    // Overload
    capacity_a = 8.0 * (BASE_LOAD_A / 8.0 + LIMIT_MARGIN_A);
    ohms = VREF_V / (OVERLOAD_FACTOR * capacity_a);
    mon_start(VREF_V);
    blend_load(BASE_LOAD_A, 0.0, 0.0, ohms,
               (OVERLOAD_FACTOR * capacity_a - BASE_LOAD_A) / LOAD_SLEW_A_PER_US);
    tb.u_lib.wait_us(hold_us - (OVERLOAD_FACTOR * capacity_a - BASE_LOAD_A) / LOAD_SLEW_A_PER_US);
    mon_on = 0;
    sag_vmin = mon_vmin;
    truncated = 1;
    for (int p = 0; p < 8; p++) if (mon_il_max_phase[p] < limits[p]) truncated = 0;
    $display(
        "figure: %s: %.2f mOhm overload (%.0f A at Vref), Vout down to %.4f V, peak phase current %.1f A",
        what, ohms * 1.0e3, VREF_V / ohms, sag_vmin, mon_il_max);
    check(truncated, $sformatf("%s: stimulus: a phase never reached its limit", what));
    check(VREF_V - sag_vmin >= SAG_MIN_V, $sformatf(
          "%s: stimulus: Vout only down to %.4f V in the overload", what, sag_vmin));

    // Back to 120 A
    il_now = mrm_plant_get("vc") / ohms;
    mon_start(VREF_V);
    fall_at = now();
    blend_load(0.0, BASE_LOAD_A, ohms, 0.0, abs_real(il_now - BASE_LOAD_A) / LOAD_SLEW_A_PER_US);
    tb.u_lib.wait_us(RECOVERY_US);
    mon_on = 0;
    overshoot_mv = (mon_vmax - VREF_V) * 1.0e3;
    recovered_us = real'(mon_last_out_at - fall_at) / CYCLES_PER_US;
    measure_if_running(what, error_text, error_mv);
    $display(
        "figure: %s: recovery overshoot %.2f mV (Vout up to %.4f V), within %.0f mV %.1f us after the fall began, mean error %s",
        what, overshoot_mv, mon_vmax, SETTLE_BAND_V * 1.0e3, recovered_us, error_text);
    check(overshoot_mv <= RECOVERY_OVERSHOOT_V * 1.0e3, $sformatf(
          "%s: recovery overshoot %.2f mV", what, overshoot_mv));
    tb.u_lib.check_no_fault(what);
    check_model(what);
    tb.u_loop.report_checker();
  endtask

  // ---------------------------------------------------------------------------
  // overload_step: unhinted 40 to 200 A step on two phases, limited per phase
  // ---------------------------------------------------------------------------
  task automatic overload_step();
    bit ok;
    real limit_a;
    real pre_mean;
    real vmin;
    real vmax;
    real overshoot_mv;
    real error_mv;
    string error_text;
    data_t status;
    logic [NPH-1:0] on_at_step;
    bit truncated;
    string what;

    what = "overload_step";
    tb.u_hint.auto_defaults(25);
    tb.u_hint.add_th[2] = int'(ADD_TH2_A * 64.0);
    for (int n = 3; n <= 8; n++) tb.u_hint.add_th[n] = int'((ADD_TH3_A + real'(n - 3)) * 64.0);
    tb.u_lib.uv_cfg = UV_OFF;
    set_balance();
    tb.u_hint.bring_up(ok);
    if (!ok) return;
    tb.u_hint.set_ctrl(1, 0);
    tb.u_lib.wr(A_OC_CFG, OC_NEVER);
    limit_a = STEP_TO_A / 8.0 + half_ripple(tb.u_lib.period, tb.u_lib.vin) + LIMIT_MARGIN_A;
    write_limits(limit_a);

    // Two phases at 40 A
    tb.u_lib.set_load(STEP_FROM_A, 5.0, 1);
    tb.u_loop.wait_switching(2, 100.0, ok);
    tb.u_hint.open_count(2, 400.0, ok);
    tb.u_lib.wait_us(20.0);
    tb.u_lib.rd(A_STATUS, status);
    check(int'(status[11:8]) == 2, $sformatf("%s: STATUS 0x%08h before the step", what, status));
    tb.u_lib.measure(10.0, pre_mean, vmin, vmax);

    // Step at 1 A/ns
    on_at_step = tb.u_dut.rank_on_full;
    mon_start(VREF_V);
    tb.u_lib.set_load(STEP_TO_A, 1000.0, 0);
    tb.u_lib.wait_us(RECOVERY_US);
    mon_on = 0;
    truncated = mon_il_max_phase[0] >= limit_a && mon_il_max_phase[1] >= limit_a;
    overshoot_mv = (mon_vmax - VREF_V) * 1.0e3;
    tb.u_lib.rd(A_STATUS, status);
    $display(
        "figure: %s: limit %.1f A per phase, %0d ranks ON at the step, Vout %.4f V before, down to %.4f V, recovery overshoot %.2f mV (Vout up to %.4f V), %0d phases switching after",
        what, limit_a, $countones(on_at_step), pre_mean, mon_vmin, overshoot_mv, mon_vmax,
        status[11:8]);
    check(truncated, $sformatf(
          "%s: stimulus: phases 0 and 1 peaked at %.1f A and %.1f A",
          what,
          mon_il_max_phase[0],
          mon_il_max_phase[1]
          ));
    check(int'(status[11:8]) == 8, $sformatf(
          "%s: %0d phases switching after the step", what, status[11:8]));
    check(overshoot_mv <= RECOVERY_OVERSHOOT_V * 1.0e3, $sformatf(
          "%s: recovery overshoot %.2f mV", what, overshoot_mv));
    measure_if_running(what, error_text, error_mv);
    $display("figure: %s: mean error %s at %.0f A after the recovery", what, error_text, STEP_TO_A);
    tb.u_lib.check_no_fault(what);
    check_model(what);
    tb.u_loop.report_checker();
  endtask

  // ---------------------------------------------------------------------------
  // spread_nobal: phase current spread with the balance loop off
  // ---------------------------------------------------------------------------
  bit     share_on = 0;
  real    share_sum    [NPH];
  longint share_count;

  always @(posedge i_clk) begin : share_sampler
    if (share_on) begin
      for (int p = 0; p < NPH; p++) share_sum[p] += mrm_plant_get(tb.u_lib.il_name[p]);
      share_count++;
    end
  end

  task automatic measure_spread(input real load, output real worst, output real limit);
    real il[NPH];
    real inv_dcr[NPH];
    real mean;
    real inv_mean;
    real dev;
    real dcr_dev;
    real dcr_worst;
    for (int p = 0; p < NPH; p++) share_sum[p] = 0.0;
    share_count = 0;
    share_on = 1;
    tb.u_lib.wait_us(SPREAD_WINDOW_US);
    share_on = 0;
    mean = 0.0;
    inv_mean = 0.0;
    for (int p = 0; p < NPH; p++) begin
      il[p] = share_sum[p] / real'(share_count);
      inv_dcr[p] = 1.0 / mrm_plant_get($sformatf("dcr%0d", p));
      mean += il[p] / NPH;
      inv_mean += inv_dcr[p] / NPH;
    end

    // Same mean switch-node voltage on every phase: each current goes as 1 / DCR
    worst = 0.0;
    dcr_worst = 0.0;
    for (int p = 0; p < NPH; p++) begin
      dev = (il[p] - mean) / mean * 100.0;
      dcr_dev = (inv_dcr[p] / inv_mean - 1.0) * 100.0;
      $display(
          "figure: spread at %.0f A: phase %0d slot %0d DCR %.4f mOhm: %.3f A, %.2f %% from the mean, %.2f %% by DCR, rest %.3f A",
          load, p, tb.u_dut.slot[p], 1.0e3 / inv_dcr[p], il[p], dev, dcr_dev,
          (dev - dcr_dev) * mean / 100.0);
      worst = max_real(worst, abs_real(dev));
      dcr_worst = max_real(dcr_worst, abs_real(dcr_dev));
    end
    limit = dcr_worst + SPREAD_ALLOWANCE_A / mean * 100.0;
    $display(
        "figure: spread at %.0f A with the balance loop off: per-phase mean %.3f A, worst %.2f %% (limit %.2f %%, DCR term %.2f %%)",
        load, mean, worst, limit, dcr_worst);
  endtask

  task automatic spread_nobal();
    bit ok;
    real loads[$];
    real worst;
    real limit;
    data_t data;

    tb.u_lib.set_defaults();
    tb.u_lib.n_phase = 8;
    tb.u_loop.arg_list("LOADS", "120,240", loads);
    tb.u_hint.inject_mismatch();
    tb.u_lib.configure();
    rail_start(ok);
    if (!ok) return;
    tb.u_lib.calibrate_imon(24.0, 160.0);
    tb.u_lib.rd(A_BAL_GAIN, data);
    check(data == 0, $sformatf("BAL_GAIN 0x%08h, expected the balance loop off", data));
    foreach (loads[k]) begin
      tb.u_lib.set_load(loads[k], 5.0, 1);
      tb.u_lib.wait_us(SPREAD_HOLD_US);
      measure_spread(loads[k], worst, limit);
      check(worst <= limit, $sformatf(
            "phase current %.2f %% from the per-phase mean at %.0f A with the balance loop off, limit %.2f %%",
            worst,
            loads[k],
            limit
            ));
    end
    tb.u_lib.check_no_fault("end of spread_nobal");
    tb.u_loop.report_checker();
  endtask

  // ---------------------------------------------------------------------------
  // edge_settings: balance and fast-path settings at the edges of their range
  // ---------------------------------------------------------------------------
  localparam real EDGE_VIN = 13.2;
  localparam real EDGE_LOW_A = 120.0;
  localparam real EDGE_HIGH_A = 240.0;
  localparam real EDGE_SETTLE_US = 300.0;
  localparam int EDGE_WINDOWS = 10;
  localparam real EDGE_SUB_US = 10.0;

  // Ten LSB of the error ADC. The switching ripple of eight phases is far below it.
  localparam real VOUT_RIPPLE_LIMIT_V = 0.005;

  // Settled at a steady load: Vout ripple, trim variation, the mean error and
  // fast-path rises are checked. A balance loop that oscillates into its limits
  // varies its trims by at least the rms of a sine that reaches them, so the
  // bound is BAL_LIM / sqrt(2). The swing of each phase's share over
  // EDGE_WINDOWS sub-windows is reported only.
  task automatic edge_steady(input string what, input int bal_lim);
    real mean;
    real share_pct;
    real share_lo[NPH];
    real share_hi[NPH];
    real share_swing;
    real error_mv;
    string error_text;
    int trim_swing;
    real trim_mean;
    real trim_sd;

    for (int p = 0; p < NPH; p++) begin
      share_lo[p] = 1.0e9;
      share_hi[p] = -1.0e9;
    end
    mon_start(VREF_V);
    for (int w = 0; w < EDGE_WINDOWS; w++) begin
      mon_clear_sums();
      tb.u_lib.wait_us(EDGE_SUB_US);
      mean = 0.0;
      for (int p = 0; p < NPH; p++) mean += mon_il_sum[p] / real'(mon_samples) / NPH;
      for (int p = 0; p < NPH; p++) begin
        share_pct = (mon_il_sum[p] / real'(mon_samples) - mean) / mean * 100.0;
        if (share_pct < share_lo[p]) share_lo[p] = share_pct;
        if (share_pct > share_hi[p]) share_hi[p] = share_pct;
      end
    end
    mon_on      = 0;
    share_swing = 0.0;
    trim_swing  = 0;
    trim_sd     = 0.0;
    for (int p = 0; p < NPH; p++) begin
      share_swing = max_real(share_swing, share_hi[p] - share_lo[p]);
      if (mon_trim_max[p] - mon_trim_min[p] > trim_swing)
        trim_swing = mon_trim_max[p] - mon_trim_min[p];
      trim_mean = mon_trim_sum[p] / real'(mon_trim_count);
      trim_sd = max_real(
          trim_sd,
          $sqrt(
              max_real(mon_trim_sq[p] / real'(mon_trim_count) - trim_mean * trim_mean, 0.0))
      );
    end
    $display(
        "figure: %s: Vout ripple %.2f mV p-p, trims %.1f LSB rms at most, %0d LSB p-p (BAL_LIM %0d), share swing %.2f %%, %0d fast-path rises",
        what, (mon_vmax - mon_vmin) * 1.0e3, trim_sd, trim_swing, bal_lim, share_swing,
        mon_fast_rises);
    check(mon_vmax - mon_vmin <= VOUT_RIPPLE_LIMIT_V, $sformatf(
          "%s: Vout ripple %.2f mV p-p", what, (mon_vmax - mon_vmin) * 1.0e3));
    check(trim_sd <= real'(bal_lim) / $sqrt(2.0), $sformatf(
          "%s: trims vary by %.1f LSB rms, as much as an oscillation into BAL_LIM %0d",
          what,
          trim_sd,
          bal_lim
          ));
    check(mon_fast_rises == 0, $sformatf(
          "%s: fast path rose %0d times at a steady load", what, mon_fast_rises));
    measure_if_running(what, error_text, error_mv);
    $display("figure: %s: mean error %s", what, error_text);
  endtask

  // Load step at 1 A/ns, then the time until Vout stays in the band
  bit release_checks = 0;

  task automatic edge_step(input string what, input real amps);
    longint step_at;
    longint deadline;
    bit settled;
    real from;
    from = mrm_plant_get("iload");
    mon_start(VREF_V);
    step_at = now();
    tb.u_lib.set_load(amps, 1000.0, 0);
    deadline = step_at + longint'(EDGE_SETTLE_US * CYCLES_PER_US);
    settled  = 0;
    while (!settled && now() < deadline) begin
      tb.u_lib.wait_cycles(100);
      settled = us_since(mon_last_out_at) >= SETTLE_HOLD_US;
    end
    mon_on = 0;
    $display(
        "figure: %s: Vout %.4f..%.4f V, settled within %.0f mV %.1f us after the step, %0d fast-path rises",
        what, mon_vmin, mon_vmax, SETTLE_BAND_V * 1.0e3,
        real'(mon_last_out_at - step_at) / CYCLES_PER_US, mon_fast_rises);

    // Release checks of the release lines
    if (release_checks && amps < from) begin
      $display("figure: %s: release overshoot %.1f mV over Vref, OV_TH %0d, rail cause 0x%0h",
               what, (mon_vmax - VREF_V) * 1.0e3, tb.u_lib.ov_cfg & 'h3FF, tb.u_dut.rail_cause);
      check(mon_fast_rises == 0, $sformatf(
            "%s: %0d fast-path entries after the release", what, mon_fast_rises));
      check(!tb.u_dut.rail_cause[0], $sformatf(
            "%s: OV after the release, Vout peak %.4f V", what, mon_vmax));
    end
    check(settled, $sformatf(
          "%s: Vout not within %.0f mV for %.0f us by %.0f us after the step",
          what,
          SETTLE_BAND_V * 1.0e3,
          SETTLE_HOLD_US,
          EDGE_SETTLE_US
          ));
  endtask

  task automatic edge_settings();
    bit ok;
    int kp;
    int ki;
    int lim;
    int max_on;
    int holdoff;
    real loads[3];
    int avg_shift;
    int entries;
    string what;

    tb.u_lib.set_defaults();
    tb.u_lib.n_phase = 8;
    tb.u_lib.vin = tb.u_loop.arg_real("VIN", EDGE_VIN);
    tb.u_lib.period = tb.u_loop.arg_int("PERIOD", 360);
    kp = tb.u_loop.arg_int("BAL_KP", 0);
    ki = tb.u_loop.arg_int("BAL_KI", 0);
    lim = tb.u_loop.arg_int("BAL_LIM", 0);
    max_on = tb.u_loop.arg_int("FP_MAX_ON", tb.u_lib.fp_time & 'hFFFF);
    holdoff = tb.u_loop.arg_int("FP_HOLDOFF", tb.u_lib.fp_time >> 16);
    tb.u_lib.bal_gain = (ki << 16) | kp;
    tb.u_lib.bal_lim = lim;
    tb.u_lib.fp_entry = tb.u_loop.arg_int("FP_ENTRY", 'hFFFF);
    tb.u_lib.fp_exit = tb.u_loop.arg_int("FP_EXIT", 0);
    tb.u_lib.fp_slope = tb.u_loop.arg_int("FP_SLOPE", 'hFFFF);
    tb.u_lib.slope_en = tb.u_loop.arg_int("SLOPE_EN", 0) != 0;
    tb.u_lib.fp_time = (holdoff << 16) | max_on;
    release_checks = tb.u_loop.arg_int("RELEASE_CHECKS", 0) != 0;

    // The ranges assume this AVG_SHIFT, so the sense checker's average checks stop
    avg_shift = tb.u_loop.arg_int("AVG_SHIFT", avg_shift_for(tb.u_lib.period));
    set_avg_shift(avg_shift);
    what = $sformatf(
        "edge P %0d, AVG_SHIFT %0d, BAL_KP %0d BAL_KI %0d BAL_LIM %0d, FP_ENTRY %0d FP_EXIT %0d FP_SLOPE %0d SLOPE_EN %0d FP_MAX_ON %0d FP_HOLDOFF %0d",
        tb.u_lib.period,
        avg_shift,
        kp,
        ki,
        lim,
        tb.u_lib.fp_entry,
        tb.u_lib.fp_exit,
        tb.u_lib.fp_slope,
        tb.u_lib.slope_en,
        max_on,
        holdoff
    );
    $display("%s", what);
    tb.u_hint.inject_mismatch();
    tb.u_lib.configure();
    rail_start(ok);
    if (!ok) return;
    tb.u_lib.calibrate_imon(24.0, 160.0);

    tb.u_lib.set_load(EDGE_LOW_A, 5.0, 1);
    tb.u_lib.wait_us(BALANCE_SETTLE_US);
    // Steady, step up, steady, step down, steady, ending at a rail trip
    loads[0] = EDGE_LOW_A;
    loads[1] = EDGE_HIGH_A;
    loads[2] = EDGE_LOW_A;
    for (int k = 0; k < 3 && !rail_stopped(); k++) begin
      tb.u_light.trace_start($sformatf("edge to %.0f A", loads[k]));
      if (k > 0) edge_step($sformatf("edge step %.0f to %.0f A", loads[k-1], loads[k]), loads[k]);
      if (!rail_stopped()) edge_steady($sformatf("edge at %.0f A", loads[k]), lim);
      tb.u_light.trace_stop(entries);
    end
    tb.u_lib.check_no_fault("end of edge_settings");
    check_model("edge_settings");
    tb.u_loop.report_checker();
  endtask

  // ---------------------------------------------------------------------------
  // rl3_prebias: one phase, skipping off, 1 A, started from 0.8 V
  // ---------------------------------------------------------------------------
  localparam real RL3_PREBIAS_V = 0.8;
  localparam real RL3_LOAD_A = 1.0;
  localparam real RL3_WATCH_US = 300.0;
  localparam real SS_TIMEOUT_US = 1638.4;
  localparam int  RAIL_CAUSE_OV = 0;

  // Both fast-path triggers on, as in the release tests
  task automatic fast_path_on();
    int settle_count;
    settle_count        = (tb.u_lib.period <= 360) ? 10 : 25;
    tb.u_lib.fp_entry   = 2560;
    tb.u_lib.fp_exit    = 640;
    tb.u_lib.fp_slope   = 192;
    tb.u_lib.slope_en   = 1;
    tb.u_lib.fp_time    = (32 << 16) | 2;
    tb.u_lib.fp_settle  = (settle_count << 16) | 256;
  endtask

  // Fresh block and plant for one start
  task automatic fresh_start(input int index);
    tb.u_lib.hold_reset();
    tb.u_lib.wait_cycles(4);
    mrm_plant_init(tb.seed * 1000 + index);
    tb.u_lib.reset_dut(8);
  endtask

  task automatic rl3_prebias();
    bit ok;
    longint rail_at;
    longint deadline;
    real closed_us;
    real valley_a;
    string what;

    tb.u_lib.set_defaults();
    tb.u_lib.n_phase   = 1;
    tb.u_lib.populated = 'h1;
    tb.u_lib.period    = tb.u_loop.arg_int("PERIOD", 900);
    tb.u_lib.vin       = tb.u_loop.arg_real("VIN", 13.2);
    tb.u_lib.skip_en   = 0;
    tb.u_lib.zc_th     = ZC_TH_QUARTER_A;
    fast_path_on();
    what = $sformatf("rl3_prebias P %0d, Vin %.1f V, 1 ph, %.1f A from %.2f V, skip off",
                     tb.u_lib.period, tb.u_lib.vin, RL3_LOAD_A, RL3_PREBIAS_V);
    tb.u_lib.configure();
    write_limits(PHASE_LIMIT_A);
    wait_vin_seen();

    while (!tb.u_dut.duty_valid) @(posedge i_clk);
    mrm_plant_set("vc", RL3_PREBIAS_V);
    mrm_plant_set("rload", VREF_V / RL3_LOAD_A);
    mon_start(VREF_V);
    rail_at = now();
    tb.u_axi.zero_delay = 1;
    tb.u_lib.wr(A_CTRL, tb.u_lib.ctrl_word(1));
    tb.u_axi.zero_delay = 0;

    // Soft start, then the watch in forced conduction
    deadline = rail_at + longint'((SS_TIMEOUT_US + 100.0) * CYCLES_PER_US);
    while (mon_closed_at < 0 && !rail_stopped() && now() < deadline) tb.u_lib.wait_cycles(100);
    ok = mon_closed_at >= 0;
    closed_us = ok ? real'(mon_closed_at - rail_at) / CYCLES_PER_US : -1.0;
    if (ok) tb.u_lib.wait_us(RL3_WATCH_US);
    mon_on = 0;

    valley_a = RL3_LOAD_A - half_ripple(tb.u_lib.period, tb.u_lib.vin);
    $display(
        "figure: %s: closed %.1f us after RAIL_EN, peak %.4f V, lowest phase current in diode emulation with Vout over target %.2f A, lowest phase current after release %.2f A (normal valley %.2f A), Vout within %.2f mV of target after release, %0d fast-path entries, rail cause 0x%0h",
        what, closed_us, mon_vmax, mon_sink_min, mon_forced_il_min, valley_a,
        mon_release_dev * 1.0e3, mon_fast_rises, tb.u_dut.rail_cause);
    check(ok, $sformatf("%s: loop not CLOSED within %.0f us", what, SS_TIMEOUT_US + 100.0));
    check(mon_forced_il_min >= valley_a - SINK_LIMIT_A, $sformatf(
          "%s: phase current down to %.2f A after release, normal valley %.2f A",
          what,
          mon_forced_il_min,
          valley_a
          ));
    check(mon_sink_min >= -SINK_LIMIT_A, $sformatf(
          "%s: a phase sank %.2f A in diode emulation with Vout over its target",
          what,
          -mon_sink_min
          ));
    check(mon_fast_rises == 0, $sformatf("%s: %0d fast-path entries", what, mon_fast_rises));
    check(!tb.u_dut.rail_cause[RAIL_CAUSE_OV], $sformatf("%s: OV, Vout peak %.4f V", what, mon_vmax));
    tb.u_lib.check_no_fault(what);
    check_model(what);
    tb.u_loop.report_checker();
  endtask

  // ---------------------------------------------------------------------------
  // ss_noload: starts at no load end soft start before SS_TIMEOUT
  // ---------------------------------------------------------------------------
  task automatic ss_noload();
    int counts[2] = '{1, 8};
    int index;
    bit ok;
    longint rail_at;
    longint deadline;
    real closed_us;
    data_t margin;
    string what;

    index = 0;
    foreach (counts[c])
      for (int skip = 0; skip <= 1; skip++) begin
        fresh_start(index);
        tb.u_lib.set_defaults();
        tb.u_lib.n_phase   = counts[c];
        tb.u_lib.populated = (1 << counts[c]) - 1;
        tb.u_lib.period    = tb.u_loop.arg_int("PERIOD", 900);
        tb.u_lib.vin       = tb.u_loop.arg_real("VIN", 12.0);
        tb.u_lib.skip_en   = skip[0];
        tb.u_lib.zc_th     = ZC_TH_QUARTER_A;
        tb.u_lib.configure();
        tb.u_lib.rd(A_SKIP_MARGIN, margin);
        what = $sformatf("ss_noload %0d: %0d ph, P %0d, Vin %.1f V, skip %0d, SKIP_MARGIN %0d",
                         index, counts[c], tb.u_lib.period, tb.u_lib.vin, skip, margin[11:0]);
        check(margin[11:0] == 12'(RST_SKIP_MARGIN), $sformatf(
              "%s: stimulus: SKIP_MARGIN %0d, not its reset value", what, margin[11:0]));
        wait_vin_seen();
        while (!tb.u_dut.duty_valid) @(posedge i_clk);
        mrm_plant_set("rload", 0.0);
        tb.u_lib.set_load(0.0, 1000.0, 0);
        mon_start(VREF_V);
        rail_at = now();
        tb.u_axi.zero_delay = 1;
        tb.u_lib.wr(A_CTRL, tb.u_lib.ctrl_word(1));
        tb.u_axi.zero_delay = 0;
        deadline = rail_at + longint'((SS_TIMEOUT_US + 100.0) * CYCLES_PER_US);
        while (mon_closed_at < 0 && !rail_stopped() && now() < deadline)
          tb.u_lib.wait_cycles(100);
        ok = mon_closed_at >= 0;
        closed_us = ok ? real'(mon_closed_at - rail_at) / CYCLES_PER_US : -1.0;
        if (ok) tb.u_lib.wait_us(50.0);
        mon_on = 0;
        $display(
            "figure: %s: closed %.1f us after RAIL_EN (SS_TIMEOUT %.1f us), peak %.4f V, rail cause 0x%0h",
            what, closed_us, SS_TIMEOUT_US, mon_vmax, tb.u_dut.rail_cause);
        check(ok && closed_us < SS_TIMEOUT_US, $sformatf(
              "%s: soft start not done before its timeout (closed %.1f us, rail cause 0x%0h)",
              what,
              closed_us,
              tb.u_dut.rail_cause
              ));
        tb.u_lib.check_no_fault(what);
        check_model(what);
        index++;
      end
    tb.u_loop.report_checker();
  endtask

  // ---------------------------------------------------------------------------
  // fp_exit: with the load line on, a step enters and FP_EXIT ends the pulse
  // ---------------------------------------------------------------------------
  localparam int FP_EXIT_ENTRY = 2560;
  localparam int FP_EXIT_EXIT = 1280;
  localparam int FP_EXIT_MAX_ON = 4;
  localparam real FP_EXIT_FROM_A = 40.0;
  localparam real FP_EXIT_TO_A = 200.0;
  localparam int RLL_0P2_MOHM = 205;

  task automatic fp_exit();
    bit ok;
    longint updates_r;
    longint updates;
    longint deadline;
    int entered;
    int exited;
    int active_updates;
    int e;
    int fp_state;
    int e_entry;
    int e_exit;
    real sp_entry;
    real vout_entry;
    real vout_exit;
    string what;

    tb.u_lib.set_defaults();
    tb.u_lib.n_phase  = 8;
    tb.u_lib.period   = tb.u_loop.arg_int("PERIOD", 360);
    tb.u_lib.vin      = tb.u_loop.arg_real("VIN", 13.2);
    tb.u_lib.ll_en    = 1;
    tb.u_lib.rll      = RLL_0P2_MOHM | (tb.u_loop.arg_int("LL_K", 0) << 16);
    tb.u_lib.fp_entry = FP_EXIT_ENTRY;
    tb.u_lib.fp_exit  = FP_EXIT_EXIT;
    tb.u_lib.fp_time  = (32 << 16) | FP_EXIT_MAX_ON;
    what = $sformatf("fp_exit P %0d, Vin %.1f V, RLL 0x%05h, FP_ENTRY %0d FP_EXIT %0d FP_MAX_ON %0d",
                     tb.u_lib.period, tb.u_lib.vin, tb.u_lib.rll, FP_EXIT_ENTRY, FP_EXIT_EXIT,
                     FP_EXIT_MAX_ON);
    $display("%s", what);
    tb.u_lib.configure();
    rail_start(ok);
    if (!ok) return;
    mon_start(VREF_V);
    tb.u_lib.set_load(FP_EXIT_FROM_A, 5.0, 1);
    tb.u_lib.wait_us(200.0);
    mon_on = 0;
    check(mon_fast_rises == 0 && !tb.u_dut.fast, $sformatf(
          "%s: stimulus: %0d fast-path entries before the step", what, mon_fast_rises));

    // Step, then follow the fast path update by update
    mon_start(VREF_V);
    tb.u_lib.set_load(FP_EXIT_TO_A, 1000.0, 0);
    deadline       = now() + longint'(50.0 * CYCLES_PER_US);
    updates_r      = mrm_ref_comp_get("updates");
    entered        = 0;
    exited         = 0;
    active_updates = 0;
    e_entry        = 0;
    e_exit         = 0;
    while (!exited && now() < deadline) begin
      @(posedge i_clk);
      updates = mrm_ref_comp_get("updates");
      if (updates == updates_r) continue;
      updates_r = updates;
      e         = int'(mrm_ref_comp_get("e"));
      fp_state  = int'(mrm_ref_comp_get("fp_state"));
      if (!entered && fp_state == 1) begin
        entered    = 1;
        e_entry    = e;
        vout_entry = mrm_plant_get("vout");
        sp_entry   = VREF_V - real'(mrm_ref_comp_get("droop")) / 128.0 * 1.0e-3;
      end else if (entered && fp_state == 1) begin
        active_updates++;
      end else if (entered) begin
        active_updates++;
        exited    = 1;
        e_exit    = e;
        vout_exit = mrm_plant_get("vout");
      end
    end
    tb.u_lib.wait_us(100.0);
    mon_on = 0;
    $display(
        "figure: %s: entry at e %0d (Vout %.4f V, %.2f mV under the setpoint %.4f V of the droop), exit after %0d updates at e %0d (Vout %.4f V), Vout min %.4f V, %0d entries",
        what, e_entry, vout_entry, (sp_entry - vout_entry) * 1.0e3, sp_entry, active_updates,
        e_exit, vout_exit, mon_vmin, mon_fast_rises);
    check(entered, $sformatf("%s: no fast-path entry on the step", what));
    check(exited && e_exit < FP_EXIT_EXIT && active_updates < FP_EXIT_MAX_ON, $sformatf(
          "%s: the pulse did not end by FP_EXIT (exit %0d after %0d updates, e %0d)",
          what,
          exited,
          active_updates,
          e_exit
          ));
    check(vout_entry < sp_entry, $sformatf(
          "%s: entry with Vout %.4f V above the setpoint %.4f V of the droop", what, vout_entry,
          sp_entry));
    check(mon_fast_rises == 1, $sformatf("%s: %0d entries on one step", what, mon_fast_rises));
    tb.u_lib.check_no_fault(what);
    check_model(what);
    tb.u_loop.report_checker();
  endtask

  // ---------------------------------------------------------------------------
  // ramp_nobal: phase current ramps out and in with the balance loop off
  // ---------------------------------------------------------------------------
  // The limit is the Block Specification's, section 8.6: over each period of a
  // ramp the mean current of the phase lies within RAMP_TOLERANCE x I0 of the
  // mean of the linear ramp over that period. Periods are counted in whole
  // periods P from the phase's first period start in the ramp.
  localparam real RAMP_TOLERANCE = 0.25;
  localparam int  RAMP_OUT_PERIODS = 8;
  localparam int  RAMP_IN_PERIODS = 7;
  localparam int  RAMP_PHASE = 7;
  localparam int  RAMP_WINDOWS = 10;

  bit     ramp_on = 0;
  longint ramp_origin;
  real    ramp_sum   [RAMP_WINDOWS + 1];
  real    ramp_total [RAMP_WINDOWS + 1];
  longint ramp_count [RAMP_WINDOWS + 1];
  real    ramp_last_sum;
  real    ramp_last_total;
  longint ramp_last_count;
  real    ramp_prev_mean;

  // Per-period sums of the ramping phase and of all phases, from the origin on,
  // and over the phase's own period before it
  always @(posedge i_clk) begin : ramp_sampler
    real il;
    real total;
    int  window;
    if (ramp_on) begin
      il = mrm_plant_get(tb.u_lib.il_name[RAMP_PHASE]);
      total = 0.0;
      for (int p = 0; p < NPH; p++) total += mrm_plant_get(tb.u_lib.il_name[p]);
      if (ramp_origin < 0) begin
        if (tb.u_dut.period_start[RAMP_PHASE]) begin
          ramp_prev_mean  = (ramp_last_count > 0) ? ramp_last_sum / real'(ramp_last_count) : 0.0;
          ramp_last_sum   = 0.0;
          ramp_last_total = 0.0;
          ramp_last_count = 0;
        end
        ramp_last_sum += il;
        ramp_last_total += total;
        ramp_last_count++;
      end else begin
        window = int'((now() - ramp_origin) / longint'(tb.u_lib.period));
        if (window <= RAMP_WINDOWS) begin
          ramp_sum[window] += il;
          ramp_total[window] += total;
          ramp_count[window]++;
        end
      end
    end
  end

  // The mean of the period before the origin is taken from whole periods only,
  // so the sums restart at every period start of the phase
  task automatic ramp_clear();
    ramp_origin     = -1;
    ramp_last_sum   = 0.0;
    ramp_last_total = 0.0;
    ramp_last_count = 0;
    ramp_prev_mean  = 0.0;
    for (int k = 0; k <= RAMP_WINDOWS; k++) begin
      ramp_sum[k]   = 0.0;
      ramp_total[k] = 0.0;
      ramp_count[k] = 0;
    end
  endtask

  // Wait for the first period start of the phase in a state, and take it as
  // the origin of the windows
  task automatic ramp_wait_start(input int state, input real timeout_us, output bit ok);
    longint deadline;
    deadline = now() + longint'(timeout_us * CYCLES_PER_US);
    ok = 0;
    while (!ok && now() < deadline) begin
      @(posedge i_clk);
      if (tb.u_dut.period_start[RAMP_PHASE] &&
          int'(tb.u_dut.phase_state[RAMP_PHASE]) == state) begin
        ramp_origin = now();
        ok = 1;
      end
    end
  endtask

  function automatic real window_mean(input int k);
    return (ramp_count[k] > 0) ? ramp_sum[k] / real'(ramp_count[k]) : 0.0;
  endfunction

  // Mean per-phase current of all switching phases over a window
  function automatic real window_share(input int k, input int phases);
    return (ramp_count[k] > 0) ? ramp_total[k] / real'(ramp_count[k]) / real'(phases) : 0.0;
  endfunction

  task automatic ramp_check(input string what, input real i0, input int periods, input bit rising);
    real linear;
    real mean;
    real worst;
    string text;
    worst = 0.0;
    text  = "";
    for (int k = 0; k < periods; k++) begin
      linear = rising ? i0 * (real'(k) + 0.5) / real'(periods) :
          i0 * (1.0 - (real'(k) + 0.5) / real'(periods));
      mean = window_mean(k);
      text = {text, $sformatf(" %.2f/%.2f", mean, linear)};
      worst = max_real(worst, abs_real(mean - linear));
      check(abs_real(mean - linear) <= RAMP_TOLERANCE * abs_real(i0), $sformatf(
            "%s: period %0d mean %.2f A, linear ramp %.2f A, I0 %.2f A",
            what,
            k + 1,
            mean,
            linear,
            i0
            ));
    end
    $display("figure: %s: I0 %.2f A, per-period mean/linear (A)%s, worst %.2f A (%.1f %% of I0)",
             what, i0, text, worst, worst / abs_real(i0) * 100.0);
  endtask

  task automatic ramp_nobal();
    bit ok;
    real load;
    real i0;
    data_t data;
    string what;

    tb.u_lib.set_defaults();
    tb.u_lib.n_phase = 8;
    tb.u_lib.period  = tb.u_loop.arg_int("PERIOD", 360);
    tb.u_lib.vin     = tb.u_loop.arg_real("VIN", 12.0);
    load             = tb.u_loop.arg_real("LOAD", 120.0);
    what = $sformatf("ramp_nobal P %0d, Vin %.1f V, %.0f A", tb.u_lib.period, tb.u_lib.vin, load);
    tb.u_lib.configure();
    rail_start(ok);
    if (!ok) return;
    tb.u_lib.rd(A_BAL_GAIN, data);
    check(data == 0, $sformatf("%s: BAL_GAIN 0x%08h, expected the balance loop off", what, data));
    tb.u_lib.set_load(load, 5.0, 1);
    tb.u_lib.wait_us(300.0);

    // Shed the highest rank
    ramp_clear();
    ramp_on = 1;
    tb.u_lib.wait_cycles(longint'(2 * tb.u_lib.period));
    tb.u_lib.wr(A_PHASE_CFG, data_t'((tb.u_lib.populated << 8) | (tb.u_lib.n_min << 4) | 7));
    ramp_wait_start(PH_RAMP_OUT, 50.0, ok);
    check(ok, $sformatf("%s: phase %0d not in RAMP_OUT within 50 us of the shed", what, RAMP_PHASE));
    i0 = ramp_prev_mean;
    if (ok) tb.u_lib.wait_cycles(longint'(tb.u_lib.period) * (RAMP_WINDOWS + 1));
    ramp_on = 0;
    if (ok) ramp_check($sformatf("%s, ramp out", what), i0, RAMP_OUT_PERIODS, 0);
    tb.u_lib.wait_us(300.0);

    // Add it back
    ramp_clear();
    ramp_on = 1;
    tb.u_lib.wr(A_PHASE_CFG, data_t'((tb.u_lib.populated << 8) | (tb.u_lib.n_min << 4) | 8));
    ramp_wait_start(PH_RAMP_IN, 100.0, ok);
    check(ok, $sformatf("%s: phase %0d not in RAMP_IN within 100 us of the add", what, RAMP_PHASE));
    if (ok) tb.u_lib.wait_cycles(longint'(tb.u_lib.period) * (RAMP_WINDOWS + 1));
    ramp_on = 0;
    i0 = window_share(RAMP_IN_PERIODS, 8);
    if (ok) ramp_check($sformatf("%s, ramp in", what), i0, RAMP_IN_PERIODS, 1);
    tb.u_lib.check_no_fault(what);
    check_model(what);
    tb.u_loop.report_checker();
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  task automatic run(input string name);
    case (name)
      "startup":           startup();
      "overload_recovery": overload_recovery();
      "overload_step":     overload_step();
      "spread_nobal":      spread_nobal();
      "edge_settings":     edge_settings();
      "rl3_prebias":       rl3_prebias();
      "ss_noload":         ss_noload();
      "fp_exit":           fp_exit();
      "ramp_nobal":        ramp_nobal();
      default:             check(0, $sformatf("unknown start-up test %s", name));
    endcase
  endtask

endmodule
