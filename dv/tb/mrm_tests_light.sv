// =============================================================================
// mrm_tests_light.sv : light-load pulse and fast-path release tests
// =============================================================================

module mrm_tests_light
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
  localparam real RAIL_UP_US = 800.0;
  localparam int ZC_TH_QUARTER_A = 16;
  localparam int RLL_0P2_MOHM = 205;

  // ---------------------------------------------------------------------------
  // Fast-path settings and figures
  // ---------------------------------------------------------------------------
  // Both triggers on, at the settings that cycled before the settle count
  localparam int FP_ENTRY_BOTH = 2560;
  localparam int FP_EXIT_BOTH = 640;
  localparam int FP_SLOPE_BOTH = 192;
  localparam int FP_MAX_ON_BOTH = 2;
  localparam int FP_HOLDOFF_BOTH = 32;
  localparam int SETTLE_BAND_DEFAULT = 256;

  localparam real RELEASE_HIGH_A = 240.0;
  localparam real STEP_FROM_A = 40.0;
  localparam real STEP_TO_A = 200.0;
  localparam real EDGE_SLEW_A_PER_US = 1000.0;
  localparam real SLOW_SLEW_A_PER_US = 5.0;
  localparam real LOAD_SETTLE_US = 200.0;
  localparam real RELEASE_WATCH_US = 300.0;
  localparam real STEP_WATCH_US = 20.0;
  localparam int STEP_SAMPLES_MAX = 2;
  localparam int STEP_ENTRY_CYCLES_MAX = 6;

  // Every release runs at the reset OV threshold (Test Plan, section 7.2.1)
  localparam int RAIL_CAUSE_OV = 0;
  localparam int OV_TH_MASK            = 'h3FF;

  // ---------------------------------------------------------------------------
  // Light-load settings and limits
  // ---------------------------------------------------------------------------
  localparam int BAL_KP = 832;
  localparam int BAL_KI = 4096;
  localparam int BAL_LIM = 64;
  localparam real SHARE_LIMIT_PCT = 3.0;
  localparam real SHARE_WINDOW_US = 100.0;
  localparam real ADD_AT_A = 130.0;
  localparam real LIGHT_START_A = 5.0;
  localparam real RISE_SLEW_A_PER_US = 1.0;
  localparam real BALANCE_SETTLE_US = 200.0;
  localparam real PER_PHASE_A = 5.0;
  localparam int FIRE_WINDOWS = 10;
  localparam real FIRE_WINDOW_US = 20.0;

  function automatic longint now();
    return tb.cycle;
  endfunction

  function automatic int cycles(input real us);
    return int'(us * CYCLES_PER_US);
  endfunction

  // AVG_SHIFT from 8 x 2^AVG_SHIFT >= 2 P (Block Specification, section 8.7)
  function automatic int avg_shift_for(input int period);
    int shift;
    shift = 6;
    while (8 * (1 << shift) < 2 * period) shift++;
    return shift;
  endfunction

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  int unsigned fast_rises = 0;
  int unsigned samples = 0;
  int unsigned output_skips[NPH];
  int unsigned pulses[NPH];
  bit          share_on = 0;
  real         share_sum[NPH];
  longint      share_count;
  real         vout_min;
  real         vout_max;
  logic        fast_r = 1'b0;
  pwm_e        pwm_r[NPH];
  longint      strobe_at = -1;
  longint      entry_latency = -1;

  initial
    for (int p = 0; p < NPH; p++) begin
      output_skips[p] = 0;
      pulses[p]       = 0;
      pwm_r[p]        = PWM_TRI;
    end

  always @(posedge i_clk) begin
    real v;
    if (tb.u_dut.fast && !fast_r) begin
      fast_rises++;
      entry_latency = (strobe_at >= 0) ? now() - strobe_at : -1;
    end
    fast_r = tb.u_dut.fast;
    if (tb.i_verr_valid) begin
      samples++;
      strobe_at = now();
    end
    v = mrm_plant_get("vout");
    if (v < vout_min) vout_min = v;
    if (v > vout_max) vout_max = v;
    for (int p = 0; p < NPH; p++) begin
      if (tb.u_dut.u_dpwm.o_output_skip[p]) output_skips[p]++;
      if (tb.o_pwm[p] == PWM_HIGH && pwm_r[p] != PWM_HIGH) pulses[p]++;
      pwm_r[p] = tb.o_pwm[p];
      if (share_on) share_sum[p] += mrm_plant_get(tb.u_lib.il_name[p]);
    end
    if (share_on) share_count++;
  end

  task automatic vout_reset();
    vout_min = 1.0e9;
    vout_max = -1.0e9;
  endtask

  // ---------------------------------------------------------------------------
  // Fast-path entry trace
  // ---------------------------------------------------------------------------
  // Each entry is printed with the updates around it. The setpoint is taken
  // from the model's droop, and the load line from the plant's load current,
  // so that an entry made by a droop ahead of the output can be told from a
  // real undershoot.
  localparam int TRACE_BEFORE = 4;
  localparam int TRACE_AFTER = 2;
  localparam int TRACE_FULL_ENTRIES = 2;
  localparam int TRACE_ENTRY_LINES = 8;
  localparam int TRACE_STRIDE = 10;
  localparam int TRACE_SPAN = 400;
  localparam real E_LSB_MV = 1.0 / 128.0;

  typedef struct {
    real time_us;
    int  e;
    int  droop;
    int  slope;
    int  armed;
    int  settle;
    int  fast;
    int  u;
    int  integ;
    int  duty;
    int  low;
    real vout;
    real il_total;
    real iload;
  } update_t;

  bit      trace_on = 0;
  string   trace_what;
  update_t trace_ring[$];
  longint  trace_updates = 0;
  int      trace_fast_r = 0;
  int      trace_entries;
  int      trace_count;
  int      trace_after;
  int      trace_lines;
  int      trace_e_min;
  int      trace_e_max;
  real     trace_gap_min;
  real     trace_gap_max;
  real     trace_line_min;
  real     trace_line_max;

  function automatic real update_setpoint(input update_t u);
    return VREF_V - real'(u.droop) * E_LSB_MV * 1.0e-3;
  endfunction

  function automatic real update_load_line(input update_t u);
    return tb.u_lib.setpoint(u.iload);
  endfunction

  function automatic void trace_print(input update_t u, input string tag);
    $display(
        "trace: %s: %s %9.2f us e %5d (%6.2f mV) droop %6.2f mV setpoint %.4f V Vout %.4f V, Vout-setpoint %6.2f mV, Vout-load line %6.2f mV, IL %6.1f A, Iload %6.1f A, slope %5d armed %0d settle %3d fast %0d, u %0d I %0d D %0d low %0d",
        trace_what, tag, u.time_us, u.e, real'(u.e) * E_LSB_MV, real'(u.droop) * E_LSB_MV,
        update_setpoint(u), u.vout, (u.vout - update_setpoint(u)) * 1.0e3,
        (u.vout - update_load_line(u)) * 1.0e3, u.il_total, u.iload, u.slope, u.armed, u.settle,
        u.fast, u.u, u.integ, u.duty, u.low);
  endfunction

  task automatic trace_start(input string what);
    trace_what     = what;
    trace_entries  = 0;
    trace_count    = 0;
    trace_after    = 0;
    trace_lines    = 0;
    trace_e_min    = 1 << 30;
    trace_e_max    = -(1 << 30);
    trace_gap_min  = 1.0e9;
    trace_gap_max  = -1.0e9;
    trace_line_min = 1.0e9;
    trace_line_max = -1.0e9;
    trace_updates  = mrm_ref_comp_get("updates");
    trace_fast_r   = int'(mrm_ref_comp_get("fast"));
    trace_ring.delete();
    trace_on       = 1;
  endtask

  task automatic trace_stop(output int entries);
    trace_on = 0;
    entries  = trace_entries;
    if (trace_entries == 0) return;
    $display(
        "figure: %s: %0d fast-path entries, e %0d..%0d at entry, Vout-setpoint %.2f..%.2f mV, Vout-load line at the load current %.2f..%.2f mV",
        trace_what, trace_entries, trace_e_min, trace_e_max, trace_gap_min, trace_gap_max,
        trace_line_min, trace_line_max);
  endtask

  always @(posedge i_clk) begin
    longint  updates;
    update_t u;
    real     gap;
    real     line_gap;
    updates = trace_on ? mrm_ref_comp_get("updates") : trace_updates;
    if (updates != trace_updates) begin
      trace_updates = updates;
      u.time_us  = mrm_plant_get("time_us");
      u.e        = int'(mrm_ref_comp_get("e"));
      u.droop    = int'(mrm_ref_comp_get("droop"));
      u.slope    = int'(mrm_ref_comp_get("slope"));
      u.armed    = int'(mrm_ref_comp_get("armed"));
      u.settle   = int'(mrm_ref_comp_get("settle"));
      u.fast     = int'(mrm_ref_comp_get("fast"));
      u.u        = int'(mrm_ref_comp_get("u"));
      u.integ    = int'(mrm_ref_comp_get("i"));
      u.duty     = int'(mrm_ref_comp_get("duty"));
      u.low      = int'(mrm_ref_comp_get("low"));
      u.vout     = mrm_plant_get("vout");
      u.iload    = mrm_plant_get("iload");
      u.il_total = 0.0;
      for (int p = 0; p < NPH; p++) u.il_total += mrm_plant_get(tb.u_lib.il_name[p]);
      trace_ring.push_back(u);
      if (trace_ring.size() > TRACE_BEFORE + 1) void'(trace_ring.pop_front());

      if (trace_on && u.fast != 0 && trace_fast_r == 0) begin
        trace_entries++;
        gap      = (u.vout - update_setpoint(u)) * 1.0e3;
        line_gap = (u.vout - update_load_line(u)) * 1.0e3;
        if (u.e < trace_e_min) trace_e_min = u.e;
        if (u.e > trace_e_max) trace_e_max = u.e;
        if (gap < trace_gap_min) trace_gap_min = gap;
        if (gap > trace_gap_max) trace_gap_max = gap;
        if (line_gap < trace_line_min) trace_line_min = line_gap;
        if (line_gap > trace_line_max) trace_line_max = line_gap;
        if (trace_entries <= TRACE_FULL_ENTRIES) begin
          for (int k = 0; k < trace_ring.size() - 1; k++) trace_print(trace_ring[k], "before");
          trace_print(u, $sformatf("entry %0d", trace_entries));
          trace_after = TRACE_AFTER;
        end else if (trace_lines < TRACE_ENTRY_LINES) begin
          trace_print(u, $sformatf("entry %0d", trace_entries));
          trace_lines++;
        end
      end else if (trace_on && trace_after > 0) begin
        trace_print(u, "after");
        trace_after--;
      end else if (trace_on && trace_count % TRACE_STRIDE == 0 && trace_count <= TRACE_SPAN) begin
        trace_print(u, "course");
      end
      trace_count++;
      trace_fast_r = u.fast;
    end
  end

  // ---------------------------------------------------------------------------
  // Shared steps
  // ---------------------------------------------------------------------------
  task automatic rail_start(output bit ok);
    data_t data;
    int polls;
    polls = 0;
    do begin
      tb.u_lib.rd(A_STATUS, data);
      if (data[4]) tb.u_lib.wait_cycles(100);
      polls++;
    end while (data[4] && polls < 100);
    check(!data[4], "STATUS VIN_UV still set before RAIL_EN");
    tb.u_lib.wr(A_CTRL, tb.u_lib.ctrl_word(1));
    tb.u_lib.wait_loop_state(LOOP_CLOSED, RAIL_UP_US, ok);
    check(ok, $sformatf("loop not CLOSED within %.0f us of RAIL_EN", RAIL_UP_US));
  endtask

  task automatic set_balance(input int period);
    tb.u_lib.bal_gain  = (BAL_KI << 16) | BAL_KP;
    tb.u_lib.bal_lim   = BAL_LIM;
    tb.u_lib.sense_cfg = (tb.u_lib.sense_cfg & ~'hF) | avg_shift_for(period);
  endtask

  task automatic check_model(input string what);
    longint model_updates;
    model_updates = mrm_ref_comp_get("updates");
    check(model_updates > 0 && tb.u_dut.u_checker.updates_checked + 1 >= model_updates, $sformatf(
          "%s: %0d updates checked against the model, model ran %0d",
          what,
          tb.u_dut.u_checker.updates_checked,
          model_updates
          ));
  endtask

  // Mean phase currents of the phases in mask over a window, worst deviation in percent
  task automatic measure_sharing(input string what, input logic [NPH-1:0] mask, output real worst);
    real mean;
    real il[NPH];
    real dev;
    int count;
    string text;
    for (int p = 0; p < NPH; p++) share_sum[p] = 0.0;
    share_count = 0;
    share_on = 1;
    tb.u_lib.wait_us(SHARE_WINDOW_US);
    share_on = 0;
    mean  = 0.0;
    count = 0;
    for (int p = 0; p < NPH; p++) begin
      il[p] = share_sum[p] / real'(share_count);
      if (mask[p]) begin
        mean += il[p];
        count++;
      end
    end
    mean  = mean / real'(count);
    worst = 0.0;
    text  = "";
    for (int p = 0; p < NPH; p++) begin
      if (!mask[p]) continue;
      dev  = (il[p] - mean) / mean * 100.0;
      text = {text, $sformatf(" %.2f", il[p])};
      if (dev < 0.0) dev = -dev;
      if (dev > worst) worst = dev;
    end
    $display("figure: %s: per-phase mean %.2f A, worst deviation %.2f %%, phases (A)%s", what, mean,
             worst, text);
  endtask

  // ---------------------------------------------------------------------------
  // fp_release: no fast-path entry after a release, entry on a later step
  // ---------------------------------------------------------------------------
  function automatic bit rail_stopped();
    return tb.u_dut.rail_cause != 0;
  endfunction

  function automatic int ov_th_reset();
    return tb.u_lib.ov_cfg & OV_TH_MASK;
  endfunction

  function automatic bit ov_latched();
    return tb.u_dut.rail_cause[RAIL_CAUSE_OV];
  endfunction

  // Slow ramp to a load and a wait there, with the entries on the way
  task automatic settle_at(input string what, input real amps, input int settle_count);
    int entries;
    trace_start($sformatf("%s, ramp and wait at %.0f A", what, amps));
    tb.u_lib.set_load(amps, SLOW_SLEW_A_PER_US, 1);
    tb.u_lib.wait_us(LOAD_SETTLE_US);
    trace_stop(entries);
    check(entries == 0 && mrm_ref_comp_get("settle") >= settle_count, $sformatf(
          "%s: stimulus: %0d fast-path entries and settle count %0d after %.0f us at %.0f A",
          what,
          entries,
          mrm_ref_comp_get("settle"),
          LOAD_SETTLE_US,
          amps
          ));
  endtask

  task automatic release_once(input string what, input real to_amps);
    int rises_before;
    int entries;
    real setpoint;
    rises_before = fast_rises;
    vout_reset();
    setpoint = tb.u_lib.setpoint(to_amps);

    trace_start($sformatf("%s, release to %.0f A", what, to_amps));
    tb.u_lib.set_load(to_amps, EDGE_SLEW_A_PER_US, 0);
    tb.u_lib.wait_us(RELEASE_WATCH_US);
    trace_stop(entries);

    $display(
        "figure: %s: release %.0f to %.0f A, Vout %.4f..%.4f V, overshoot %.1f mV over the setpoint %.4f V (%.1f mV over Vref), OV_TH %0d (%.1f mV), %0d fast-path entries, rail cause 0x%0h",
        what, RELEASE_HIGH_A, to_amps, vout_min, vout_max, (vout_max - setpoint) * 1.0e3,
        setpoint, (vout_max - VREF_V) * 1.0e3, ov_th_reset(), real'(ov_th_reset()) * 0.5,
        fast_rises - rises_before, tb.u_dut.rail_cause);
    check(fast_rises == rises_before, $sformatf(
          "%s: %0d fast-path entries after the release to %.0f A",
          what,
          fast_rises - rises_before,
          to_amps
          ));
    check(!ov_latched(), $sformatf(
          "%s: OV after the release to %.0f A, Vout peak %.4f V", what, to_amps, vout_max));
  endtask

  task automatic fp_release();
    bit ok;
    int settle_count;
    int rises_before;
    int samples_before;
    int step_samples;
    int step_entries;
    longint step_at;
    longint deadline;
    int slope;
    int armed;
    int e_value;
    longint step_latency;
    string what;

    tb.u_lib.set_defaults();
    tb.u_lib.n_phase  = 8;
    tb.u_lib.period   = tb.u_loop.arg_int("PERIOD", 900);
    tb.u_lib.vin      = tb.u_loop.arg_real("VIN", 13.2);
    tb.u_lib.ll_en    = tb.u_loop.arg_int("LL", 0) != 0;
    tb.u_lib.rll      = RLL_0P2_MOHM | (tb.u_loop.arg_int("LL_K", 0) << 16);
    tb.u_lib.fp_entry = FP_ENTRY_BOTH;
    tb.u_lib.fp_exit  = FP_EXIT_BOTH;
    tb.u_lib.fp_slope = FP_SLOPE_BOTH;
    tb.u_lib.slope_en = 1;
    tb.u_lib.fp_time  = (FP_HOLDOFF_BOTH << 16) | FP_MAX_ON_BOTH;

    // The smallest count that covers one switching period at a 10 MHz ADC
    settle_count = (tb.u_lib.period <= 360) ? 10 : 25;
    tb.u_lib.fp_settle = (settle_count << 16) | SETTLE_BAND_DEFAULT;
    what = $sformatf("fp_release P %0d, Vin %.1f V, LL %0d, LL_K %0d, SETTLE_COUNT %0d",
                     tb.u_lib.period, tb.u_lib.vin, tb.u_lib.ll_en, tb.u_lib.rll >> 16,
                     settle_count);
    $display("%s", what);
    tb.u_lib.configure();
    rail_start(ok);
    if (!ok) return;

    settle_at(what, RELEASE_HIGH_A, settle_count);
    release_once(what, 120.0);
    if (rail_stopped()) begin
      tb.u_lib.check_no_fault(what);
      return;
    end

    // +RELEASE_40=0 reaches 40 A at a slow slew instead, so that the step can
    // be measured where the fast release trips the rail
    settle_at(what, RELEASE_HIGH_A, settle_count);
    if (tb.u_loop.arg_int("RELEASE_40", 1) != 0) begin
      release_once(what, STEP_FROM_A);
    end else begin
      settle_at(what, STEP_FROM_A, settle_count);
    end

    // A tripped rail leaves nothing to step
    if (rail_stopped()) begin
      tb.u_lib.check_no_fault(what);
      return;
    end

    // Step after the release, with the slope trigger armed again
    check(mrm_ref_comp_get("settle") >= settle_count, $sformatf(
          "%s: stimulus: settle count %0d below %0d before the step",
          what,
          mrm_ref_comp_get("settle"),
          settle_count
          ));
    rises_before   = fast_rises;
    samples_before = samples;
    vout_reset();
    trace_start($sformatf("%s, step to %.0f A", what, STEP_TO_A));
    step_at = now();
    tb.u_lib.set_load(STEP_TO_A, EDGE_SLEW_A_PER_US, 0);
    deadline = step_at + cycles(STEP_WATCH_US);
    while (fast_rises == rises_before && now() < deadline) @(posedge i_clk);
    step_samples = samples - samples_before;
    slope   = int'(mrm_ref_comp_get("slope"));
    armed   = int'(mrm_ref_comp_get("armed"));
    e_value = int'(mrm_ref_comp_get("e"));
    step_latency = (fast_rises > rises_before) ? entry_latency : -1;
    tb.u_lib.wait_us(STEP_WATCH_US);
    trace_stop(step_entries);
    $display(
        "figure: %s: step %.0f to %.0f A entered after %0d samples (slope %0d, armed %0d, e %0d), %0d cycles after its sample's strobe, Vout min %.4f V, strobe to o_fast at most %0d cycles in the run",
        what, STEP_FROM_A, STEP_TO_A, step_samples, slope, armed, e_value, step_latency, vout_min,
        tb.u_dut.u_checker.lat_fast_max);
    check(fast_rises > rises_before, $sformatf("%s: no fast-path entry on the step", what));
    check(step_samples <= STEP_SAMPLES_MAX, $sformatf(
          "%s: entry %0d samples after the step starts", what, step_samples));
    check(step_latency >= 0 && step_latency <= STEP_ENTRY_CYCLES_MAX, $sformatf(
          "%s: step entry %0d cycles after the strobe of its sample", what, step_latency));
    check(armed != 0 && slope > FP_SLOPE_BOTH, $sformatf(
          "%s: the step entered without the slope trigger (slope %0d, armed %0d)",
          what,
          slope,
          armed
          ));
    tb.u_lib.wait_us(100.0);
    tb.u_lib.check_no_fault(what);
    check_model(what);
    tb.u_loop.report_checker();
  endtask

  // ---------------------------------------------------------------------------
  // skip_add: skip mode through the CCM boundary, a fourth phase added at 130 A
  // ---------------------------------------------------------------------------
  task automatic skip_add();
    bit ok;
    real worst;
    longint deadline;
    int skips_before[NPH];
    string text;

    tb.u_lib.set_defaults();
    tb.u_lib.n_phase   = 4;
    tb.u_lib.populated = 'hF;
    tb.u_lib.period    = 900;
    tb.u_lib.zc_th     = ZC_TH_QUARTER_A;
    set_balance(900);
    tb.u_hint.inject_mismatch();
    tb.u_lib.configure();
    rail_start(ok);
    if (!ok) return;
    tb.u_lib.calibrate_imon(24.0, 120.0);

    // Three phases in skip mode at light load, then a slow rise into CCM
    tb.u_lib.set_load(LIGHT_START_A, SLOW_SLEW_A_PER_US, 1);
    tb.u_lib.wr(A_PHASE_CFG, data_t'((tb.u_lib.populated << 8) | (tb.u_lib.n_min << 4) | 3));
    tb.u_lib.skip_en = 1;
    tb.u_lib.wr(A_CTRL, tb.u_lib.ctrl_word(1));
    tb.u_lib.wait_us(LOAD_SETTLE_US);
    tb.u_lib.set_load(ADD_AT_A, RISE_SLEW_A_PER_US, 1);
    tb.u_lib.wait_us(LOAD_SETTLE_US);
    measure_sharing("skip_add three phases at 130 A", 4'h7, worst);

    // Fourth phase
    for (int p = 0; p < NPH; p++) skips_before[p] = output_skips[p];
    tb.u_lib.wr(A_PHASE_CFG, data_t'((tb.u_lib.populated << 8) | (tb.u_lib.n_min << 4) | 4));
    deadline = now() + cycles(100.0);
    while (tb.u_dut.rank_on_full[3] !== 1'b1 && now() < deadline) tb.u_lib.wait_us(2.0);
    check(tb.u_dut.rank_on_full[3] === 1'b1, "skip_add: phase 3 not ON within 100 us of the add");
    tb.u_lib.wait_us(BALANCE_SETTLE_US);
    measure_sharing("skip_add four phases at 130 A", 4'hF, worst);
    text = "";
    for (int p = 0; p < 4; p++) text = {text, $sformatf(" %0d", output_skips[p] - skips_before[p])};
    $display("figure: skip_add: output-rule skips per phase after the add%s, pulses of phase 3 %0d",
             text, pulses[3]);
    check(worst <= SHARE_LIMIT_PCT, $sformatf(
          "skip_add: phase current %.2f %% from the mean of four phases at 130 A", worst));
    tb.u_lib.check_no_fault("end of skip_add");
    check_model("skip_add");
    tb.u_loop.report_checker();
  endtask

  // ---------------------------------------------------------------------------
  // skip_two: two phases at 5 A each in skip mode, both firing
  // ---------------------------------------------------------------------------
  task automatic skip_two();
    bit ok;
    int pulses_before[NPH];
    int idle_windows[NPH];
    real worst;
    string text;

    tb.u_lib.set_defaults();
    tb.u_lib.n_phase   = 2;
    tb.u_lib.populated = 'h3;
    tb.u_lib.period    = tb.u_loop.arg_int("PERIOD", 900);
    tb.u_lib.skip_en   = 1;
    tb.u_lib.zc_th     = ZC_TH_QUARTER_A;
    tb.u_lib.configure();
    rail_start(ok);
    if (!ok) return;
    tb.u_lib.set_load(2.0 * PER_PHASE_A, SLOW_SLEW_A_PER_US, 1);
    tb.u_lib.wait_us(LOAD_SETTLE_US);

    for (int p = 0; p < 2; p++) idle_windows[p] = 0;
    for (int w = 0; w < FIRE_WINDOWS; w++) begin
      for (int p = 0; p < 2; p++) pulses_before[p] = pulses[p];
      tb.u_lib.wait_us(FIRE_WINDOW_US);
      for (int p = 0; p < 2; p++) if (pulses[p] == pulses_before[p]) idle_windows[p]++;
    end
    measure_sharing("skip_two at 5 A per phase", 2'h3, worst);
    text = "";
    for (int p = 0; p < 2; p++)
      text = {text, $sformatf(" phase %0d: %0d pulses, %0d output-rule skips, %0d idle windows;",
                              p, pulses[p], output_skips[p], idle_windows[p])};
    $display("figure: skip_two P %0d:%s", tb.u_lib.period, text);
    for (int p = 0; p < 2; p++)
      check(idle_windows[p] == 0, $sformatf(
            "skip_two: phase %0d fired in no pulse in %0d of %0d windows of %.0f us",
            p,
            idle_windows[p],
            FIRE_WINDOWS,
            FIRE_WINDOW_US
            ));
    tb.u_lib.check_no_fault("end of skip_two");
    check_model("skip_two");
    tb.u_loop.report_checker();
  endtask

endmodule
