// =============================================================================
// mrm_tests_loop.sv : closed-loop tests against the power-stage plant
// =============================================================================

module mrm_tests_loop
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
  import mrm_dpi_pkg::*;
  import mrm_tb_pkg::*;
(
    input logic i_clk
);

  localparam real VREF_V = 0.75;
  localparam real STATIC_LIMIT_MV = 0.5;
  localparam real CYCLES_PER_US = 360.0;
  localparam int RLL_0P2_MOHM = 205;  // 0.2002 mOhm
  localparam int FP_ENTRY_20MV = 2560;  // e LSB is 2^-7 mV
  localparam int FP_EXIT_5MV = 640;
  localparam real RAIL_UP_US = 600.0;

  // ---------------------------------------------------------------------------
  // Plusargs
  // ---------------------------------------------------------------------------
  function automatic real arg_real(input string name, input real fallback);
    real   value;
    string text;
    if ($value$plusargs({name, "=%s"}, text)) begin
      value = text.atoreal();
      return value;
    end
    return fallback;
  endfunction

  function automatic int arg_int(input string name, input int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  // Comma-separated list of reals
  task automatic arg_list(input string name, input string fallback, output real values[$]);
    string text;
    int start;
    values.delete();
    if (!$value$plusargs({name, "=%s"}, text)) text = fallback;
    start = 0;
    for (int k = 0; k <= text.len(); k++) begin
      if (k == text.len() || text[k] == ",") begin
        if (k > start) values.push_back(text.substr(start, k - 1).atoreal());
        start = k + 1;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Shared steps
  // ---------------------------------------------------------------------------
  task automatic start_rail(output bit ok);
    check(mrm_plant_get("vout") < 0.01, $sformatf(
          "output at %.3f V before the soft start", mrm_plant_get("vout")));
    tb.u_lib.configure();
    tb.u_lib.rail_up(RAIL_UP_US, ok);
  endtask

  task automatic read_status(output data_t status);
    tb.u_lib.rd(A_STATUS, status);
  endtask

  task automatic wait_switching(input int count, input real timeout_us, output bit ok);
    data_t  status;
    longint deadline;
    deadline = tb.u_lib.cycle_r + longint'(timeout_us * CYCLES_PER_US);
    ok = 0;
    while (!ok && tb.u_lib.cycle_r < deadline) begin
      read_status(status);
      if (int'(status[11:8]) == count) ok = 1;
      else tb.u_lib.wait_cycles(300);
    end
    check(ok, $sformatf("switching count not %0d within %.0f us", count, timeout_us));
  endtask

  // Mean output against the load-line setpoint, with the figure printed
  task automatic static_point(input string name, input real settle_us, input real window_us);
    real mean;
    real vmin;
    real vmax;
    real iload;
    real target;
    real error_mv;
    tb.u_lib.wait_us(settle_us);
    tb.u_lib.measure(window_us, mean, vmin, vmax);
    iload    = tb.u_lib.mean_iload();
    target   = tb.u_lib.setpoint(iload);
    error_mv = (mean - target) * 1.0e3;
    $display(
        "%s: vin %.2f V load %.1f A ll %0d: mean %.5f V setpoint %.5f V error %.3f mV ripple %.2f mV",
        name, tb.u_lib.vin, iload, tb.u_lib.ll_en, mean, target, error_mv, (vmax - vmin) * 1.0e3);
    check(error_mv <= STATIC_LIMIT_MV && error_mv >= -STATIC_LIMIT_MV, $sformatf(
          "%s: static error %.3f mV at %.1f A, Vin %.2f V, load line %0d",
          name,
          error_mv,
          iload,
          tb.u_lib.vin,
          tb.u_lib.ll_en
          ));
  endtask

  // FF and VIN_FILT read back as a consistent pair. FF follows a new VIN_FILT
  // by the divider latency, so the pair counts only when VIN_FILT held from
  // well before the FF read until after it.
  localparam int FF_SETTLE_CYCLES = 64;
  localparam int FF_PAIR_TRIES = 20;

  task automatic check_ff_telemetry(input real vin);
    data_t ff_first;
    data_t ff_second;
    data_t vin_filt;
    data_t vin_after;
    real ideal;
    int expected;
    bit steady;
    steady = 0;
    for (int k = 0; k < FF_PAIR_TRIES && !steady; k++) begin
      tb.u_lib.rd(A_VIN_FILT, vin_filt);
      tb.u_lib.wait_cycles(FF_SETTLE_CYCLES);
      tb.u_lib.rd(A_FF, ff_first);
      tb.u_lib.rd(A_VIN_FILT, vin_after);
      tb.u_lib.rd(A_FF, ff_second);
      steady = vin_filt == vin_after && ff_first == ff_second;
    end
    check(steady, $sformatf("no steady FF and VIN_FILT pair in %0d tries", FF_PAIR_TRIES));
    if (!steady) return;
    expected = mrm_ref_ff(9600, int'(vin_filt));
    check(int'(ff_first) == expected, $sformatf(
          "FF 0x%06h for VIN_FILT %0d, model 0x%06h", ff_first, vin_filt, expected));
    ideal = VREF_V / vin * 16777216.0;
    check(real'(ff_first) > 0.99 * ideal && real'(ff_first) < 1.01 * ideal, $sformatf(
          "FF 0x%06h, Vref/Vin at %.2f V is 0x%06h", ff_first, vin, int'(ideal)));
  endtask

  task automatic report_checker();
`ifndef GATE_LEVEL
    note($sformatf(
         {
           "checker: %0d updates, latency %0d..%0d cycles, %0d fast rises, ",
           "%0d on-counts, %0d pulses, %0d skipped, %0d offsets, %0d calibrated, ",
           "%0d FF, %0d shares, wrap values taken up to %0d cycles early"
         },
         tb.u_dut.u_checker.updates_checked,
         tb.u_dut.u_checker.lat_duty_min,
         tb.u_dut.u_checker.lat_duty_max,
         tb.u_dut.u_checker.fast_rises,
         tb.u_dut.u_checker.u_dpwm_check.oncounts_checked,
         tb.u_dut.u_checker.u_dpwm_check.pulses_checked,
         tb.u_dut.u_checker.u_dpwm_check.periods_skipped,
         tb.u_dut.u_checker.u_dpwm_check.offsets_checked,
         tb.u_dut.u_checker.u_sense_check.cal_checked,
         tb.u_dut.u_checker.ff_checked,
         tb.u_dut.u_checker.share_checked,
         tb.u_dut.u_checker.u_dpwm_check.wrap_lag_max
         ));
    check(tb.u_dut.u_checker.updates_checked > 0, "no compensator update was checked");
    check(tb.u_dut.u_checker.u_dpwm_check.oncounts_checked > 0, "no on-count was checked");
    check(tb.u_dut.u_checker.u_dpwm_check.pulses_checked > 0, "no pulse width was checked");
`endif
  endtask

  // ---------------------------------------------------------------------------
  // loop_fixed: soft start and closed loop at a fixed phase count
  // ---------------------------------------------------------------------------
  task automatic loop_fixed();
    bit ok;
    real mean;
    real vmin;
    real vmax;
    data_t status;
    longint model_updates;

    tb.u_lib.set_defaults();
    tb.u_lib.n_phase  = arg_int("NPH", 4);
    tb.u_lib.fp_entry = FP_ENTRY_20MV;
    tb.u_lib.fp_exit  = FP_EXIT_5MV;
    tb.u_lib.meas_start();
    start_rail(ok);
    tb.u_lib.meas_stop(mean, vmin, vmax);
    if (!ok) return;
    note($sformatf("soft start: Vout %.4f..%.4f V", vmin, vmax));
`ifndef GATE_LEVEL
    check(tb.u_dut.u_checker.fast_rises == 0, "fast path tripped during the soft start");
`endif
    tb.u_lib.check_no_fault("after the soft start");

    // Settling after the close, then a light load
    tb.u_lib.measure(40.0, mean, vmin, vmax);
    $display("loop_fixed: %0d phases, Vout %.4f..%.4f V in the 40 us after the close",
             tb.u_lib.n_phase, vmin, vmax);
    check(vmax < VREF_V + 0.1 && vmin > VREF_V - 0.1, $sformatf(
          "output %.4f..%.4f V after the loop closed, past the OV or UV threshold", vmin, vmax));
    tb.u_lib.set_load(20.0, 5.0, 1);
    tb.u_lib.wait_us(60.0);
    tb.u_lib.measure(50.0, mean, vmin, vmax);
    check(mean > VREF_V - 0.001 && mean < VREF_V + 0.001, $sformatf(
          "mean output %.5f V at 20 A", mean));

    // Status and telemetry
    read_status(status);
    check(loop_state_e'(status[1:0]) == LOOP_CLOSED, "STATUS loop state not CLOSED");
    check(int'(status[11:8]) == tb.u_lib.n_phase, $sformatf(
          "STATUS switching count %0d", status[11:8]));
    check(status[31:24] == 8'((1 << tb.u_lib.n_phase) - 1), $sformatf(
          "STATUS switching mask 0x%02h", status[31:24]));
    check(!status[2], "STATUS FAST set");
    check_ff_telemetry(tb.u_lib.vin);

`ifndef GATE_LEVEL
    // Every update was compared with the model
    model_updates = mrm_ref_comp_get("updates");
    check(longint'(tb.u_dut.u_checker.updates_checked) + 1 >= model_updates, $sformatf(
          "%0d updates checked, model ran %0d", tb.u_dut.u_checker.updates_checked, model_updates));
    $display("loop_fixed: sample-to-duty latency %0d..%0d cycles (limit 20), %0d updates",
             tb.u_dut.u_checker.lat_duty_min, tb.u_dut.u_checker.lat_duty_max, model_updates);
    check(tb.u_dut.u_checker.lat_duty_max <= 20, "sample-to-duty latency over 20 cycles");
    check(tb.u_dut.u_checker.fast_rises == 0, "fast path tripped in steady state");
`endif
    tb.u_lib.check_no_fault("end of loop_fixed");
    report_checker();
  endtask

  // ---------------------------------------------------------------------------
  // static_acc: mean output against the load-line setpoint
  // ---------------------------------------------------------------------------
  task automatic static_acc();
    bit  ok;
    real loads[$];
    int  nph;

    tb.u_lib.set_defaults();
    nph              = arg_int("NPH", 8);
    tb.u_lib.n_phase = nph;
    tb.u_lib.vin     = arg_real("VIN", 12.0);
    tb.u_lib.ll_en   = arg_int("LL", 0) != 0;
    tb.u_lib.rll     = RLL_0P2_MOHM;
    arg_list("LOADS", "5,60,120,240", loads);
    if (arg_int("IMON_ERR", 0) != 0) tb.u_lib.set_imon_errors();
    start_rail(ok);
    if (!ok) return;
    if (arg_int("IMON_ERR", 0) != 0) tb.u_lib.calibrate_imon(3.0 * nph, 20.0 * nph);
    foreach (loads[k]) begin
      tb.u_lib.set_load(loads[k], 5.0, 1);
      static_point("static_acc", 100.0, 200.0);
    end
    tb.u_lib.check_no_fault("end of static_acc");
    report_checker();
  endtask

  // ---------------------------------------------------------------------------
  // vin_step: input steps under load
  // ---------------------------------------------------------------------------
  task automatic vin_step();
    bit ok;
    real steps[3] = '{10.8, 13.2, 12.0};
    real mean;
    real vmin;
    real vmax;
    real deviation;

    tb.u_lib.set_defaults();
    tb.u_lib.n_phase = 8;
    start_rail(ok);
    if (!ok) return;
    tb.u_lib.set_load(100.0, 5.0, 1);
    tb.u_lib.wait_us(80.0);
    foreach (steps[k]) begin
      tb.u_lib.meas_start();
      mrm_plant_set("vin", steps[k]);
      tb.u_lib.vin = steps[k];
      tb.u_lib.wait_us(100.0);
      tb.u_lib.meas_stop(mean, vmin, vmax);
      deviation = ((vmax - VREF_V > VREF_V - vmin) ? vmax - VREF_V : VREF_V - vmin) * 1.0e3;
      $display("vin_step: Vin to %.2f V at 100 A: Vout %.4f..%.4f V, peak deviation %.2f mV",
               steps[k], vmin, vmax, deviation);
      check(deviation < 25.0, $sformatf(
            "deviation %.2f mV after the step to %.2f V", deviation, steps[k]));
      static_point("vin_step", 20.0, 50.0);
      check_ff_telemetry(steps[k]);
    end
    tb.u_lib.check_no_fault("end of vin_step");
    report_checker();
  endtask

`ifndef GATE_LEVEL
  // ---------------------------------------------------------------------------
  // bank_switch: bank change under load with the phase count
  // ---------------------------------------------------------------------------
  task automatic bank_step_check(input string what);
    $display("bank_switch: %s: mean duty shift %0d LSB at the bank changes, %0d in steady state",
             what, tb.u_lib.event_step_max, tb.u_lib.quiet_step_max);
    check(tb.u_lib.event_step_max <= 2 * tb.u_lib.quiet_step_max + 8, $sformatf(
          "%s: mean duty shift %0d LSB at a bank change, steady shifts up to %0d",
          what,
          tb.u_lib.event_step_max,
          tb.u_lib.quiet_step_max
          ));
  endtask

  task automatic bank_switch();
    bit  ok;
    real mean;
    real vmin;
    real vmax;
    int  banks_before;

    tb.u_lib.set_defaults();
    tb.u_lib.n_phase = 8;
    tb.u_lib.design_count[0] = 8;
    tb.u_lib.design_count[1] = 6;
    tb.u_lib.design_count[2] = 7;
    for (int n = 1; n <= 6; n++) tb.u_lib.count_bank[n] = 1;
    tb.u_lib.count_bank[7] = 2;
    tb.u_lib.count_bank[8] = 0;
    start_rail(ok);
    if (!ok) return;
    tb.u_lib.set_load(100.0, 5.0, 1);
    tb.u_lib.wait_us(60.0);

    // Steady steps first, then 8 to 6 phases
    tb.u_lib.reset_steps();
    tb.u_lib.wait_us(40.0);
    tb.u_lib.watch_banks = 1;
    banks_before = tb.u_dut.u_checker.bank_events;
    tb.u_lib.meas_start();
    tb.u_lib.wr(A_PHASE_CFG, 32'h0000_FF16);
    wait_switching(6, 100.0, ok);
    tb.u_lib.wait_us(40.0);
    tb.u_lib.meas_stop(mean, vmin, vmax);
    check(tb.u_dut.u_checker.bank_events > banks_before, "no bank change seen from 8 to 6");
    $display("bank_switch: 8 to 6 phases at 100 A: Vout %.4f..%.4f V", vmin, vmax);
    bank_step_check("8 to 6 phases");
    check(vmax - VREF_V < 0.02 && VREF_V - vmin < 0.02, "output left 20 mV at 8 to 6 phases");

    // Back to 8 phases
    tb.u_lib.reset_steps();
    tb.u_lib.wait_us(20.0);
    banks_before = tb.u_dut.u_checker.bank_events;
    tb.u_lib.meas_start();
    tb.u_lib.wr(A_PHASE_CFG, 32'h0000_FF18);
    wait_switching(8, 150.0, ok);
    tb.u_lib.wait_us(40.0);
    tb.u_lib.meas_stop(mean, vmin, vmax);
    check(tb.u_dut.u_checker.bank_events > banks_before, "no bank change seen from 6 to 8");
    $display("bank_switch: 6 to 8 phases at 100 A: Vout %.4f..%.4f V", vmin, vmax);
    bank_step_check("6 to 8 phases");
    check(vmax - VREF_V < 0.02 && VREF_V - vmin < 0.02, "output left 20 mV at 6 to 8 phases");
    tb.u_lib.watch_banks = 0;
    static_point("bank_switch", 20.0, 50.0);
    tb.u_lib.check_no_fault("end of bank_switch");
    report_checker();
  endtask

  // ---------------------------------------------------------------------------
  // coef_commit: retune of the active bank, then P saturation
  // ---------------------------------------------------------------------------
  task automatic coef_commit();
    bit  ok;
    real mean;
    real vmin;
    real vmax;
    int ki, b0, b1, b2, a1, a2, g;
    int commits_before;
    data_t data;

    tb.u_lib.set_defaults();
    tb.u_lib.n_phase = 8;
    start_rail(ok);
    if (!ok) return;
    tb.u_lib.set_load(120.0, 5.0, 1);
    tb.u_lib.wait_us(60.0);
    tb.u_lib.reset_steps();
    tb.u_lib.wait_us(40.0);

    // Retune with 20 percent more proportional gain
    mrm_ref_design(8, 360, 12.0, ki, b0, b1, b2, a1, a2, g);
    tb.u_lib.write_coefs(ki, b0 + b0 / 5, b1 + b1 / 5, b2 + b2 / 5, a1, a2, g + g / 5);
    commits_before = tb.u_dut.u_checker.commit_events;
    @(posedge i_clk iff tb.u_dut.err_valid);
    tb.u_axi.zero_delay = 1;
    tb.u_lib.watch_event();
    tb.u_lib.wr(A_COEF_COMMIT, 32'h0);
    tb.u_lib.rd(A_COEF_COMMIT, data);
    check(data[8], "COEF_COMMIT not pending right after a closed-loop commit");
    tb.u_lib.wr_expect(A_COEF_COMMIT, 32'h0, 4'hF, RESP_SLVERR);
    tb.u_axi.zero_delay = 0;
    tb.u_lib.wait_commit_done();
    check(tb.u_dut.u_checker.commit_events == commits_before + 1, $sformatf(
          "%0d commits reached the compensator, expected 1",
          tb.u_dut.u_checker.commit_events - commits_before
          ));
    tb.u_lib.measure(100.0, mean, vmin, vmax);
    $display(
        "coef_commit: retune at 120 A: mean duty shift %0d LSB (steady %0d), Vout %.4f..%.4f V",
        tb.u_lib.event_step_max, tb.u_lib.quiet_step_max, vmin, vmax);
    check(tb.u_lib.event_step_max <= 2 * tb.u_lib.quiet_step_max + 8, $sformatf(
          "mean duty shift %0d LSB at the commit, steady shifts up to %0d",
          tb.u_lib.event_step_max,
          tb.u_lib.quiet_step_max
          ));
    check(vmax - VREF_V < 0.01 && VREF_V - vmin < 0.01, $sformatf(
          "output %.4f..%.4f V after the retune", vmin, vmax));
    static_point("coef_commit", 0.0, 50.0);

    // P saturates on a full-scale difference term kicked by steps of the ADC reference
    tb.u_lib.write_coefs(ki, 24'h7F_FFFF, -24'sh7F_FFFF, 0, 0, 0, 0);
    tb.u_lib.commit_bank(0);
    mrm_plant_set("vref", VREF_V + 0.04);
    tb.u_lib.wait_us(1.0);
    mrm_plant_set("vref", VREF_V);
    tb.u_lib.wait_us(1.0);
    tb.u_lib.write_coefs(ki, b0, b1, b2, a1, a2, g);
    tb.u_lib.commit_bank(0);
    $display("coef_commit: %0d updates with P saturated", tb.u_dut.u_checker.p_sat_hits);
    check(tb.u_dut.u_checker.p_sat_hits >= 2, $sformatf(
          "P saturated in %0d updates, expected both signs", tb.u_dut.u_checker.p_sat_hits));
    tb.u_lib.wait_us(60.0);
    tb.u_lib.measure(50.0, mean, vmin, vmax);
    check(vmax - VREF_V < 0.01 && VREF_V - vmin < 0.01, $sformatf(
          "output %.4f..%.4f V after the saturation", vmin, vmax));
    tb.u_lib.check_no_fault("end of coef_commit");
    report_checker();
  endtask

  // ---------------------------------------------------------------------------
  // ll_high_load: load line at steady high load
  // ---------------------------------------------------------------------------
  task automatic ll_high_load();
    bit ok;
    data_t data;
    string trims;
    real load;

    tb.u_lib.set_defaults();
    tb.u_lib.n_phase  = 8;
    tb.u_lib.ll_en    = 1;
    tb.u_lib.rll      = RLL_0P2_MOHM;
    tb.u_lib.fp_entry = FP_ENTRY_20MV;
    tb.u_lib.fp_exit  = FP_EXIT_5MV;
    tb.u_lib.bal_gain = 32'h0040_0000;
    tb.u_lib.bal_lim  = 655;
    load              = arg_real("LOAD", 240.0);
    if (arg_int("IMON_ERR", 1) != 0) tb.u_lib.set_imon_errors();
    start_rail(ok);
    if (!ok) return;
    if (arg_int("IMON_ERR", 1) != 0) tb.u_lib.calibrate_imon(24.0, 160.0);
    tb.u_lib.set_load(load, 2.0, 1);
    static_point("ll_high_load", 60.0, 150.0);
    trims = "";
    for (int p = 0; p < NPH; p++) begin
      tb.u_lib.rd(A_TRIM_BASE + addr_t'(4 * p), data);
      trims = {trims, $sformatf(" %0d", $signed(data[15:0]))};
    end
    $display("ll_high_load: trims%s, droop %0d, fast rises %0d", trims, tb.u_dut.droop,
             tb.u_dut.u_checker.fast_rises);
    check(tb.u_dut.u_checker.fast_rises == 0, $sformatf(
          "fast path tripped %0d times with the load line on", tb.u_dut.u_checker.fast_rises));
    tb.u_lib.check_no_fault("end of ll_high_load");
    report_checker();
  endtask

  // ---------------------------------------------------------------------------
  // light_skip: pulse skipping at light load
  // ---------------------------------------------------------------------------
  task automatic light_skip();
    bit  ok;
    real load;
    int  skipped_before;
    int  pulses_before;

    // Start at a moderate load so the output settles, then go down to the light load
    tb.u_lib.set_defaults();
    tb.u_lib.n_phase = arg_int("NPH", 2);
    tb.u_lib.skip_en = 1;
    tb.u_lib.zc_th = 16;
    load = arg_real("LOAD", 0.5);
    start_rail(ok);
    if (!ok) return;
    tb.u_lib.set_load(5.0 * tb.u_lib.n_phase, 5.0, 1);
    tb.u_lib.wait_us(60.0);
    tb.u_lib.set_load(load, 0.5, 1);
    tb.u_lib.wait_us(300.0);
    skipped_before = tb.u_dut.u_checker.u_dpwm_check.periods_skipped;
    pulses_before = tb.u_dut.u_checker.u_dpwm_check.pulses_checked;
    tb.u_lib.meas_il_phases = tb.u_lib.n_phase;
    static_point("light_skip", 0.0, 200.0);
    tb.u_lib.meas_il_phases = 0;
    $display("light_skip: %0d periods skipped, %0d pulses, lowest inductor current %.3f A",
             tb.u_dut.u_checker.u_dpwm_check.periods_skipped - skipped_before,
             tb.u_dut.u_checker.u_dpwm_check.pulses_checked - pulses_before, tb.u_lib.meas_il_min);
    check(tb.u_dut.u_checker.u_dpwm_check.periods_skipped > skipped_before,
          "no period skipped at light load");
    check(tb.u_lib.meas_il_min > -1.0, $sformatf(
          "inductor current down to %.3f A in diode emulation", tb.u_lib.meas_il_min));
    tb.u_lib.check_no_fault("end of light_skip");
    report_checker();
  endtask

  // ---------------------------------------------------------------------------
  // oc_truncate: overcurrent truncation on one phase, then its fault and return
  // ---------------------------------------------------------------------------
  task automatic oc_truncate();
    bit ok;
    real mean;
    real vmin;
    real vmax;
    int strobes_before;
    int checks_before;
    int limit;
    data_t data;

    tb.u_lib.set_defaults();
    tb.u_lib.n_phase = 4;
    start_rail(ok);
    if (!ok) return;
    tb.u_lib.wr(A_OC_CFG, 32'd0);
    tb.u_lib.set_load(40.0, 5.0, 1);
    tb.u_lib.wait_us(60.0);

    // Limit phase 1 at 2.5 A over its mean, inside its ripple, with no fault counting
    tb.u_lib.rd(A_IMON_AVG_BASE + 12'h4, data);
    limit = int'(data[31:16]) / 16 + 40;
    strobes_before = tb.u_dut.u_checker.u_dpwm_check.oc_strobes;
    checks_before = tb.u_dut.u_checker.u_dpwm_check.oc_checked;
    tb.u_lib.meas_start();
    tb.u_lib.wr(A_OCL_BASE + 12'h4, data_t'(limit));
    tb.u_lib.wait_us(40.0);
    tb.u_lib.meas_stop(mean, vmin, vmax);
    $display("oc_truncate: limit %0d, %0d strobes over it, %0d latency checks, Vout %.4f..%.4f V",
             limit, tb.u_dut.u_checker.u_dpwm_check.oc_strobes - strobes_before,
             tb.u_dut.u_checker.u_dpwm_check.oc_checked - checks_before, vmin, vmax);
    check(tb.u_dut.u_checker.u_dpwm_check.oc_checked > checks_before,
          "no truncation latency was checked");
    tb.u_lib.rd_check(A_PHASE_CAUSE_BASE + 12'h4, 32'h0, 32'hFFFF_FFFF,
                      "PHASE_CAUSE[1] with OC_COUNT zero");
    check(vmax - VREF_V < 0.02 && VREF_V - vmin < 0.02, $sformatf(
          "output %.4f..%.4f V while phase 1 is truncated", vmin, vmax));

    // An IMON offset of 60 A keeps phase 1 over a 40 A limit for four periods,
    // which latches the fault. The other phases are re-ranked and re-spaced.
    tb.u_lib.wr(A_OC_CFG, 32'd4);
    tb.u_lib.wr(A_OCL_BASE + 12'h4, 32'd2688);
    mrm_plant_set("offset1", 60.0);
    wait_switching(3, 60.0, ok);
    mrm_plant_set("offset1", 0.0);
    tb.u_lib.rd_check(A_PHASE_CAUSE_BASE + 12'h4, 32'h1, 32'hFFFF_FFFF, "OVERCURRENT on phase 1");
    tb.u_lib.rd(A_STATUS, data);
    check(data[17] == 1'b0 && data[31:24] == 8'b0000_1101, $sformatf(
          "usable 0x%02h switching 0x%02h with phase 1 faulted", data[23:16], data[31:24]));
    tb.u_lib.wait_us(40.0);

    // The phase comes back once its cause is cleared
    tb.u_lib.wr(A_OCL_BASE + 12'h4, 32'hFFF);
    tb.u_lib.wr(A_PHASE_CAUSE_BASE + 12'h4, 32'h1);
    wait_switching(4, 150.0, ok);
    tb.u_lib.wait_us(40.0);
    static_point("oc_truncate", 0.0, 50.0);
    tb.u_lib.check_no_fault("end of oc_truncate");
    report_checker();
  endtask

  // ---------------------------------------------------------------------------
  // respace: period and phase-count changes
  // ---------------------------------------------------------------------------
  task automatic respace_step(input string what, input int period, input int count);
    bit ok;
    int offsets_before;
    data_t status;
    offsets_before = tb.u_dut.u_checker.u_dpwm_check.offsets_checked;
    if (period > 0) begin
      tb.u_lib.wr(A_PERIOD, data_t'(period));
      tb.u_lib.rd_check(A_PERIOD, data_t'(period), 32'hFFFF_FFFF, what);
      tb.u_lib.wait_us(40.0);
    end
    if (count > 0) begin
      tb.u_lib.wr(A_PHASE_CFG, data_t'('hFF10 | count));
      wait_switching(count, 150.0, ok);
      tb.u_lib.wait_us(40.0);
      read_status(status);
      check(status[31:24] == 8'((1 << count) - 1), $sformatf(
            "%s: switching mask 0x%02h", what, status[31:24]));
    end
    check(tb.u_dut.u_checker.u_dpwm_check.offsets_checked > offsets_before, $sformatf(
          "%s: no period start checked", what));
  endtask

  task automatic respace();
    bit  ok;
    real mean;
    real vmin;
    real vmax;

    tb.u_lib.set_defaults();
    tb.u_lib.n_phase = 8;
    tb.u_lib.design_count[0] = 8;
    tb.u_lib.design_count[1] = 5;
    tb.u_lib.design_count[2] = 3;
    for (int n = 1; n <= 3; n++) tb.u_lib.count_bank[n] = 2;
    for (int n = 4; n <= 6; n++) tb.u_lib.count_bank[n] = 1;
    tb.u_lib.count_bank[7] = 0;
    tb.u_lib.count_bank[8] = 0;
    start_rail(ok);
    if (!ok) return;
    tb.u_lib.set_load(60.0, 5.0, 1);
    tb.u_lib.wait_us(40.0);
    tb.u_lib.meas_start();
    respace_step("period 600", 600, 0);
    respace_step("5 phases", 0, 5);
    respace_step("period 900", 900, 0);
    respace_step("3 phases", 0, 3);
    respace_step("period 450", 450, 0);
    respace_step("8 phases", 0, 8);
    respace_step("period 360", 360, 0);
    tb.u_lib.meas_stop(mean, vmin, vmax);
    $display("respace: Vout %.4f..%.4f V over all changes at 60 A, %0d period starts checked",
             vmin, vmax, tb.u_dut.u_checker.u_dpwm_check.offsets_checked);
    check(vmax - VREF_V < 0.03 && VREF_V - vmin < 0.03, $sformatf(
          "output %.4f..%.4f V during the changes", vmin, vmax));
    tb.u_lib.check_no_fault("end of respace");
    report_checker();
  endtask
`endif

endmodule
