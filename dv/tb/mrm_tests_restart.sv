// =============================================================================
// mrm_tests_restart.sv : rail stop and restart with an update in flight
// =============================================================================

module mrm_tests_restart
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
  import mrm_dpi_pkg::*;
  import mrm_tb_pkg::*;
(
    input logic i_clk
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int NPHASE = 2;
  localparam int SS_STEP_TEST = 256;
  localparam int SAMPLE_GAP = 60;
  localparam int READ_AT = 24;
  localparam int ACCEPT_TO_DUTY = 18;
  localparam int RAW_FAR = -512;
  localparam int RAW_HANDOVER = -20;
  localparam int OPEN_BEFORE = 2;
  localparam int CLOSED_FILL = 18;
  localparam int END_CLOSED = 2;
  localparam int WAIT_UPDATES_MAX = 200;
  localparam int QUIET = 1500;
  localparam int QUIET_READ = 40;
  localparam int OUT_SETTLE = 3;
  localparam int RESTART_GAP = 5;
  localparam real PREBIAS_V = 0.74;
  localparam real LOAD_A = 2.0;
  localparam real WAKE_US = 2.0;

  // Codes of the Interface Specification, section 5
  localparam int ST_OFF = 0;
  localparam int ST_WAIT = 1;
  localparam int ST_SOFT_START = 2;
  localparam int ST_CLOSED = 3;
  localparam int STATUS_FAST = 2;
  localparam int STATUS_RAMP_CLOSED = 5;
  localparam int PHASE_ON = 3;
  localparam int PHASE_OFF_WAIT = 5;
  localparam int PHASE_ENABLE = 8;

  // Loop states of the C model
  localparam int MODEL_OFF = 0;
  localparam int MODEL_SS_OPEN = 2;
  localparam int MODEL_CLOSED = 3;

  typedef enum int {
    PLACE_OPEN,
    PLACE_HANDOVER,
    PLACE_CLOSED
  } place_e;

  typedef enum int {
    WATCH_NONE,
    WATCH_QUIET,
    WATCH_WAIT
  } watch_e;

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  function automatic bit own_test(input string name);
    case (name)
      "restart_open", "restart_handover", "restart_closed": return 1;
      default: return 0;
    endcase
  endfunction

  function automatic longint now();
    return tb.cycle;
  endfunction

  function automatic int arg_int(input string name, input int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  function automatic string place_name(input place_e place);
    case (place)
      PLACE_OPEN:     return "SS_OPEN";
      PLACE_HANDOVER: return "hand-over";
      default:        return "CLOSED";
    endcase
  endfunction

  function automatic string state_name(input int code);
    case (code)
      ST_OFF:        return "OFF";
      ST_WAIT:       return "WAIT";
      ST_SOFT_START: return "SOFT_START";
      default:       return "CLOSED";
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Error port driven by the test
  // ---------------------------------------------------------------------------
  logic   drv_verr_valid = 1'b0;
  verr_t  drv_verr_data = '0;
  longint strobe_at = -1;

  task automatic take_error_port();
    force tb.i_verr_valid = drv_verr_valid;
    force tb.i_verr_data = drv_verr_data;
  endtask

  task automatic give_error_port();
    release tb.i_verr_valid;
    release tb.i_verr_data;
  endtask

  task automatic wait_until(input longint at);
    while (now() < at) @(negedge i_clk);
  endtask

  // One strobe in the given cycle, set and cleared on falling edges
  task automatic strobe_in(input longint at, input int raw);
    wait_until(at);
    drv_verr_valid = 1'b1;
    drv_verr_data  = verr_t'(raw);
    strobe_at      = now();
    @(negedge i_clk);
    drv_verr_valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Edges after an arm point
  // ---------------------------------------------------------------------------
  longint arm_at = -1;
  longint off_at = -1;
  longint wait_at = -1;
  longint duty_q       [$];
  longint arrive_q     [$];
  longint aw_at = -1;
  longint w_at = -1;

  always @(posedge i_clk) begin : edges
    if (tb.u_dut.rst_n === 1'b1 && arm_at >= 0 && now() >= arm_at) begin
      if (off_at < 0 && tb.u_dut.loop_state == LOOP_OFF) off_at = now();
      if (off_at >= 0 && wait_at < 0 && tb.u_dut.loop_state == LOOP_WAIT) wait_at = now();
      if (tb.u_dut.duty_valid) duty_q.push_back(now());

      // A write has arrived in the cycle of the later of its two handshakes
      if (tb.i_axil_awvalid && tb.o_axil_awready) aw_at = now();
      if (tb.i_axil_wvalid && tb.o_axil_wready) w_at = now();
      if (aw_at >= 0 && w_at >= 0) begin
        arrive_q.push_back((aw_at > w_at) ? aw_at : w_at);
        aw_at = -1;
        w_at  = -1;
      end
    end
  end

  task automatic arm();
    arm_at  = now();
    off_at  = -1;
    wait_at = -1;
    aw_at   = -1;
    w_at    = -1;
    duty_q.delete();
    arrive_q.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Phase outputs while the loop waits
  // ---------------------------------------------------------------------------
  // The duty register reads zero from the cycle after the first OFF cycle,
  // and every sample in WAIT before the phases are ON gives D = 0, so no phase
  // may leave TRI in WAIT. In the quiet window after a stop the enables stay
  // low for OFF_MIN as well.
  watch_e      watch_mode = WATCH_NONE;
  longint      watch_from = 0;
  int unsigned watch_cycles = 0;
  longint      watch_bad_at = -1;
  string       watch_text = "";

  always @(posedge i_clk) begin : port_watch
    bit bad;
    if (watch_mode != WATCH_NONE && now() >= watch_from) begin
      bad = tb.o_pwm != '0 || (watch_mode == WATCH_QUIET && tb.o_phase_en != '0);
      if (bad && watch_bad_at < 0) begin
        watch_bad_at = now();
        watch_text   = $sformatf("pwm 0x%04h en 0x%02h", tb.o_pwm, tb.o_phase_en);
      end
      watch_cycles++;
    end
  end

  task automatic watch_start(input watch_e mode, input longint from);
    watch_cycles = 0;
    watch_bad_at = -1;
    watch_text   = "";
    watch_from   = from;
    watch_mode   = mode;
  endtask

  // Only cycles up to and including the last one given count
  task automatic watch_end(input string what, input longint last);
    watch_mode = WATCH_NONE;
    check(watch_cycles > 0, $sformatf("%s: no cycle of the phase outputs watched", what));
    check(watch_bad_at < 0 || watch_bad_at > last, $sformatf(
          "%s: %s in cycle %0d", what, watch_text, watch_bad_at));
  endtask

  // ---------------------------------------------------------------------------
  // Register reads and updates
  // ---------------------------------------------------------------------------
  int ff_now;
  int duty_max;

  function automatic int loop_of(input data_t status);
    return int'(status[1:0]);
  endfunction

  function automatic string status_text(input data_t status);
    string ramp;
    ramp = "";
    if (status[STATUS_RAMP_CLOSED]) ramp = ", closed ramp";
    return $sformatf("STATUS 0x%08h (%s%s)", status, state_name(loop_of(status)), ramp);
  endfunction

  // Open-ramp duty at r = n x SS_STEP (Block Specification, section 5.5)
  function automatic int ramp_duty(input int n);
    longint r;
    longint d;
    r = longint'(n) * longint'(SS_STEP_TEST);
    if (r > 65536) r = 65536;
    d = (longint'(ff_now) * r + (64'sd1 <<< 23)) >>> 24;
    return (d > duty_max) ? duty_max : int'(d);
  endfunction

  // Closed-ramp updates from the hand-over to CLOSED with one raw sample held,
  // the droop zero and ERR_SHIFT zero, so that ed is raw x 64 negated
  function automatic int ramp_updates(input int raw, input int vref, input int step);
    longint ed;
    longint tgt;
    longint tstep;
    longint band;
    longint lag;
    int n;
    ed    = -(longint'(raw) <<< 6);
    tgt   = ed;
    tstep = (10 * longint'(vref) * longint'((step == 0) ? 1 : step) + (64'sd1 <<< 15)) >>> 16;
    if (tstep < 1) tstep = 1;
    band = (16 * tstep > 1024) ? 16 * tstep : 1024;
    n    = 0;
    do begin
      lag = (tgt > 0) ? ed - tgt : tgt - ed;
      if (tgt != 0 && lag <= band)
        tgt = (tgt > 0) ? ((tgt > tstep) ? tgt - tstep : 0) : ((tgt < -tstep) ? tgt + tstep : 0);
      n++;
    end while (!(tgt == 0 && ed - tgt <= band) && n < 1000);
    return n;
  endfunction

  task automatic read_ff();
    data_t ff;
    data_t vinf;
    tb.u_lib.rd(A_FF, ff);
    tb.u_lib.rd(A_VIN_FILT, vinf);
    check(int'(ff[23:0]) == mrm_ref_ff(int'(RST_VREF), int'(vinf[15:0])), $sformatf(
          "FF 0x%06h at VIN_FILT %0d, model 0x%06h", ff[23:0], vinf[15:0],
          mrm_ref_ff(int'(RST_VREF), int'(vinf[15:0]))));
    ff_now = int'(ff[23:0]);
  endtask

  task automatic phases_on(output bit on);
    data_t data;
    on = 1;
    for (int p = 0; p < NPHASE; p++) begin
      tb.u_lib.rd(A_PHASE_STATUS_BASE + addr_t'(4 * p), data);
      if (int'(data[2:0]) != PHASE_ON) on = 0;
    end
  endtask

  // One sample, then STATUS and DUTY once its duty is out
  task automatic update(input int raw, output data_t status, output data_t duty);
    longint at;
    @(negedge i_clk);
    at = now();
    strobe_in(at, raw);
    wait_until(at + READ_AT);
    tb.u_lib.rd(A_STATUS, status);
    tb.u_lib.rd(A_DUTY, duty);
    wait_until(at + SAMPLE_GAP);
  endtask

  task automatic expect_step(input string what, input data_t status, input data_t duty,
                             input int state, input bit ramp_closed, input int duty_exp);
    string ramp;
    ramp = "";
    if (ramp_closed) ramp = " on the closed ramp";
    check(loop_of(status) == state && status[STATUS_RAMP_CLOSED] == ramp_closed, $sformatf(
          "%s: %s, expected %s%s", what, status_text(status), state_name(state), ramp));
    if (duty_exp >= 0)
      check(int'(duty[15:0]) == duty_exp, $sformatf(
            "%s: DUTY %0d, expected %0d", what, duty[15:0], duty_exp));
  endtask

  // ---------------------------------------------------------------------------
  // Soft start from WAIT with the error port held by the test
  // ---------------------------------------------------------------------------
  // Samples far below the window keep the open ramp going, and one sample
  // inside it hands over. Every update from the first SOFT_START one is kept,
  // so that each start can be compared with the first start after reset.
  int ref_status[$];
  int ref_duty  [$];
  int run_status[$];
  int run_duty  [$];

  task automatic keep(input data_t status, input data_t duty);
    run_status.push_back(int'(status[5:0]));
    run_duty.push_back(int'(duty[15:0]));
  endtask

  task automatic soft_start(input string what, input bit full);
    data_t status;
    data_t duty;
    bit ready;
    bit on_after;
    int waits;
    int ramp_n;

    run_status.delete();
    run_duty.delete();
    read_ff();

    // WAIT until an accepted sample finds the phases ready
    watch_start(WATCH_WAIT, now());
    waits = 0;
    do begin
      phases_on(ready);
      update(RAW_FAR, status, duty);
      if (loop_of(status) != ST_WAIT) break;
      check(int'(duty[15:0]) == 0, $sformatf(
            "%s: DUTY %0d after an update in WAIT, expected 0", what, duty[15:0]));
      check(!ready, $sformatf(
            "%s: %s after a sample with the phases ON, expected SOFT_START", what,
            status_text(status)));
      waits++;
    end while (waits < WAIT_UPDATES_MAX);
    watch_end($sformatf("%s, in WAIT", what), strobe_at + 1);
    phases_on(on_after);
    check(on_after, $sformatf("%s: loop out of WAIT with the phases not ON", what));

    // Open ramp from r = 0
    keep(status, duty);
    expect_step($sformatf("%s, first open-ramp update", what), status, duty, ST_SOFT_START, 0,
                ramp_duty(1));
    for (int n = 2; n <= OPEN_BEFORE; n++) begin
      update(RAW_FAR, status, duty);
      keep(status, duty);
      expect_step($sformatf("%s, open-ramp update %0d", what, n), status, duty, ST_SOFT_START, 0,
                  ramp_duty(n));
    end
    if (!full) return;

    // Hand-over, closed ramp and CLOSED
    update(RAW_HANDOVER, status, duty);
    keep(status, duty);
    expect_step($sformatf("%s, hand-over update", what), status, duty, ST_SOFT_START, 1,
                ramp_duty(OPEN_BEFORE + 1));
    ramp_n = ramp_updates(RAW_HANDOVER, int'(RST_VREF), SS_STEP_TEST);
    for (int n = 1; n <= ramp_n + END_CLOSED; n++) begin
      update(RAW_HANDOVER, status, duty);
      keep(status, duty);
      if (n < ramp_n)
        expect_step($sformatf("%s, closed-ramp update %0d of %0d", what, n, ramp_n), status, duty,
                    ST_SOFT_START, 1, -1);
      else
        expect_step($sformatf("%s, update %0d after the hand-over", what, n), status, duty,
                    ST_CLOSED, 0, -1);
    end
  endtask

  task automatic compare_with_reference(input string what);
    int count;
    int first;
    string differ;
    count = (run_status.size() < ref_status.size()) ? run_status.size() : ref_status.size();
    first = -1;
    for (int k = 0; k < count && first < 0; k++)
      if (run_status[k] != ref_status[k] || run_duty[k] != ref_duty[k]) first = k;
    differ = "";
    if (first >= 0)
      differ = $sformatf(": STATUS[5:0] 0x%02h DUTY %0d against 0x%02h DUTY %0d",
                         run_status[first], run_duty[first], ref_status[first], ref_duty[first]);
    else first = count;
    check(run_status.size() == ref_status.size() && differ == "", $sformatf(
          "%s: start differs from the first start after reset at update %0d of %0d%s", what,
          first, ref_status.size(), differ));
  endtask

  // ---------------------------------------------------------------------------
  // Rail control
  // ---------------------------------------------------------------------------
  // Cycles from a write of RAIL_EN, called on a falling edge, to the first
  // cycle of the loop in its new state. It is taken at the first stop of the
  // rail, so that every later stop can be placed on an exact cycle.
  int stop_lag = -1;

  // Vin must be seen before the rail is enabled, or VIN_UV latches, and the
  // open ramp needs an FF
  task automatic wait_vin_seen();
    data_t data;
    int polls;
    polls = 0;
    do begin
      tb.u_lib.rd(A_STATUS, data);
      if (data[4] || data[3]) tb.u_lib.wait_cycles(100);
      polls++;
    end while ((data[4] || data[3]) && polls < 100);
    check(!data[4] && !data[3], $sformatf("STATUS 0x%08h: VIN_UV or FF_STALE still set", data));
  endtask

  task automatic rail_on();
    tb.u_lib.wr(A_CTRL, tb.u_lib.ctrl_word(1));
  endtask

  // Rail off between updates, then one update in OFF, which gives D = 0
  task automatic rail_off(input string what);
    data_t status;
    data_t duty;
    longint at;
    @(negedge i_clk);
    at = now();
    arm();
    tb.u_lib.wr(A_CTRL, tb.u_lib.ctrl_word(0));
    wait_until(at + 20);
    if (stop_lag < 0) begin
      stop_lag = (off_at >= 0) ? int'(off_at - at) : 2;
      note($sformatf(
           "RAIL_EN write called in cycle %0d, arrived in cycle %0d, loop OFF from cycle %0d",
           at, (arrive_q.size() > 0) ? arrive_q[0] : -1, off_at));
      check(off_at > at, "loop not OFF within 20 cycles of the RAIL_EN write");
    end else begin
      check(off_at - at == stop_lag, $sformatf(
            "%s: loop OFF %0d cycles after the RAIL_EN write, %0d at the first stop", what,
            off_at - at, stop_lag));
    end
    update(RAW_FAR, status, duty);
    expect_step($sformatf("%s, update in OFF", what), status, duty, ST_OFF, 0, 0);
    mrm_plant_set("vc", PREBIAS_V);
  endtask

  // ---------------------------------------------------------------------------
  // One sweep point
  // ---------------------------------------------------------------------------
  // The sample of the swept update is strobed in cycle s and accepted in s + 1.
  // RAIL_EN is written so that the loop is OFF from s + 1 + lead, and written
  // again RESTART_GAP cycles later.
  task automatic stop_and_restart(input int raw, input int lead, output longint accept,
                                  output longint off_cycle, output longint duty_cycle,
                                  output int model_state);
    longint base;
    longint s;
    longint stop_call;
    longint start_call;
    bit late;
    string rises;

    @(negedge i_clk);
    base       = now();
    s          = base + stop_lag + 2;
    stop_call  = s + 1 + lead - stop_lag;
    start_call = stop_call + RESTART_GAP;
    accept     = s + 1;
    late       = 0;
    arm();
    fork
      // The model has taken the sample one cycle after the accept
      begin
        strobe_in(s, raw);
        wait_until(accept + 1);
        model_state = int'(mrm_ref_comp_get("used_state"));
      end
      begin
        wait_until(stop_call);
        tb.u_lib.wr(A_CTRL, tb.u_lib.ctrl_word(0));
        @(negedge i_clk);
        late = now() > start_call;
        wait_until(start_call);
        tb.u_lib.wr(A_CTRL, tb.u_lib.ctrl_word(1));
      end
    join
    @(negedge i_clk);
    wait_until(accept + ACCEPT_TO_DUTY + 2);

    off_cycle  = off_at;
    duty_cycle = -1;
    foreach (duty_q[k]) if (duty_cycle < 0 && duty_q[k] > accept) duty_cycle = duty_q[k];
    check(!late, "restart write called late, the first write had not ended");
    rises = "";
    foreach (arrive_q[k]) rises = {rises, $sformatf(" %0d", arrive_q[k])};
    check(arrive_q.size() == 2 && arrive_q[1] - arrive_q[0] == RESTART_GAP, $sformatf(
          "writes arrived in cycles%s, expected two %0d cycles apart", rises, RESTART_GAP));
    check(off_cycle == accept + lead && wait_at == off_cycle + RESTART_GAP, $sformatf(
          "loop OFF in cycle %0d and WAIT in %0d, expected %0d and %0d", off_cycle, wait_at,
          accept + lead, accept + lead + RESTART_GAP));
    check(duty_cycle < 0 || duty_cycle - accept <= ACCEPT_TO_DUTY, $sformatf(
          "duty %0d cycles after the accept, limit %0d", duty_cycle - accept, ACCEPT_TO_DUTY));
  endtask

  task automatic quiet_window(input string what, input longint off_cycle);
    data_t status;
    data_t data;
    longint finish;
    int reads;
    int bad_reads;

    finish = off_cycle + QUIET;
    watch_start(WATCH_QUIET, off_cycle + OUT_SETTLE);
    tb.u_lib.rd(A_DUTY, data);
    check(int'(data[15:0]) == 0, $sformatf(
          "%s: DUTY %0d after the restart, expected 0", what, data[15:0]));
    for (int p = 0; p < NPHASE; p++) begin
      tb.u_lib.rd(A_PHASE_STATUS_BASE + addr_t'(4 * p), data);
      check(int'(data[2:0]) == PHASE_OFF_WAIT && !data[PHASE_ENABLE], $sformatf(
            "%s: PHASE_STATUS[%0d] 0x%08h after the stop, expected OFF_WAIT with the enable low",
            what, p, data));
    end
    reads = 0;
    bad_reads = 0;
    while (now() + QUIET_READ < finish) begin
      tb.u_lib.rd(A_STATUS, status);
      reads++;
      if (!(loop_of(status) == ST_WAIT && !status[STATUS_RAMP_CLOSED] && !status[STATUS_FAST] &&
            status[11:8] == 0 && status[31:24] == 0)) begin
        if (bad_reads == 0)
          check(0, $sformatf(
                "%s: %s with no sample since the restart, expected WAIT with nothing switching",
                what, status_text(status)));
        bad_reads++;
      end
      tb.u_lib.wait_cycles(QUIET_READ);
    end
    wait_until(finish);
    check(reads > 0, $sformatf("%s: STATUS not read after the restart", what));
    if (bad_reads == 0) pass_n(1);
    else note($sformatf("%s: %0d of %0d STATUS reads not in WAIT", what, bad_reads, reads));
    watch_end($sformatf("%s, no sample since the restart", what), finish);
  endtask

  task automatic sweep_point(input place_e place, input int lead);
    string what;
    string kind;
    data_t status;
    data_t duty;
    int raw;
    int fails;
    int checked;
    int model_state;
    bit interrupted;
    longint accept;
    longint off_cycle;
    longint duty_cycle;

    if (lead == 0) what = $sformatf("%s, OFF in the accept cycle", place_name(place));
    else if (lead == 1) what = $sformatf("%s, OFF 1 cycle after the accept", place_name(place));
    else what = $sformatf("%s, OFF %0d cycles after the accept", place_name(place), lead);
    fails   = fail_count;
    checked = tb.u_dut.u_checker.updates_checked;

    // Soft start from OFF up to the swept update
    rail_on();
    soft_start(what, place == PLACE_CLOSED);
    raw = RAW_FAR;
    if (place == PLACE_HANDOVER) raw = RAW_HANDOVER;
    if (place == PLACE_CLOSED) begin
      for (int n = 0; n < CLOSED_FILL; n++) begin
        update(-1 - int'(random_below(4)), status, duty);
        check(loop_of(status) == ST_CLOSED, $sformatf(
              "%s: %s before the swept update, expected CLOSED", what, status_text(status)));
      end
      raw = -1 - int'(random_below(4));
    end

    // Stop with the update in flight, restart, no sample
    stop_and_restart(raw, lead, accept, off_cycle, duty_cycle, model_state);
    if (lead == 0)
      check(model_state == MODEL_OFF, $sformatf(
            "%s: model state %0d at the accept, expected OFF", what, model_state));
    else if (place == PLACE_CLOSED)
      check(model_state == MODEL_CLOSED, $sformatf(
            "%s: model state %0d at the accept, expected CLOSED", what, model_state));
    else
      check(model_state == MODEL_SS_OPEN, $sformatf(
            "%s: model state %0d at the accept, expected SS_OPEN", what, model_state));
    interrupted = off_cycle > accept && (duty_cycle < 0 || off_cycle < duty_cycle);
    kind = "update not interrupted";
    if (interrupted) kind = "interrupted";
    else if (off_cycle == accept) kind = "update in OFF";
    quiet_window(what, off_cycle);

    // Samples again, a soft start as after reset and the rail off
    soft_start($sformatf("%s, after the restart", what), 1);
    compare_with_reference($sformatf("%s, after the restart", what));
    rail_off(what);
    check(tb.u_dut.u_checker.updates_checked > checked, $sformatf(
          "%s: no update compared with the model", what));
    $display(
        "%s: sample accepted in cycle %0d, loop OFF in %0d, duty in %0d, %s, %0d checks failed",
        what, accept, off_cycle, duty_cycle, kind, fail_count - fails);
  endtask

  // ---------------------------------------------------------------------------
  // Sweep over the cycles of one update
  // ---------------------------------------------------------------------------
  task automatic sweep(input place_e place);
    int first;
    int last;

    first = arg_int("FIRST_LEAD", 0);
    last  = arg_int("LAST_LEAD", ACCEPT_TO_DUTY + 1);

    tb.u_lib.set_defaults();
    tb.u_lib.n_phase = NPHASE;
    tb.u_lib.ss_step = SS_STEP_TEST;

    // Plant with a steady FF, quick wake-up and the output near its target
    mrm_plant_set("vin_noise", 0.0);
    for (int p = 0; p < NPHASE; p++) mrm_plant_set($sformatf("wake_us%0d", p), WAKE_US);
    mrm_plant_set("vc", PREBIAS_V);
    tb.u_lib.set_load(LOAD_A, 1000.0, 0);
    tb.u_lib.configure();
    duty_max = tb.u_lib.duty_lim >>> 16;

    // The bus runs without random delays, so that each write lands on its cycle
    tb.u_axi.zero_delay = 1;
    wait_vin_seen();
    take_error_port();

    // First start after reset, kept as the reference
    rail_on();
    soft_start("first start after reset", 1);
    ref_status = run_status;
    ref_duty   = run_duty;
    rail_off("first start after reset");

    for (int lead = first; lead <= last; lead++) sweep_point(place, lead);

    give_error_port();
    tb.u_axi.zero_delay = 0;
  endtask

  task automatic run(input string name);
    case (name)
      "restart_open":     sweep(PLACE_OPEN);
      "restart_handover": sweep(PLACE_HANDOVER);
      "restart_closed":   sweep(PLACE_CLOSED);
      default:            check(0, $sformatf("unknown restart test %s", name));
    endcase
  endtask

endmodule
