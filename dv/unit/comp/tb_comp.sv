// =============================================================================
// tb_comp.sv : compensator unit bench against the C reference model
// =============================================================================

module tb_comp;
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
  import mrm_dpi_pkg::*;

  // ---------------------------------------------------------------------------
  // Run length and limits
  // ---------------------------------------------------------------------------
  localparam int RANDOM_UPDATES = 20000;
  localparam int TWIN_UPDATES = 100000;
  localparam int DUTY_LATENCY = 18;
  localparam int FAST_LATENCY = 5;
  localparam int SETTLE = DUTY_LATENCY + 1;
  localparam int TWIN_TOL = 2;
  localparam int MAX_REPORTS = 40;

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------
  logic               clk = 1'b0;
  logic               rst_n;
  cfg_t               cfg;
  logic               err_valid;
  verr_t              err_raw;
  verrf_t             err_filt;
  logic               itot_valid;
  itot_t              itot;
  logic               ff_valid;
  ff_t                ff;
  logic               ff_stale;
  logic               rv_valid;
  rv_t                rv;
  logic               rv_ok;
  logic               trunc_flag;
  logic               accept;
  logic               rail_run;
  logic               phases_ready;
  bank_t              bank;
  logic               bank_change;
  logic               coef_commit;
  bank_t              coef_commit_bank;
  logic               drop_clr;
  logic               duty_valid;
  duty_t              duty;
  loop_state_e        loop_state;
  logic               fast;
  logic               ss_skip;
  logic               e_valid;
  err_t               e_value;
  droop_t             droop;
  ufix_t              u_value;
  ufix_t              integ;
  logic        [15:0] drop_count;
  logic               coef_pending;
  logic               ss_timeout;

  always #5 clk = ~clk;

  mrm_comp u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_err_valid       (err_valid),
      .i_err_raw         (err_raw),
      .i_err_filt        (err_filt),
      .i_itot_valid      (itot_valid),
      .i_itot            (itot),
      .i_share_valid     (1'b0),
      .i_share           ('0),
      .i_ff_valid        (ff_valid),
      .i_ff              (ff),
      .i_ff_stale        (ff_stale),
      .i_rv_valid        (rv_valid),
      .i_rv              (rv),
      .i_rv_ok           (rv_ok),
      .i_rail_run        (rail_run),
      .i_phases_ready    (phases_ready),
      .i_trunc_flag      (trunc_flag),
      .o_accept          (accept),
      .i_bank            (bank),
      .i_bank_change     (bank_change),
      .i_coef_commit     (coef_commit),
      .i_coef_commit_bank(coef_commit_bank),
      .i_drop_clr        (drop_clr),
      .o_duty_valid      (duty_valid),
      .o_duty            (duty),
      .o_loop_state      (loop_state),
      .o_fast            (fast),
      .o_ss_skip         (ss_skip),
      .o_ss_timeout      (ss_timeout),
      .o_e_valid         (e_valid),
      .o_e               (e_value),
      .o_droop           (droop),
      .o_u               (u_value),
      .o_integ           (integ),
      .o_drop_count      (drop_count),
      .o_coef_pending    (coef_pending)
  );

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  typedef struct {
    longint cycle;
    longint duty;
    longint e;
    longint droop;
    longint u;
    longint i_law;
    longint fast;
    longint ss_skip;
    longint pending;
    int     state_before;
    int     state_after;
    bit     fast_rise;
    bit     droop_checked;
    bit     disturbed;
    longint stop_cycle;
    bit     twin;
    real    twin_u;
    real    twin_d;
  } update_t;

  update_t         duty_queue      [$];
  update_t         e_queue         [$];
  update_t         settle_queue    [$];
  update_t         duty_hold;
  longint          duty_hold_value;
  longint          duty_hold_cycle;
  bit              duty_hold_valid;

  longint          cycle;
  longint          passed;
  longint          failed;
  int              reports;
  longint          drop_base;
  longint          drop_history    [4];
  longint          last_accept;
  longint          last_sample;
  longint          last_itot;
  longint          last_rail_stop;
  longint          last_commit;
  longint          last_cfg_change;
  longint          shadow_hold;
  longint          pending_clear;
  longint          quiet_until;
  int              state_before;
  int              pending_state;
  bit              outstanding;
  bit              twin_phase;
  real             twin_max;
  real             twin_u_max;
  longint          twin_umax;
  longint          twin_frozen;
  bit              trace;
  longint          seen_reinit;
  longint          seen_fast;
  longint          seen_close;
  longint          seen_stop;
  longint          seen_sat;
  longint          seen_state      [8];
  longint          seen_handover;
  longint          seen_release;
  longint          seen_trunc;
  longint          seen_rv_lost;
  longint          accepts_seen;
  bit              trunc_hold;
  int              trunc_percent;
  logic    [211:0] cfg_sent;
  bit              rv_ok_next;
  bit              rv_ok_due;
  longint          timeout_due;
  longint          seen_timeout;
  longint          timeout_pulses;
  bit      [  2:0] request_mask;
  longint          twin_over;
  longint          twin_count;

  // Bank shifts of the unit: applied, held by a freeze rule, or out of range
  longint          shift_applied;
  longint          shift_held;
  longint          shift_unfit;

  always @(posedge clk) begin
    if (!rst_n) begin
      shift_applied <= 0;
      shift_held    <= 0;
      shift_unfit   <= 0;
    end else if (u_dut.u_law.i_closed_ok && u_dut.u_law.shift_r &&
                 u_dut.step_r == comp_step_t'(COMP_STEP_REINIT)) begin
      if (u_dut.u_law.shift_apply) shift_applied <= shift_applied + 1;
      else if (!u_dut.u_law.shift_fits_r) shift_unfit <= shift_unfit + 1;
      else if (u_dut.u_law.shift_held) shift_held <= shift_held + 1;
    end
  end

  // accept strobes of the unit, counted against the model at the end
  always @(posedge clk) begin
    if (!rst_n) accepts_seen <= 0;
    else if (accept) accepts_seen <= accepts_seen + 1;
  end

  function automatic void check(string what, longint seen, longint expected);
    if (seen == expected) begin
      passed++;
    end else begin
      failed++;
      if (reports < MAX_REPORTS) begin
        reports++;
        $display("FAIL cycle %0d %s: expected %0d, seen %0d", cycle, what, expected, seen);
      end
    end
  endfunction

  function automatic void check_true(string what, bit ok);
    check(what, longint'(ok), 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  function automatic int range(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic idle_inputs();
    err_valid  = 1'b0;
    itot_valid = 1'b0;
    ff_valid   = 1'b0;
    rv_valid   = 1'b0;
    trunc_flag = trunc_hold;
    if (rv_ok_due) rv_ok = rv_ok_next;
    rv_ok_due = 1'b0;
    bank_change = 1'b0;
    coef_commit = 1'b0;
    drop_clr    = 1'b0;
  endtask

  function automatic logic [211:0] cfg_word();
    return {
      cfg.settle_band,
      cfg.settle_count,
      cfg.duty_min,
      cfg.duty_max,
      cfg.ss_step,
      cfg.ss_timeout,
      cfg.vref,
      cfg.period,
      cfg.min_on,
      cfg.fp_entry,
      cfg.fp_exit,
      cfg.fp_slope,
      cfg.fp_max_on,
      cfg.fp_holdoff,
      cfg.slope_en,
      cfg.skip_en,
      cfg.skip_margin
    };
  endfunction

  task automatic send_cfg();
    mrm_ref_comp_cfg(int'(cfg.duty_min), int'(cfg.duty_max), int'(cfg.ss_step),
                     int'(cfg.ss_timeout), int'(cfg.vref), int'(cfg.skip_en), int'(cfg.period),
                     int'(cfg.min_on), int'(cfg.fp_entry), int'(cfg.fp_exit), int'(cfg.fp_slope),
                     int'(cfg.slope_en), int'(cfg.fp_max_on), int'(cfg.fp_holdoff));
    mrm_ref_comp_skip_margin(int'(cfg.skip_margin));
    mrm_ref_comp_settle(int'(cfg.settle_band), int'(cfg.settle_count));
    cfg_sent = cfg_word();
  endtask

  // Reciprocal of the present VREF, as the divider client gives it, with its
  // valid flag from the next cycle
  task automatic send_rv(bit ok);
    int value = mrm_ref_rcp(int'(cfg.vref));
    rv_valid   = value >= 0;
    rv         = (value >= 0) ? rv_t'(value) : rv;
    rv_ok_next = ok && value >= 0;
    rv_ok_due  = 1'b1;
  endtask

  task automatic random_cfg();
    cfg.duty_min = chance(50) ? 16'd0 : 16'(range(0, 3000));
    cfg.duty_max = chance(20) ? 16'hFFFF : 16'(range(3000, 20000));
    // limits crossed, where DUTY_MAX wins the clamp and both flags can be set
    if (chance(5)) begin
      cfg.duty_min = 16'(range(3001, 20000));
      cfg.duty_max = 16'(range(3000, int'(cfg.duty_min) - 1));
    end
    cfg.ss_step = chance(20) ? 16'hFFFF : 16'(range(1, 20000));
    cfg.fp_entry = chance(30) ? 16'hFFFF : 16'(range(0, 4000));
    cfg.fp_exit = s16_t'(range(-2000, 2000));
    cfg.fp_slope = chance(30) ? 16'hFFFF : 16'(range(0, 4000));
    cfg.slope_en = chance(50);
    cfg.fp_max_on = 16'(range(0, 6));
    cfg.fp_holdoff = 16'(range(0, 6));
    cfg.settle_band = chance(70) ? settle_band_t'(range(128, 512)) : settle_band_t'(range(0, 4095));
    cfg.settle_count = chance(70) ? settle_count_t'(range(0, 12)) : settle_count_t'(range(0, 255));
    cfg.rll = 16'(range(0, 3000));
    cfg.ll_en = chance(60);
    cfg.ll_k = chance(40) ? '0 : ll_k_t'(range(1, LL_K_MAX));
    cfg.skip_en = chance(40);
    cfg.skip_margin = chance(50) ? RST_SKIP_MARGIN : margin_t'(range(1, 400));
    cfg.period = period_t'(range(360, 900));
    cfg.ss_timeout = chance(40) ? 16'(range(0, 2)) : RST_SS_TIMEOUT;
    cfg.min_on = 8'(range(0, 40));
    cfg.vref = chance(5) ? 16'(range(0, 1700)) : 16'(range(1700, 12800));
    trunc_percent = chance(30) ? 0 : range(5, 60);
  endtask

  // Designed banks for every phase count, or small random banks
  coef_set_t designed[8];

  task automatic design_banks();
    int ki, b0, b1, b2, a1, a2, g;
    for (int n = 0; n < 8; n++) begin
      mrm_ref_design(n + 1, n < 4 ? 360 : 540, 12.0, ki, b0, b1, b2, a1, a2, g);
      designed[n].ki = coef_t'(ki);
      designed[n].b0 = coef_t'(b0);
      designed[n].b1 = coef_t'(b1);
      designed[n].b2 = coef_t'(b2);
      designed[n].a1 = coef_t'(a1);
      designed[n].a2 = coef_t'(a2);
      designed[n].g  = coef_t'(g);
    end
  endtask

  task automatic random_shadow(bit use_design);
    if (use_design) begin
      cfg.coef_shadow = designed[$urandom_range(7)];
    end else begin
      cfg.coef_shadow.ki = coef_t'(range(-20000, 20000));
      cfg.coef_shadow.b0 = coef_t'(range(-3000000, 3000000));
      cfg.coef_shadow.b1 = coef_t'(range(-300000, 300000));
      cfg.coef_shadow.b2 = coef_t'(range(-3000000, 3000000));
      cfg.coef_shadow.a1 = coef_t'(range(-6000000, 0));
      cfg.coef_shadow.a2 = coef_t'(range(0, 2000000));
      cfg.coef_shadow.g  = coef_t'(range(-4000000, 4000000));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Model events for the inputs of this cycle
  // ---------------------------------------------------------------------------
  task automatic model_events();
    update_t u;
    int      accepted;
    int      state_prev;
    longint  fast_before;
    longint  pending_before;
    bit      trunc;

    // the duty of an update shows its state before any request of the cycle
    if (duty_valid) mrm_ref_comp_duty(cycle);
    mrm_ref_comp_rv(cycle, int'(rv_valid), int'(rv), int'(rv_ok));
    if (cfg_word() != cfg_sent) send_cfg();

    state_prev     = int'(mrm_ref_comp_get("state"));
    fast_before    = mrm_ref_comp_get("fast");
    pending_before = mrm_ref_comp_get("pending");
    if (err_valid) begin
      last_sample = cycle;
      trunc = chance(trunc_percent);
      accepted = mrm_ref_comp_sample(cycle, int'(err_raw), int'(err_filt), int'(phases_ready),
                                     int'(trunc));
      if (accepted != 0) begin
        // protection registers T in the accept cycle and shows it from the next
        trunc_hold      = trunc;
        u.cycle         = cycle;
        u.duty          = mrm_ref_comp_get("duty");
        u.e             = mrm_ref_comp_get("e");
        u.droop         = mrm_ref_comp_get("droop");
        u.u             = mrm_ref_comp_get("u");
        u.i_law         = mrm_ref_comp_get("i");
        u.fast          = mrm_ref_comp_get("fast");
        u.ss_skip       = mrm_ref_comp_get("ss_skip");
        u.pending       = mrm_ref_comp_get("pending");
        u.state_before  = state_prev;
        u.state_after   = int'(mrm_ref_comp_get("state"));
        u.fast_rise     = u.fast != 0 && fast_before == 0;
        u.droop_checked = cycle - last_itot > 4;
        u.disturbed     = 1'b0;
        u.stop_cycle    = -1;
        u.twin          = 1'b0;
        if (twin_phase) twin_update(u);
        duty_queue.push_back(u);
        e_queue.push_back(u);
        settle_queue.push_back(u);
        last_accept = cycle;
        if (pending_before != 0 && u.pending == 0) pending_clear = cycle + SETTLE;
        seen_reinit += mrm_ref_comp_get("reinit");
        seen_handover += mrm_ref_comp_get("handover");
        seen_release += mrm_ref_comp_get("release");
        seen_fast += longint'(u.fast_rise);
        seen_close += longint'(u.state_before == LOOP_SS_CLOSED && u.state_after == LOOP_CLOSED);
        seen_trunc += longint'(trunc && u.state_before inside {LOOP_SS_CLOSED, LOOP_CLOSED});
        seen_sat += longint'(u.u == 8388607 || u.u == -8388608);
        seen_state[u.state_before]++;
        state_before = state_prev;
        outstanding  = 1'b1;
        if (mrm_ref_comp_get("ss_timeout") != 0) begin
          timeout_due = cycle + 1;
          seen_timeout++;
        end
      end
    end

    mrm_ref_comp_rail(cycle, int'(rail_run));
    mrm_ref_comp_ff(cycle, int'(ff_valid), int'(ff), int'(ff_stale));
    if (itot_valid) begin
      mrm_ref_comp_itot(cycle, int'(itot), int'(cfg.rll), int'(cfg.ll_en), int'(cfg.ll_k));
      last_itot = cycle;
    end
    if (bank_change) mrm_ref_comp_bank(cycle, int'(bank));
    if (trace && (bank_change || coef_commit || rail_run != (state_prev != LOOP_OFF))) begin
      $display("trace %0d: bank_change %0d bank %0d commit %0d to %0d rail %0d state %0d", cycle,
               bank_change, bank, coef_commit, coef_commit_bank, rail_run, state_prev);
    end
    if (coef_commit) begin
      mrm_ref_comp_commit(cycle, int'(coef_commit_bank), int'(cfg.coef_shadow.ki),
                          int'(cfg.coef_shadow.b0), int'(cfg.coef_shadow.b1),
                          int'(cfg.coef_shadow.b2), int'(cfg.coef_shadow.a1),
                          int'(cfg.coef_shadow.a2), int'(cfg.coef_shadow.g));
      last_commit = cycle;
    end

    // a stopped rail ends every check that waits on the loop state
    if (!rail_run && state_prev != LOOP_OFF) begin
      last_rail_stop = cycle;
      state_before   = LOOP_OFF;
      foreach (settle_queue[n]) settle_queue[n].disturbed = 1'b1;
      foreach (duty_queue[n]) if (duty_queue[n].stop_cycle < 0) duty_queue[n].stop_cycle = cycle;
      if (duty_hold_valid && duty_hold.stop_cycle < 0) duty_hold.stop_cycle = cycle;
      if (outstanding && cycle - last_accept <= DUTY_LATENCY) seen_stop++;
    end

    for (int n = 0; n < 3; n++) drop_history[n] = drop_history[n+1];
    drop_history[3] = mrm_ref_comp_get("drops");
  endtask

  // ---------------------------------------------------------------------------
  // Output checks for this cycle
  // ---------------------------------------------------------------------------
  // A rail stop from the accept cycle to two cycles before the duty puts the
  // loop OFF inside the update, which then gives D = 0
  task automatic check_duty(update_t u, longint value, longint at);
    if (u.stop_cycle >= u.cycle && u.stop_cycle <= at - 2) begin
      check("duty after a rail stop", value, 0);
    end else begin
      check("duty", value, u.duty);
    end
    if (u.twin) twin_duty_error(u, value);
  endtask

  task automatic check_outputs();
    longint model_state;
    bit     drop_ok;

    // duty of the previous cycle, now that a rail stop in that cycle is known
    if (duty_hold_valid) begin
      check_duty(duty_hold, duty_hold_value, duty_hold_cycle);
      duty_hold_valid = 1'b0;
    end

    // duty and its latency
    while (duty_queue.size() > 0 && cycle - duty_queue[0].cycle > DUTY_LATENCY) begin
      check("duty given within the latency", 0, 1);
      void'(duty_queue.pop_front());
    end
    if (duty_valid) begin
      if (duty_queue.size() == 0) begin
        check("duty_valid without an accepted sample", 1, 0);
      end else begin
        update_t u = duty_queue.pop_front();
        check_true("duty latency", cycle - u.cycle <= DUTY_LATENCY);
        duty_hold       = u;
        duty_hold_value = longint'(duty);
        duty_hold_cycle = cycle;
        duty_hold_valid = 1'b1;
        outstanding     = 1'b0;
      end
    end

    // soft-start timeout, one pulse in the cycle after the accept
    if (ss_timeout) timeout_pulses++;
    if (ss_timeout || cycle == timeout_due) begin
      check("o_ss_timeout in the cycle after the accept", longint'(ss_timeout),
            longint'(cycle == timeout_due));
    end

    // loop error
    while (e_queue.size() > 0 && cycle - e_queue[0].cycle > DUTY_LATENCY) begin
      check("e given within the latency", 0, 1);
      void'(e_queue.pop_front());
    end
    if (e_valid) begin
      if (e_queue.size() == 0) begin
        check("e_valid without an accepted sample", 1, 0);
      end else begin
        update_t u = e_queue.pop_front();
        check("e", longint'(e_value), u.e);
      end
    end

    // fast path rise
    if (settle_queue.size() > 0 && settle_queue[0].fast_rise &&
        cycle - settle_queue[0].cycle == FAST_LATENCY && !settle_queue[0].disturbed) begin
      check("fast high within 5 cycles of the sample", longint'(fast), 1);
    end

    // state of the update once it has settled
    while (settle_queue.size() > 0 && cycle - settle_queue[0].cycle >= SETTLE) begin
      update_t u = settle_queue.pop_front();
      if (trace) begin
        $display("trace %0d: state %0d->%0d e %0d u %0d/%0d i %0d/%0d fast %0d/%0d skip %0d/%0d%s",
                 u.cycle, u.state_before, u.state_after, u.e, u.u, u_value, u.i_law, integ, u.fast,
                 fast, u.ss_skip, ss_skip, u.disturbed ? " disturbed" : "");
      end
      if (!u.disturbed) begin
        check("u", longint'(u_value), u.u);
        check("integrator", longint'(integ), u.i_law);
        if (u.twin) twin_u_error(u, u_value);
        check("fast", longint'(fast), u.fast);
        check("ss_skip", longint'(ss_skip), u.ss_skip);
        if (u.droop_checked && cycle - last_itot > SETTLE + 4) begin
          check("droop", longint'(droop), u.droop);
        end
        if (last_commit < u.cycle) check("coef_pending", longint'(coef_pending), u.pending);
      end
    end

    // loop state: during an update either side of its transition is allowed
    model_state = mrm_ref_comp_get("state");
    if (outstanding && cycle - last_accept <= DUTY_LATENCY) begin
      check_true("loop state during an update",
                 longint'(loop_state) == model_state || int'(loop_state) == state_before);
    end else begin
      check("loop state", longint'(loop_state), model_state);
    end

    // drop count, allowing up to three cycles to count
    drop_ok = 1'b0;
    for (int n = 0; n < 4; n++) begin
      if (longint'(drop_count) == drop_history[n] - drop_base) drop_ok = 1'b1;
    end
    check_true("drop count", drop_ok);
  endtask

  // ---------------------------------------------------------------------------
  // Real-valued twin over the unsaturated run
  // ---------------------------------------------------------------------------
  // The twin runs on the model's e at each closed update and is compared with
  // the unit's own u and duty once they come out.
  localparam longint TWIN_FF = longint'(1) << 20;

  task automatic twin_reload();
    mrm_twin_load(int'(mrm_ref_comp_get("ki")), int'(mrm_ref_comp_get("b0")), int'(mrm_ref_comp_get(
                  "b1")), int'(mrm_ref_comp_get("b2")), int'(mrm_ref_comp_get("a1")),
                  int'(mrm_ref_comp_get("a2")));
    mrm_twin_state(mrm_ref_comp_get("state_i"), mrm_ref_comp_get("state_p1"), mrm_ref_comp_get(
                   "state_p2"), mrm_ref_comp_get("state_e1"), mrm_ref_comp_get("state_e2"));
  endtask

  task automatic twin_update(ref update_t u);
    real twin_u;
    if (u.state_before != LOOP_CLOSED) return;
    twin_u   = mrm_twin_update(real'(u.e));
    u.twin   = 1'b1;
    u.twin_u = twin_u;
    u.twin_d = mrm_twin_duty(twin_u, int'(TWIN_FF));
    if (mrm_ref_comp_get(
            "high"
        ) != 0 || mrm_ref_comp_get(
            "low"
        ) != 0 || mrm_ref_comp_get(
            "fast"
        ) != 0 || mrm_ref_comp_get(
            "trunc"
        ) != 0 || mrm_ref_comp_get(
            "p"
        ) == 64'sd2147483647 || mrm_ref_comp_get(
            "p"
        ) == -64'sd2147483648)
      twin_frozen++;
    if (u.u > twin_umax) twin_umax = u.u;
    if (-u.u > twin_umax) twin_umax = -u.u;
    twin_count++;
    if (mrm_ref_comp_get("reinit") != 0 || mrm_ref_comp_get("release") != 0) twin_reload();
  endtask

  task automatic twin_duty_error(update_t u, longint value);
    real error = real'(value) - u.twin_d;
    if (error < 0) error = -error;
    if (error > twin_max) twin_max = error;
    if (error > TWIN_TOL) twin_over++;
  endtask

  task automatic twin_u_error(update_t u, ufix_t value);
    real error = real'(longint'(value)) - u.twin_u;
    if (error < 0) error = -error;
    if (error > twin_u_max) twin_u_max = error;
    if (error > TWIN_TOL) twin_over++;
  endtask

  // ---------------------------------------------------------------------------
  // One cycle: drive at the falling edge, the unit samples at the rising edge
  // ---------------------------------------------------------------------------
  task automatic step();
    @(negedge clk);
    cycle++;
  endtask

  task automatic end_cycle();
    model_events();
    @(posedge clk);
  endtask

  // Next sample: mostly spaced 24 or more, sometimes closer to test drops
  longint next_sample;

  function automatic longint sample_gap(bit allow_close);
    if (allow_close && chance(12)) return longint'(range(1, 23));
    return longint'(range(24, 70));
  endfunction

  // Error right at a fast-path threshold
  task automatic boundary_sample();
    longint target;
    longint held = mrm_ref_comp_get("droop_held");
    case ($urandom_range(
        5
    ))
      0: target = longint'(cfg.fp_entry);
      1: target = longint'(cfg.fp_entry) + 1;
      2: target = longint'(cfg.fp_exit);
      3: target = longint'(cfg.fp_exit) - 1;
      4: target = mrm_ref_comp_get("e") + longint'(cfg.fp_slope);
      default: target = mrm_ref_comp_get("e") + longint'(cfg.fp_slope) + 1;
    endcase
    if (-(target + held) >= -32768 && -(target + held) <= 32767) begin
      err_filt = verrf_t'(-(target + held));
    end
  endtask

  task automatic random_cycle(bit allow_close, bit allow_requests);
    bit     near_sample;
    longint model_state = mrm_ref_comp_get("state");
    bit     pending = mrm_ref_comp_get("pending") != 0;
    bit     commit_ok;
    idle_inputs();

    if (cycle >= next_sample) begin
      err_valid = 1'b1;
      err_raw   = verr_t'(range(-40, 40));
      // outside the window ADC's range the open ramp runs on
      if (chance((model_state inside {LOOP_WAIT, LOOP_SS}) ? 85 : 15)) begin
        err_raw = chance(50) ? -10'sd512 : 10'sd511;
      end
      if (chance(5)) err_raw = verr_t'(range(-512, 511));
      err_filt = chance(50) ? verrf_t'(signed'(err_raw) * 64) : verrf_t'(range(-5000, 5000));
      if (chance(3)) err_filt = verrf_t'(range(-32768, 32767));
      if (model_state == LOOP_CLOSED && cycle - last_itot > 4 && chance(15)) boundary_sample();
      next_sample = cycle + sample_gap(allow_close);
    end
    near_sample = err_valid || next_sample - cycle <= 2 || cycle - last_sample <= 2;

    // total-current updates come at most every other cycle, as from the sense unit
    if (chance(1) && cycle - last_itot > 1) begin
      itot_valid = 1'b1;
      itot       = itot_t'(chance(90) ? range(-500, 20000) : range(-524288, 524287));
    end

    // a fresh FF clears stale, and stale may rise again away from samples
    if (chance(1)) begin
      ff_valid = 1'b1;
      ff       = ff_t'(range(600000, 1600000));
      ff_stale = 1'b0;
    end else if (!ff_stale && !near_sample && $urandom_range(1999) == 0) begin
      ff_stale = 1'b1;
    end

    if (chance(2) && !near_sample) phases_ready = chance(80);

    // Reciprocal results and its valid flag change away from samples
    if (!near_sample && chance(1)) begin
      send_rv(chance(85));
    end else if (rv_ok && !near_sample && $urandom_range(1999) == 0) begin
      rv_ok = 1'b0;
      seen_rv_lost++;
    end

    // Limits and diode emulation written in the accept cycle or just after it
    if (allow_close && (err_valid || cycle - last_sample <= 3) && chance(3)) begin
      cfg.duty_min = chance(60) ? 16'd0 : 16'(range(0, 3000));
      cfg.duty_max = chance(20) ? 16'hFFFF : 16'(range(3000, 20000));
      cfg.skip_en  = chance(50);
    end

    // Requests land anywhere, the hand-over and the last closed-ramp update included
    if (allow_requests) begin
      if (request_mask[0] && chance(1)) begin
        bank_change = 1'b1;
        bank        = bank_t'($urandom_range(3));
      end
      // a second commit waits until the first has been applied, as the registers refuse it
      commit_ok = !pending && cycle > pending_clear && cycle > shadow_hold;
      if (request_mask[2:1] != 0 && commit_ok && chance(1)) begin
        coef_commit      = 1'b1;
        coef_commit_bank = bank;
        if (request_mask[2] && (!request_mask[1] || chance(40))) begin
          coef_commit_bank = bank_t'(int'(bank) + range(1, 3));
        end
      end
    end

    // the shadow set stays still while a commit waits for its update
    if (coef_commit || pending) shadow_hold = cycle + 3;
    if (chance(1) && cycle > shadow_hold) random_shadow(chance(60));
  endtask

  // ---------------------------------------------------------------------------
  // Random run with rail cycling, stale FF, drops and requests
  // ---------------------------------------------------------------------------
  task automatic random_run(int updates);
    longint start = mrm_ref_comp_get("updates");
    longint rail_toggle = cycle + range(200, 3000);
    while (mrm_ref_comp_get(
        "updates"
    ) - start < updates) begin
      step();
      check_outputs();
      random_cycle(1'b1, 1'b1);

      // rail edges land at random or while an update is under way
      if (cycle >= rail_toggle && !err_valid && next_sample - cycle > 3 &&
          (cycle - last_accept inside {[1 : DUTY_LATENCY - 1]} || chance(
              5
          ))) begin
        rail_run    = chance(70) ? 1'b1 : ~rail_run;
        rail_toggle = cycle + range(300, 8000);
      end
      if (!rail_run && cycle - last_accept > SETTLE && next_sample - cycle > 3 &&
          cycle - last_itot > 5 && !itot_valid && chance(
              1
          )) begin
        random_cfg();
        send_cfg();
      end
      if ($urandom_range(
              4999
          ) == 0 && !err_valid && cycle - last_sample > 3 && next_sample - cycle > 3) begin
        drop_clr  = 1'b1;
        drop_base = drop_history[3];
      end
      end_cycle();
    end
  endtask

  // Stale FF episode: the loop waits in WAIT until a fresh FF arrives
  task automatic stale_episode();
    repeat (range(
        100, 400
    )) begin
      bit stale = ff_stale;
      step();
      check_outputs();
      random_cycle(1'b0, 1'b0);
      ff_valid = 1'b0;
      ff_stale = stale;
      if (!err_valid && next_sample - cycle > 2 && cycle - last_sample > 2) ff_stale = 1'b1;
      end_cycle();
    end
  endtask

  // Soft start held in WAIT by phases that are not ready, with SS_TIMEOUT 1
  task automatic timeout_episode();
    longint timeouts_start = seen_timeout;
    longint pulses_start = timeout_pulses;
    int     samples = 0;

    for (int n = 0; n < 30; n++) begin
      step();
      check_outputs();
      idle_inputs();
      rail_run = 1'b0;
      if (n == 20) begin
        cfg.ss_timeout = 16'd1;
        phases_ready   = 1'b0;
      end
      end_cycle();
    end
    while (samples < 300 || cycle - last_accept <= SETTLE) begin
      step();
      check_outputs();
      idle_inputs();
      rail_run = 1'b1;
      if (cycle >= next_sample && samples < 300) begin
        err_valid   = 1'b1;
        err_raw     = -10'sd512;
        err_filt    = -16'sd32768;
        next_sample = cycle + 24;
        samples++;
      end
      end_cycle();
    end
    phases_ready   = 1'b1;
    cfg.ss_timeout = RST_SS_TIMEOUT;
    check("timeouts of the held soft start", seen_timeout - timeouts_start, 1);
    check("o_ss_timeout pulses of the held soft start", timeout_pulses - pulses_start, 1);
  endtask

  // Closed ramp held by its lag until the 256th sample, which is the last
  // closed-ramp update and still times out with SS_TIMEOUT 1
  task automatic timeout_close_episode();
    longint timeouts_start = seen_timeout;
    longint pulses_start = timeout_pulses;
    int     saved_trunc = trunc_percent;

    for (int n = 0; n < 40; n++) begin
      step();
      check_outputs();
      idle_inputs();
      rail_run = 1'b0;
      if (n == 20) begin
        cfg.ll_en      = 1'b0;
        cfg.ll_k       = '0;
        itot_valid     = 1'b1;
        itot           = '0;
        cfg.ss_timeout = 16'd1;
        cfg.ss_step    = 16'd64;
        cfg.vref       = RST_VREF;
        trunc_percent  = 0;
        trunc_hold     = 1'b0;
        phases_ready   = 1'b1;
        send_cfg();
      end
      if (n == 30) begin
        send_rv(1'b1);
        ff_valid = 1'b1;
        ff       = ff_t'(TWIN_FF);
        ff_stale = 1'b0;
      end
      if (n == 39) rail_run = 1'b1;
      end_cycle();
    end

    // hand-over at tgt 64, holds at lag 1536 above B = 1504, then the close
    while (mrm_ref_comp_get(
        "state"
    ) != LOOP_CLOSED || cycle - last_accept <= SETTLE) begin
      step();
      check_outputs();
      idle_inputs();
      if (cycle >= next_sample && mrm_ref_comp_get("state") != LOOP_CLOSED) begin
        err_valid = 1'b1;
        if (mrm_ref_comp_get("state") == LOOP_SS_CLOSED && mrm_ref_comp_get("ss_count") < 255) begin
          err_raw  = -10'sd25;
          err_filt = -16'sd1600;
        end else begin
          err_raw  = -10'sd1;
          err_filt = -16'sd64;
        end
        next_sample = cycle + 24;
      end
      end_cycle();
    end
    check("samples of the held closed ramp", mrm_ref_comp_get("ss_count"), 256);
    check("timeouts at the last closed-ramp update", seen_timeout - timeouts_start, 1);
    check("o_ss_timeout pulses at the last closed-ramp update", timeout_pulses - pulses_start, 1);
    cfg.ss_timeout = RST_SS_TIMEOUT;
    trunc_percent  = saved_trunc;
  endtask

  // ---------------------------------------------------------------------------
  // Twin run: closed loop with a designed bank and small e
  // ---------------------------------------------------------------------------
  task automatic twin_run(int updates);
    longint start;

    // rail off, no droop, then the designed bank committed while OFF
    for (int n = 0; n < 48; n++) begin
      step();
      check_outputs();
      idle_inputs();
      rail_run = 1'b0;
      if (n == 30) begin
        cfg.ll_en  = 1'b0;
        cfg.ll_k   = '0;
        itot_valid = 1'b1;
        itot       = '0;
      end
      if (n == 40) begin
        cfg.duty_min    = 16'd0;
        cfg.duty_max    = 16'hFFFF;
        cfg.ss_step     = 16'hFFFF;
        cfg.fp_entry    = 16'hFFFF;
        cfg.slope_en    = 1'b0;
        cfg.vref        = RST_VREF;
        cfg.skip_en     = 1'b0;
        cfg.coef_shadow = designed[$urandom_range(7)];
        trunc_percent   = 0;
        send_cfg();
      end
      if (n == 42) begin
        send_rv(1'b1);
        coef_commit      = 1'b1;
        coef_commit_bank = bank;
        ff_valid         = 1'b1;
        ff               = ff_t'(TWIN_FF);
        ff_stale         = 1'b0;
        phases_ready     = 1'b1;
      end
      if (n == 47) rail_run = 1'b1;
      end_cycle();
    end

    while (mrm_ref_comp_get(
        "state"
    ) != LOOP_CLOSED) begin
      step();
      check_outputs();
      idle_inputs();
      if (cycle >= next_sample) begin
        err_valid   = 1'b1;
        err_raw     = '0;
        err_filt    = '0;
        next_sample = cycle + 24;
      end
      end_cycle();
    end

    mrm_twin_reset();
    twin_reload();
    twin_phase = 1'b1;
    start = mrm_ref_comp_get("updates");
    while (mrm_ref_comp_get(
        "updates"
    ) - start < updates) begin
      step();
      check_outputs();
      idle_inputs();
      if (cycle >= next_sample) begin
        err_valid   = 1'b1;
        err_filt    = verrf_t'(range(-64, 64));
        err_raw     = verr_t'(signed'(err_filt) >>> 6);
        next_sample = cycle + longint'(range(24, 30));
      end
      end_cycle();
    end
    twin_phase = 1'b0;

    $display("twin: %0d closed updates, max |u| %0d, %0d saturated or frozen", twin_count,
             twin_umax, twin_frozen);
    $display(
        "twin: largest |u - u_twin| %0.3f LSB of Q2.22, largest |D - D_twin| %0.3f LSB of Q0.16, %0d above %0d LSB",
        twin_u_max, twin_max, twin_over, TWIN_TOL);
    check_true("u stays unsaturated over the twin run", twin_umax < (1 << 22));
    check("updates saturated or frozen in the twin run", twin_frozen, 0);
    check_true("u and duty within 2 LSB of the twin over the run",
               twin_count >= updates && twin_u_max <= TWIN_TOL && twin_max <= TWIN_TOL);
  endtask

  // ---------------------------------------------------------------------------
  // Closed loop with the four banks designed and one of them active
  // ---------------------------------------------------------------------------
  // Designed sets for 8, 6, 7 and 1 phases in banks 0 to 3
  localparam int BANK_DESIGN[NBANK] = '{7, 5, 6, 0};

  task automatic closed_start(int active);
    closed_start_map(active, BANK_DESIGN);
  endtask

  task automatic closed_start_map(int active, int design_map[NBANK]);
    for (int n = 0; n < 64; n++) begin
      step();
      check_outputs();
      idle_inputs();
      rail_run = 1'b0;
      if (n == 10) begin
        cfg.ll_en  = 1'b0;
        cfg.ll_k   = '0;
        itot_valid = 1'b1;
        itot       = '0;
      end
      if (n == 12) begin
        cfg.duty_min  = 16'd0;
        cfg.duty_max  = 16'hFFFF;
        cfg.ss_step   = 16'hFFFF;
        cfg.fp_entry  = 16'hFFFF;
        cfg.fp_slope  = 16'hFFFF;
        cfg.slope_en  = 1'b0;
        cfg.vref      = RST_VREF;
        cfg.skip_en   = 1'b0;
        trunc_percent = 0;
        trunc_hold    = 1'b0;
      end

      // one commit per bank, each applied at once while OFF
      if (n >= 20 && n < 36 && n % 4 == 0) cfg.coef_shadow = designed[design_map[(n-20)/4]];
      if (n >= 20 && n < 36 && n % 4 == 2) begin
        coef_commit      = 1'b1;
        coef_commit_bank = bank_t'((n - 20) / 4);
      end
      if (n == 40) begin
        bank_change = 1'b1;
        bank        = bank_t'(active);
      end
      if (n == 44) begin
        send_rv(1'b1);
        ff_valid     = 1'b1;
        ff           = ff_t'(TWIN_FF);
        ff_stale     = 1'b0;
        phases_ready = 1'b1;
      end
      if (n == 63) rail_run = 1'b1;
      end_cycle();
    end

    next_sample = cycle + 30;
    while (mrm_ref_comp_get(
        "state"
    ) != LOOP_CLOSED) begin
      step();
      check_outputs();
      idle_inputs();
      if (cycle >= next_sample) begin
        err_valid   = 1'b1;
        err_raw     = '0;
        err_filt    = '0;
        next_sample = cycle + 24;
      end
      end_cycle();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Bank change with a constant error, against the same run without it
  // ---------------------------------------------------------------------------
  localparam int PAIR_HOLD = 300;
  localparam int PAIR_AFTER = 4;
  localparam int PAIR_TOL = 1;

  longint pair_model[$];
  longint pair_rtl  [$];
  longint pair_p    [$];

  // The request lands three cycles after the accept of update PAIR_HOLD - 1,
  // so update PAIR_HOLD is the change update and PAIR_HOLD + 1 the first
  // update with the new bank.
  task automatic pair_run(int from, int to, bit change, longint e_hold);
    int updates = 0;
    bit capture = 1'b0;

    closed_start(from);
    pair_model.delete();
    pair_rtl.delete();
    pair_p.delete();
    while (updates < PAIR_HOLD + PAIR_AFTER || cycle - last_accept <= SETTLE) begin
      step();
      check_outputs();
      if (capture && duty_valid) pair_rtl.push_back(longint'(duty));
      idle_inputs();
      if (cycle >= next_sample && updates < PAIR_HOLD + PAIR_AFTER) begin
        err_valid   = 1'b1;
        err_filt    = verrf_t'(-e_hold);
        err_raw     = verr_t'((-e_hold) >>> VERRF_FRAC);
        next_sample = cycle + 24;
      end
      if (change && updates == PAIR_HOLD && cycle == last_accept + 3) begin
        bank_change = 1'b1;
        bank        = bank_t'(to);
      end
      end_cycle();
      if (err_valid) begin
        capture = 1'b1;
        updates++;
        pair_model.push_back(mrm_ref_comp_get("duty"));
        pair_p.push_back(mrm_ref_comp_get("p"));
        check("e held over the pair run", mrm_ref_comp_get("e"), e_hold);
      end
    end
    check("duties of the pair run", pair_rtl.size(), pair_model.size());
    check("active bank after the pair run", mrm_ref_comp_get("bank"), change ? to : from);
  endtask

  task automatic bank_pairs();
    longint plain[$];
    longint e_hold;
    longint diff;
    longint worst_change = 0;
    longint worst_next = 0;
    longint worst_settle = 0;

    for (int from = 0; from < NBANK; from ++) begin
      for (int to = 0; to < NBANK; to++) begin
        e_hold = ((from + to) % 2 == 0) ? 384 : -384;
        pair_run(from, to, 1'b0, e_hold);
        plain = pair_model;
        pair_run(from, to, 1'b1, e_hold);
        if (pair_rtl.size() < PAIR_HOLD + 2 || plain.size() < PAIR_HOLD + 2) continue;

        // P must have reached its DC value before the change for the
        // comparison to hold
        diff = pair_p[PAIR_HOLD-1] - pair_p[PAIR_HOLD-2];
        if (diff < 0) diff = -diff;
        if (diff > worst_settle) worst_settle = diff;
        check_true($sformatf("bank %0d to %0d: P settled before the change", from, to),
                   diff < (1 << (P_W - U_W)));

        // The change update gives its duty before the change
        check($sformatf("bank %0d to %0d: duty of the change update", from, to),
              pair_rtl[PAIR_HOLD], plain[PAIR_HOLD]);
        diff = pair_rtl[PAIR_HOLD] - plain[PAIR_HOLD];
        if (diff < 0) diff = -diff;
        if (diff > worst_change) worst_change = diff;

        diff = pair_rtl[PAIR_HOLD+1] - plain[PAIR_HOLD+1];
        if (diff < 0) diff = -diff;
        if (diff > worst_next) worst_next = diff;
        check_true($sformatf(
                   "bank %0d to %0d: first duty of the new bank within %0d LSB without the change",
                   from,
                   to,
                   PAIR_TOL
                   ), diff <= PAIR_TOL);
        if (trace) begin
          $display("trace pair %0d to %0d e %0d: duty %0d/%0d then %0d/%0d without/with", from, to,
                   e_hold, plain[PAIR_HOLD], pair_rtl[PAIR_HOLD], plain[PAIR_HOLD+1],
                   pair_rtl[PAIR_HOLD+1]);
        end
      end
    end
    $display(
        "bank pairs: %0d ordered pairs, duty shift at the change update %0d LSB, at the next %0d LSB, P step before the change %0d",
        NBANK * NBANK, worst_change, worst_next, worst_settle);
  endtask


  // ---------------------------------------------------------------------------
  // Change between two identical banks after an error step
  // ---------------------------------------------------------------------------
  // Banks 0 and 1 hold the same designed set. A change from 0 to 1 at any
  // offset after an error step must give the u, integrator and duty sequence
  // of the run without the change.
  localparam int IDENT_MAP[NBANK] = '{7, 7, 6, 0};
  localparam int IDENT_QUIET = 30;
  localparam int IDENT_AFTER = 16;
  localparam int IDENT_OFFSETS = 11;
  localparam longint IDENT_STEP = 1280;

  longint ident_u    [$];
  longint ident_integ[$];
  longint ident_duty [$];

  task automatic ident_run(int offset, bit change);
    int updates = 0;
    int total = IDENT_QUIET + IDENT_AFTER;
    longint e_now;

    closed_start_map(0, IDENT_MAP);
    ident_u.delete();
    ident_integ.delete();
    ident_duty.delete();
    while (updates < total || cycle - last_accept <= SETTLE) begin
      step();
      check_outputs();
      if (duty_valid) begin
        ident_u.push_back(longint'(u_value));
        ident_integ.push_back(longint'(u_dut.u_law.integ_r));
        ident_duty.push_back(longint'(duty));
      end
      idle_inputs();
      if (cycle >= next_sample && updates < total) begin
        e_now       = (updates >= IDENT_QUIET) ? IDENT_STEP : 0;
        err_valid   = 1'b1;
        err_filt    = verrf_t'(-e_now);
        err_raw     = verr_t'((-e_now) >>> VERRF_FRAC);
        next_sample = cycle + 24;
      end
      // update IDENT_QUIET + offset is the change update
      if (change && updates == IDENT_QUIET + offset && cycle == last_accept + 3) begin
        bank_change = 1'b1;
        bank        = bank_t'(1);
      end
      end_cycle();
      if (err_valid) updates++;
    end
  endtask

  task automatic identical_banks();
    longint plain_u    [$];
    longint plain_integ[$];
    longint plain_duty [$];
    int     differ;
    int     moved;

    ident_run(0, 1'b0);
    plain_u     = ident_u;
    plain_integ = ident_integ;
    plain_duty  = ident_duty;
    moved       = 0;
    for (int n = IDENT_QUIET + 1; n < plain_u.size(); n++) begin
      if (plain_u[n] != plain_u[n-1]) moved++;
    end
    check_true("identical banks: u moves after the error step", moved >= IDENT_AFTER / 2);

    for (int offset = 0; offset < IDENT_OFFSETS; offset++) begin
      ident_run(offset, 1'b1);
      check($sformatf("identical banks, change %0d after the step: updates", offset),
            ident_u.size(), plain_u.size());
      differ = 0;
      for (int n = 0; n < plain_u.size() && n < ident_u.size(); n++) begin
        if (ident_u[n] != plain_u[n] || ident_integ[n] != plain_integ[n] ||
            ident_duty[n] != plain_duty[n]) begin
          if (differ == 0) begin
            $display(
                "identical banks, change %0d after the step: update %0d u %0d/%0d I %0d/%0d D %0d/%0d",
                offset, n, plain_u[n], ident_u[n], plain_integ[n], ident_integ[n], plain_duty[n],
                ident_duty[n]);
          end
          differ++;
        end
      end
      check($sformatf("identical banks, change %0d after the step: updates that differ", offset),
            differ, 0);
      check($sformatf("identical banks, change %0d after the step: active bank", offset),
            longint'(u_dut.u_coef.active_r), 1);
    end
    $display("identical banks: %0d offsets against the run without a change, %0d updates each",
             IDENT_OFFSETS, plain_u.size());
  endtask

  // ---------------------------------------------------------------------------
  // Integrator held at DUTY_MIN
  // ---------------------------------------------------------------------------
  // With Draw below DUTY_MIN and e negative, ki x e pushes further down, so I
  // must hold. A positive e afterwards must move it, so the hold is real.
  localparam int LOW_UPDATES = 40;
  localparam duty_t LOW_DUTY_MIN = 16'd12000;

  task automatic low_run(longint e_hold, int updates, ref longint integ_seen[$],
                         ref longint duty_seen[$]);
    int sent = 0;
    integ_seen.delete();
    duty_seen.delete();
    while (sent < updates || cycle - last_accept <= SETTLE) begin
      step();
      check_outputs();
      if (duty_valid) begin
        integ_seen.push_back(longint'(u_dut.u_law.integ_r));
        duty_seen.push_back(longint'(duty));
      end
      idle_inputs();
      if (cycle >= next_sample && sent < updates) begin
        err_valid   = 1'b1;
        err_filt    = verrf_t'(-e_hold);
        err_raw     = verr_t'((-e_hold) >>> VERRF_FRAC);
        next_sample = cycle + 24;
        sent++;
      end
      end_cycle();
    end
  endtask

  task automatic low_hold();
    longint integ_seen[$];
    longint duty_seen [$];
    int     moved;

    closed_start(0);
    check_true("low hold: designed ki is positive", u_dut.coef.ki > 0);

    // the limit is written between clock edges, as every input of the bench
    step();
    check_outputs();
    idle_inputs();
    cfg.duty_min = LOW_DUTY_MIN;
    end_cycle();
    low_run(-640, LOW_UPDATES, integ_seen, duty_seen);
    moved = 0;
    for (int n = 2; n < integ_seen.size(); n++) begin
      check("low hold: duty at DUTY_MIN", duty_seen[n], longint'(LOW_DUTY_MIN));
      if (integ_seen[n] != integ_seen[n-1]) moved++;
    end
    check("low hold: integrator moves at DUTY_MIN with e negative", moved, 0);

    low_run(640, 10, integ_seen, duty_seen);
    moved = 0;
    for (int n = 1; n < integ_seen.size(); n++) begin
      if (integ_seen[n] > integ_seen[n-1]) moved++;
    end
    check_true("low hold: integrator rises at DUTY_MIN with e positive", moved >= 8);
    cfg.duty_min = 16'd0;
  endtask

  // ---------------------------------------------------------------------------
  // Droop filter against the recursion of the specification
  // ---------------------------------------------------------------------------
  localparam int DROOP_GAP = 30;
  localparam int DROOP_SAMPLE_AT = 8;
  localparam int XF_FRAC = 11;
  localparam longint DROOP_MAX = (64'sd1 <<< DROOP_W) - 1;

  longint bench_xf;

  function automatic longint bench_ifl();
    return (bench_xf + (64'sd1 <<< (XF_FRAC - 1))) >>> XF_FRAC;
  endfunction

  function automatic longint bench_droop_of(longint current, longint rll);
    longint d = (rll * ((current > 0) ? current : 0) + 256) >>> DROOP_SHIFT;
    return (d > DROOP_MAX) ? DROOP_MAX : d;
  endfunction

  function automatic longint bench_filter(longint current, bit ll_en, int k);
    longint x = ll_en ? current : 0;
    bench_xf = bench_xf + (((x <<< XF_FRAC) - bench_xf) >>> k);
    return bench_droop_of(bench_ifl(), longint'(cfg.rll));
  endfunction

  // One total-current update and the droop that the next sample takes
  task automatic droop_update(longint current, output longint seen);
    for (int n = 0; n < DROOP_GAP; n++) begin
      step();
      check_outputs();
      idle_inputs();
      if (n == 0) begin
        itot_valid = 1'b1;
        itot       = itot_t'(current);
      end
      if (n == DROOP_SAMPLE_AT) begin
        err_valid   = 1'b1;
        err_raw     = '0;
        err_filt    = '0;
        next_sample = cycle + DROOP_GAP;
      end
      end_cycle();
    end
    seen = longint'(droop);
  endtask

  task automatic droop_check(string what, longint current, output longint expected);
    longint seen;
    expected = bench_filter(current, cfg.ll_en, int'(cfg.ll_k));
    droop_update(current, seen);
    check($sformatf("droop filter, %s, k %0d", what, cfg.ll_k), seen, expected);
  endtask

  // Runs until the bench filter has reached x and then a few updates more
  task automatic droop_settle(string what, longint current, int limit, output int updates);
    longint expected;
    int     extra = 0;
    updates = 0;
    while (updates < limit && extra < 4) begin
      droop_check(what, current, expected);
      updates++;
      if (bench_ifl() == (cfg.ll_en ? current : 0)) extra++;
    end
    check($sformatf("droop filter, %s: DC gain one, k %0d", what, cfg.ll_k), expected,
          bench_droop_of(cfg.ll_en ? current : 0, longint'(cfg.rll)));
  endtask

  task automatic droop_filter();
    longint expected;
    longint current;
    int     updates;

    // quiet loop, rail off
    for (int n = 0; n < 40; n++) begin
      step();
      check_outputs();
      idle_inputs();
      rail_run = 1'b0;
      end_cycle();
    end
    next_sample = cycle + 1000;

    // k = 0 passes the current through, whatever the state held
    cfg.ll_k = '0;
    for (int n = 0; n < 60; n++) begin
      cfg.rll   = chance(20) ? 16'(range(30000, 65535)) : 16'(range(0, 3000));
      cfg.ll_en = chance(85);
      current   = chance(15) ? longint'(range(-524288, 524287)) : longint'(range(-2000, 20000));
      droop_check("pass-through", current, expected);
      check("droop filter, k 0 equals the unfiltered droop", expected, cfg.ll_en ? bench_droop_of(
            current, longint'(cfg.rll)) : 0);
    end

    // RLL 512 makes the droop equal to the filtered current
    cfg.rll   = 16'd512;
    cfg.ll_en = 1'b1;
    droop_check("start at zero", 0, expected);

    // step up to 240 A at k = 2 and k = 6
    cfg.ll_k = 4'd2;
    droop_settle("step up to 240 A", 15360, 400, updates);
    $display("droop filter: k 2 settles on a 240 A step in %0d updates", updates);
    cfg.ll_k = 4'd0;
    droop_check("reload at zero", 0, expected);
    cfg.ll_k = 4'd6;
    droop_settle("step up to 240 A", 15360, 3000, updates);
    $display("droop filter: k 6 settles on a 240 A step in %0d updates", updates);

    // step down approaches from above, with a k change on the way
    cfg.ll_k = 4'd4;
    for (int n = 0; n < 20; n++) droop_check("step down to 47 A", 3000, expected);
    cfg.ll_k = 4'd1;
    droop_settle("step down after a k change", 3000, 400, updates);

    // one LSB up and down at the largest k
    cfg.ll_k = 4'd10;
    droop_settle("one LSB up", 3001, 4000, updates);
    $display("droop filter: k 10 settles on a one-LSB rise in %0d updates", updates);
    droop_settle("one LSB down", 3000, 4000, updates);

    // load line off and on again move the droop with the time constant
    cfg.ll_k  = 4'd3;
    cfg.ll_en = 1'b0;
    droop_settle("load line off", 8000, 600, updates);
    cfg.ll_en = 1'b1;
    droop_settle("load line on", 8000, 600, updates);

    // negative current gives no droop, and the product saturates
    cfg.ll_k = 4'd2;
    droop_settle("negative current", -4000, 400, updates);
    cfg.rll = 16'hFFFF;
    droop_settle("droop saturated", 400000, 400, updates);

    cfg.ll_k  = '0;
    cfg.ll_en = 1'b0;
    droop_check("back to zero", 0, expected);
    next_sample = cycle + 30;
  endtask

  // ---------------------------------------------------------------------------
  // Slope trigger armed by the settle count
  // ---------------------------------------------------------------------------
  // One update with raw sample raw (filter off, no droop). rose is set when
  // the fast output rises before the next sample.
  task automatic settle_update(int raw, output bit rose);
    bit fast_before;
    rose = 1'b0;
    while (cycle < next_sample) begin
      step();
      check_outputs();
      idle_inputs();
      end_cycle();
    end
    step();
    check_outputs();
    idle_inputs();
    fast_before = fast;
    err_valid   = 1'b1;
    err_raw     = verr_t'(raw);
    err_filt    = verrf_t'(raw * 64);
    next_sample = cycle + 24;
    end_cycle();
    repeat (20) begin
      step();
      check_outputs();
      idle_inputs();
      if (fast && !fast_before) rose = 1'b1;
      end_cycle();
    end
  endtask

  // Overshoot of 5 mV and a return in 2 mV steps through the setpoint
  localparam int RETURN_RAW[5] = '{10, 6, 2, -2, -6};
  localparam int LOW_RAW[4] = '{-3, -6, -6, -3};

  task automatic settle_quiet(int updates, output bit any);
    bit rose;
    any = 1'b0;
    repeat (updates) begin
      settle_update(0, rose);
      any |= rose;
    end
  endtask

  task automatic settle_run();
    bit rose;
    bit any;
    int count;

    closed_start(0);
    count            = range(SETTLE_COUNT_MIN, 30);
    cfg.slope_en     = 1'b1;
    cfg.fp_slope     = 16'd192;
    cfg.fp_entry     = 16'd3840;
    cfg.fp_exit      = 16'sd640;
    cfg.fp_max_on    = 16'd2;
    cfg.fp_holdoff   = 16'd32;
    cfg.settle_band  = settle_band_t'(256);
    cfg.settle_count = settle_count_t'(count);
    settle_quiet(count + 4, any);
    check_true("no trip while the output is steady", !any);

    // A 4-LSB fall after count settled updates trips
    settle_update(-4, rose);
    check_true("slope trip after the settle count", rose);
    settle_quiet(40 + count, any);

    // An overshoot disarms, so neither the fall back to the setpoint nor a
    // fall one update short of the count trips
    settle_update(5, rose);
    check_true("no trip on the overshoot", !rose);
    settle_quiet(count - 1, any);
    check_true("no slope trip on the fall after the overshoot", !any);
    settle_update(-4, rose);
    check_true("no slope trip one update short of the count", !rose);
    settle_update(-8, rose);
    check_true("slope trip once the count is reached", rose);
    settle_quiet(40 + count, any);

    // Steep return through the setpoint after an overshoot
    any = 1'b0;
    foreach (RETURN_RAW[k]) begin
      settle_update(RETURN_RAW[k], rose);
      any |= rose;
    end
    check_true("no slope trip on the return from an overshoot", !any);
    settle_quiet(count + 4, any);

    // An output low by more than the band also clears the count. Steps of
    // 3 LSB give a slope of 192, which does not trip.
    any = 1'b0;
    foreach (LOW_RAW[k]) begin
      settle_update(LOW_RAW[k], rose);
      any |= rose;
    end
    check_true("no trip on 3-LSB steps", !any);
    settle_quiet(count - 2, any);
    settle_update(-4, rose);
    check_true("no slope trip after an output low by more than the band", !rose);
    settle_quiet(40 + count, any);

    // The level trigger is armed while the slope is not
    settle_update(5, rose);
    settle_update(-62, rose);
    check_true("level trip while the slope trigger is disarmed", rose);
    settle_quiet(40, any);

    // Slope trigger off
    cfg.slope_en = 1'b0;
    settle_quiet(count + 4, any);
    settle_update(-4, rose);
    check_true("no slope trip with SLOPE_EN clear", !rose);
    settle_quiet(4, any);
    cfg.fp_entry = 16'hFFFF;
    cfg.fp_slope = 16'hFFFF;
    settle_quiet(2, any);
  endtask

  // ---------------------------------------------------------------------------
  // Rail stop while an update is in flight, then a restart
  // ---------------------------------------------------------------------------
  // The rail stops in the accept cycle of an update or in one of the cycles
  // after it, while the update is under way, and runs again 1 or 6 cycles
  // later. The loop must then wait in WAIT for a sample that meets its rule,
  // and that sample must start the open ramp from zero. D, u and I read zero
  // from the cycle after the first OFF cycle until an update writes them, and
  // an update with OFF in a cycle after its accept and before its duty gives
  // zero for all three.
  localparam int STOP_OFFSETS = SAMPLE_SPACING;
  localparam int STOP_OPEN_UPDATES = 2;
  localparam int STOP_CLOSED_UPDATES = 18;
  localparam int STOP_HOLD_AT = 40;
  localparam int STOP_START_AT = 70;
  localparam int STOP_LIMIT = STOP_START_AT + DUTY_LATENCY + SETTLE;
  localparam int STOP_OFF_CYCLES[2] = '{1, 6};
  localparam int STOP_QUIET = 4000;
  localparam int STOP_QUIET_OFF = 5;

  typedef enum int {
    STOP_IN_OPEN,
    STOP_IN_HANDOVER,
    STOP_IN_CLOSED
  } stop_origin_e;

  int     stop_runs;
  int     stop_runs_failed;
  longint stop_ramp_step;

  // One cycle with an optional sample, the filtered error at the raw value
  task automatic stop_tick(bit sample, int raw);
    step();
    check_outputs();
    idle_inputs();
    if (sample) begin
      err_valid = 1'b1;
      err_raw   = verr_t'(raw);
      err_filt  = verrf_t'(raw * 64);
    end
    end_cycle();
  endtask

  task automatic check_stop_zero(string what);
    check({what, ": duty"}, longint'(duty), 0);
    check({what, ": u"}, longint'(u_value), 0);
    check({what, ": integrator"}, longint'(integ), 0);
  endtask

  // Rail off, no droop, a designed bank, valid FF and RV, then the rail runs.
  // The loop is OFF from cycle 1 at the latest.
  task automatic stop_prepare();
    for (int n = 0; n < 48; n++) begin
      step();
      check_outputs();
      if (n >= 2) check_stop_zero("rail off ahead of a run");
      idle_inputs();
      rail_run = 1'b0;
      if (n == 30) begin
        cfg.ll_en  = 1'b0;
        cfg.ll_k   = '0;
        itot_valid = 1'b1;
        itot       = '0;
      end
      if (n == 40) begin
        cfg.duty_min    = 16'd0;
        cfg.duty_max    = 16'hFFFF;
        cfg.ss_step     = 16'(range(1000, 8000));
        cfg.ss_timeout  = 16'd0;
        cfg.fp_entry    = 16'hFFFF;
        cfg.fp_slope    = 16'hFFFF;
        cfg.slope_en    = 1'b0;
        cfg.vref        = RST_VREF;
        cfg.skip_en     = 1'b0;
        cfg.skip_margin = RST_SKIP_MARGIN;
        cfg.coef_shadow = designed[$urandom_range(7)];
        trunc_percent   = 0;
        trunc_hold      = 1'b0;
        send_cfg();
      end
      if (n == 42) begin
        send_rv(1'b1);
        coef_commit      = 1'b1;
        coef_commit_bank = bank;
        ff_valid         = 1'b1;
        ff               = ff_t'(range(600000, 1600000));
        ff_stale         = 1'b0;
        phases_ready     = 1'b1;
      end
      if (n == 47) rail_run = 1'b1;
      end_cycle();
    end
    next_sample = cycle + 30;
  endtask

  // First open-ramp duty, D = min((FF x r + 2^23) >> 24, DUTY_MAX) at r = SS_STEP
  function automatic longint first_ramp_duty();
    longint r = (cfg.ss_step == '0) ? 1 : longint'(cfg.ss_step);
    longint d = (longint'(ff) * r + (64'sd1 <<< 23)) >>> 24;
    return (d > longint'(cfg.duty_max)) ? longint'(cfg.duty_max) : d;
  endfunction

  // Updates ahead of the stop. The closed loop fills its window with small
  // errors.
  task automatic stop_fill(stop_origin_e origin);
    int updates = (origin == STOP_IN_CLOSED) ? STOP_CLOSED_UPDATES : STOP_OPEN_UPDATES;
    int raw;
    for (int n = 0; n < updates || cycle < next_sample - 1;) begin
      if (cycle + 1 >= next_sample && n < updates) begin
        if (origin == STOP_IN_CLOSED) raw = (n == 0) ? 0 : -range(1, 4);
        else raw = -512;
        stop_tick(1'b1, raw);
        next_sample = cycle + 24 + longint'(range(0, 6));
        n++;
      end else begin
        stop_tick(1'b0, 0);
      end
    end
  endtask

  task automatic stop_run(stop_origin_e origin, int offset, int off_cycles);
    int          raw;
    bit          started;
    loop_state_e state_expected;
    bit          handover;
    string       what;
    longint      failed_before = failed;
    int          duty_at;
    longint      hit_duty;
    longint      hit_u;
    longint      hit_integ;

    what = $sformatf(
        "rail stop %0d cycles after the accept, %s, off %0d cycles",
        offset,
        origin.name(),
        off_cycles
    );
    stop_prepare();
    stop_fill(origin);
    state_expected = (origin == STOP_IN_CLOSED) ? LOOP_CLOSED : LOOP_SS;
    check($sformatf("%s: state before the stop", what), mrm_ref_comp_get("state"),
          longint'(state_expected));

    // The update that the stop hits is accepted in cycle 0 of this loop
    case (origin)
      STOP_IN_OPEN:     raw = -512;
      STOP_IN_HANDOVER: raw = -range(20, 400);
      default:          raw = -range(1, 4);
    endcase
    started = 1'b0;
    duty_at = -1;
    for (int n = 0; n <= STOP_LIMIT; n++) begin
      step();
      check_outputs();

      // The loop is OFF from cycle offset + 1. The update is interrupted when
      // that is before its duty, and otherwise keeps its duty and reports in
      // the cycle of its duty.
      if (duty_valid && duty_at < 0 && n <= DUTY_LATENCY) begin
        duty_at = n;
        if (offset + 1 < n) begin
          check_stop_zero($sformatf("%s: interrupted update", what));
        end else begin
          check($sformatf("%s: duty of the update", what), longint'(duty), hit_duty);
          check($sformatf("%s: u of the update", what), longint'(u_value), hit_u);
          check($sformatf("%s: integrator of the update", what), longint'(integ), hit_integ);
        end
      end

      // WAIT from the cycle after the restart until the duty of the first
      // update that meets the WAIT rule, SS_OPEN with that duty
      if (n > STOP_START_AT && duty_valid && !started) begin
        started = 1'b1;
        check($sformatf("%s: first update after the restart leaves WAIT", what),
              longint'(loop_state), longint'(LOOP_SS));
        check($sformatf("%s: first update after the restart gives the first ramp step", what),
              longint'(duty), stop_ramp_step);
      end else if (n > offset + off_cycles && !started) begin
        check($sformatf("%s: WAIT after the restart", what), longint'(loop_state),
              longint'(LOOP_WAIT));
      end
      if (n >= offset + 2 && !started) check_stop_zero($sformatf("%s: after the stop", what));

      idle_inputs();
      rail_run = !(n >= offset && n < offset + off_cycles);
      if (n == 0) begin
        err_valid = 1'b1;
        err_raw   = verr_t'(raw);
        err_filt  = verrf_t'(raw * 64);
      end

      // One sample with the phases not ready, then one that meets the rule
      if (n == STOP_HOLD_AT - 2) phases_ready = 1'b0;
      if (n == STOP_HOLD_AT || n == STOP_START_AT) begin
        err_valid = 1'b1;
        err_raw   = -10'sd512;
        err_filt  = -16'sd32768;
      end
      if (n == STOP_HOLD_AT + 2) phases_ready = 1'b1;
      if (n == STOP_START_AT) stop_ramp_step = first_ramp_duty();
      end_cycle();

      if (n == 0) begin
        hit_duty  = mrm_ref_comp_get("duty");
        hit_u     = mrm_ref_comp_get("u");
        hit_integ = mrm_ref_comp_get("i");
      end
      if (n == 0 && origin == STOP_IN_HANDOVER) begin
        handover = mrm_ref_comp_get("handover") != 0;
        check_true($sformatf("%s: the update is the hand-over update", what), handover);
      end
      if (n == STOP_START_AT) begin
        check($sformatf("%s: model duty of the first update after the restart", what),
              mrm_ref_comp_get("duty"), stop_ramp_step);
      end
    end
    check_true($sformatf("%s: duty of the first update after the restart seen", what), started);
    check_true($sformatf("%s: duty of the update seen", what), duty_at >= 0);
    next_sample = cycle + 30;
    stop_runs++;
    if (failed > failed_before) begin
      stop_runs_failed++;
      $display("%s: %0d checks failed", what, failed - failed_before);
    end
  endtask

  task automatic stop_in_flight();
    stop_runs        = 0;
    stop_runs_failed = 0;
    for (int origin = STOP_IN_OPEN; origin <= STOP_IN_CLOSED; origin++) begin
      foreach (STOP_OFF_CYCLES[k]) begin
        for (int offset = 0; offset < STOP_OFFSETS; offset++) begin
          stop_run(stop_origin_e'(origin), offset, STOP_OFF_CYCLES[k]);
        end
      end
    end
    $display("rail stops in flight: %0d runs, stops 0 to %0d cycles after the accept, %0d failed",
             stop_runs, STOP_OFFSETS - 1, stop_runs_failed);
  endtask

  // A stop from CLOSED between updates, a restart STOP_QUIET_OFF cycles later
  // and no sample for STOP_QUIET cycles. D was not zero before the stop and
  // must read zero from cycle 2, until a sample starts the open ramp.
  task automatic stop_closed_quiet();
    string  what = "rail stop from CLOSED and no sample after the restart";
    longint failed_before = failed;
    bit     started = 1'b0;
    longint ramp_step = 0;

    stop_prepare();
    stop_fill(STOP_IN_CLOSED);
    check({what, ": state before the stop"}, mrm_ref_comp_get("state"), longint'(LOOP_CLOSED));
    check_true({what, ": duty before the stop is not zero"}, duty != '0);

    for (int n = 0; n <= STOP_QUIET + DUTY_LATENCY + SETTLE; n++) begin
      step();
      check_outputs();
      if (n > STOP_QUIET && duty_valid && !started) begin
        started = 1'b1;
        check({what, ": first update after the restart gives the first ramp step"}, longint'(duty),
              ramp_step);
      end else if (n > STOP_QUIET_OFF && !started) begin
        check({what, ": WAIT after the restart"}, longint'(loop_state), longint'(LOOP_WAIT));
      end
      if (n >= 2 && !started) check_stop_zero(what);

      idle_inputs();
      rail_run = n >= STOP_QUIET_OFF;
      if (n == STOP_QUIET) begin
        err_valid = 1'b1;
        err_raw   = -10'sd512;
        err_filt  = -16'sd32768;
        ramp_step = first_ramp_duty();
      end
      end_cycle();
    end
    check_true({what, ": duty of the first update after the restart seen"}, started);
    next_sample = cycle + 30;
    $display("%s: %0d cycles in WAIT, %0d failed", what, STOP_QUIET - STOP_QUIET_OFF,
             failed - failed_before);
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------
  initial begin
    cfg              = '0;
    cfg.duty_max     = RST_DUTY_MAX;
    cfg.ss_step      = RST_SS_STEP;
    cfg.fp_entry     = RST_FP_ENTRY;
    cfg.fp_slope     = RST_FP_SLOPE;
    cfg.fp_max_on    = RST_FP_MAX_ON;
    cfg.fp_holdoff   = RST_FP_HOLDOFF;
    cfg.fp_exit      = RST_FP_EXIT;
    cfg.settle_band  = RST_SETTLE_BAND;
    cfg.settle_count = RST_SETTLE_COUNT;
    cfg.vref         = RST_VREF;
    cfg.period       = RST_PERIOD;
    cfg.ss_timeout   = RST_SS_TIMEOUT;
    cfg.min_on       = RST_MIN_ON;
    cfg.skip_margin  = RST_SKIP_MARGIN;
    rst_n            = 1'b0;
    err_raw          = '0;
    err_filt         = '0;
    itot             = '0;
    ff               = '0;
    ff_stale         = 1'b1;
    rv               = '0;
    rv_ok            = 1'b0;
    rv_ok_due        = 1'b0;
    trunc_hold       = 1'b0;
    trunc_percent    = 20;
    rail_run         = 1'b0;
    phases_ready     = 1'b1;
    bank             = '0;
    coef_commit_bank = '0;
    idle_inputs();
    cycle           = 0;
    passed          = 0;
    failed          = 0;
    reports         = 0;
    drop_base       = 0;
    drop_history    = '{0, 0, 0, 0};
    last_accept     = -1000;
    last_itot       = -1000;
    last_rail_stop  = -1000;
    last_commit     = -1000;
    shadow_hold     = 0;
    pending_clear   = 0;
    last_sample     = -1000;
    twin_umax       = 0;
    seen_reinit     = 0;
    seen_fast       = 0;
    seen_close      = 0;
    seen_stop       = 0;
    seen_sat        = 0;
    seen_state      = '{0, 0, 0, 0, 0, 0, 0, 0};
    seen_handover   = 0;
    seen_release    = 0;
    seen_trunc      = 0;
    seen_rv_lost    = 0;
    seen_timeout    = 0;
    timeout_pulses  = 0;
    timeout_due     = -1;
    duty_hold_valid = 1'b0;
    outstanding     = 1'b0;
    twin_phase      = 1'b0;
    twin_max        = 0.0;
    twin_u_max      = 0.0;
    twin_frozen     = 0;
    twin_over       = 0;
    twin_count      = 0;
    next_sample     = 40;

    trace           = $test$plusargs("trace");
    if (!$value$plusargs("requests=%d", request_mask)) request_mask = 3'b111;
    design_banks();
    mrm_ref_comp_reset();
    send_cfg();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    random_run(RANDOM_UPDATES / 2);
    stale_episode();
    timeout_episode();
    timeout_close_episode();

    // synchronous reset in the middle of the run
    step();
    check_outputs();
    idle_inputs();
    rst_n = 1'b0;
    mrm_ref_comp_reset();
    send_cfg();
    duty_queue.delete();
    e_queue.delete();
    settle_queue.delete();
    drop_base       = 0;
    drop_history    = '{0, 0, 0, 0};
    outstanding     = 1'b0;
    duty_hold_valid = 1'b0;
    timeout_due     = -1;
    ff_stale        = 1'b1;
    rv_ok           = 1'b0;
    rv_ok_due       = 1'b0;
    trunc_hold      = 1'b0;
    rail_run        = 1'b0;
    bank            = '0;
    @(posedge clk);
    @(negedge clk);
    cycle++;
    rst_n = 1'b1;
    next_sample = cycle + 30;
    end_cycle();

    random_run(RANDOM_UPDATES / 2);
    twin_run(TWIN_UPDATES);
    settle_run();
    bank_pairs();
    identical_banks();
    low_hold();
    droop_filter();
    stop_in_flight();
    stop_closed_quiet();

    repeat (SETTLE + 2) begin
      step();
      check_outputs();
      idle_inputs();
      end_cycle();
    end
    check("updates left without a duty", duty_queue.size(), 0);

    check("accept strobes against the model", accepts_seen, mrm_ref_comp_get("updates"));
    $display("updates %0d (OFF %0d, WAIT %0d, SS_OPEN %0d, SS_CLOSED %0d, CLOSED %0d), drops %0d",
             mrm_ref_comp_get("updates"), seen_state[LOOP_OFF], seen_state[LOOP_WAIT],
             seen_state[LOOP_SS], seen_state[LOOP_SS_CLOSED], seen_state[LOOP_CLOSED],
             mrm_ref_comp_get("drops"));
    $display("bank shifts applied %0d, held by a freeze rule %0d, out of range %0d", shift_applied,
             shift_held, shift_unfit);
    $display("re-initializations %0d, fast entries %0d, u saturated %0d", seen_reinit, seen_fast,
             seen_sat);
    $display(
        "hand-overs %0d, loop closings %0d, release presets %0d, closed updates with T %0d, RV losses %0d",
        seen_handover, seen_close, seen_release, seen_trunc, seen_rv_lost);
    $display("rail stops during an update %0d, soft-start timeouts %0d (%0d pulses)", seen_stop,
             seen_timeout, timeout_pulses);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "compensator unit bench failed");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  localparam longint P_MAX = (64'sd1 <<< (P_W - 1)) - 1;
  localparam longint P_MIN = -(64'sd1 <<< (P_W - 1));
  localparam longint I_MAX = (64'sd1 <<< (I_W - 1)) - 1;
  localparam longint I_MIN = -(64'sd1 <<< (I_W - 1));

  c_duty_clamp_high :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(u_dut.u_law.clamp_hi_r));
  c_duty_clamp_low :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(u_dut.u_law.clamp_lo_r));
  c_integ_freeze :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_dut.step_r == comp_step_t'(COMP_STEP_I) && u_dut.u_law.freeze &&
      !u_dut.u_law.fast_after_r);
  c_p_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_dut.step_r == comp_step_t'(COMP_STEP_P) &&
      (u_dut.u_law.p_sum > P_MAX || u_dut.u_law.p_sum < P_MIN));
  c_integ_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_dut.step_r == comp_step_t'(COMP_STEP_I) && !u_dut.u_law.freeze &&
      (u_dut.u_law.integ_sum > I_MAX || u_dut.u_law.integ_sum < I_MIN));

endmodule
