// =============================================================================
// mrm_tests_hint.sv : phase manager, hint, sharing and load-step tests
// =============================================================================

module mrm_tests_hint
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
  import mrm_dpi_pkg::*;
  import mrm_tb_pkg::*;
(
    input logic i_clk
);

  localparam real CYCLES_PER_US = 360.0;
  localparam real VREF_V = 0.75;
  localparam int AMP = 64;  // 1/64 A
  localparam int QUARTER_AMPS = 4;  // hint load LSB is 0.25 A
  localparam int MV_E = 128;  // e LSB is 2^-7 mV
  localparam real RAIL_UP_US = 600.0;

  // HINT_STATUS sticky flags
  localparam int STICKY_FULL = 16;
  localparam int STICKY_TAG_LIVE = 17;
  localparam int STICKY_PREFETCH_OFF = 18;
  localparam int STICKY_TOO_FAR = 19;
  localparam int STICKY_NO_LOG = 20;

  // Slack allowed on hint timing, in ticks
  localparam int LOG_SLACK = 8;
  localparam int FIRE_SLACK = 8;

  // Invariant monitors
  localparam int COUNT_SETTLE = 16;
  localparam int COUNT_MARGIN = 24;

  // ---------------------------------------------------------------------------
  // Settings shared with the monitors
  // ---------------------------------------------------------------------------
  int add_th         [2:8];
  int hyst;
  int dwell;
  int hint_margin;
  int off_min;
  int est_k;
  bit auto_check = 0;
  bit bank_check = 0;
  int bank_map_r;

  function automatic longint tdiff(input time_t a, input time_t b);
    time_t d;
    d = a - b;
    return longint'($signed(d));
  endfunction

  function automatic time_t now();
    return tb.u_dut.time_now;
  endfunction

  function automatic int usable_count();
    int count;
    count = 0;
    for (int p = 0; p < NPH; p++) if (tb.u_dut.usable[p]) count++;
    return count;
  endfunction

  function automatic int phase_of_rank(input int rank);
    int r;
    r = 0;
    for (int p = 0; p < NPH; p++)
    if (tb.u_dut.usable[p]) begin
      if (r == rank) return p;
      r++;
    end
    return -1;
  endfunction

  // Phase count that a load in 1/64 A calls for, before the limits
  function automatic int count_for(input int load, input int n_cfg);
    int count;
    count = 1;
    for (int n = 2; n <= 8; n++) if (n <= n_cfg && add_th[n] <= load) count++;
    return count;
  endfunction

  function automatic int hint_need(input int load_quarters);
    return count_for(16 * load_quarters, int'(tb.u_dut.cfg.n_cfg));
  endfunction

  function automatic int threshold(input int count);
    return (count >= 2 && count <= 8) ? add_th[count] : 0;
  endfunction

  function automatic int clamp_count(input int count);
    int limit;
    limit = int'(tb.u_dut.cfg.n_cfg);
    if (usable_count() < limit) limit = usable_count();
    // The usable count bounds N_MIN as well
    if (count < int'(tb.u_dut.cfg.n_min)) count = int'(tb.u_dut.cfg.n_min);
    if (count > limit) count = limit;
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Event log times
  // ---------------------------------------------------------------------------
  // Every entry that enters the log is stamped with the cycle and the time
  // base. Pops come only from the tests, so the stamps pop in the same order.
  longint log_cycle_q     [$];
  time_t  log_time_q      [$];
  int     log_count_r = 0;
  bit     log_pop_r = 0;

  always @(posedge i_clk) begin
    int delta;
    if (tb.u_dut.rst_n !== 1'b1) begin
      log_cycle_q.delete();
      log_time_q.delete();
      log_count_r = 0;
      log_pop_r   = 0;
    end else begin
      delta = int'(tb.u_dut.hint_log_count) - log_count_r + (log_pop_r ? 1 : 0);
      check(delta >= 0 && delta <= 2, $sformatf(
            "event count moved from %0d to %0d, pop %0b",
            log_count_r,
            tb.u_dut.hint_log_count,
            log_pop_r
            ));
      for (int k = 0; k < delta; k++) begin
        log_cycle_q.push_back(tb.u_lib.cycle_r);
        log_time_q.push_back(now());
      end
      log_count_r = int'(tb.u_dut.hint_log_count);
      log_pop_r   = tb.u_dut.hint_pop;
    end
  end

  // ---------------------------------------------------------------------------
  // Pre-activation and hold edges
  // ---------------------------------------------------------------------------
  // The first rise after clear_edges and the latest fall are kept.
  time_t    prearm_rise[NPH];
  time_t    prearm_fall[NPH];
  time_t    hold_rise  [NPH];
  time_t    hold_fall  [NPH];
  bit [7:0] prearm_seen = '0;
  bit [7:0] hold_seen = '0;
  logic [NPH-1:0] prearm_r = '0;
  logic [NPH-1:0] hold_r = '0;

  always @(posedge i_clk) begin
    for (int r = 0; r < NPH; r++) begin
      if (tb.u_dut.prearm[r] && !prearm_r[r] && !prearm_seen[r]) begin
        prearm_rise[r] = now();
        prearm_seen[r] = 1;
      end
      if (!tb.u_dut.prearm[r] && prearm_r[r]) prearm_fall[r] = now();
      if (tb.u_dut.hold[r] && !hold_r[r] && !hold_seen[r]) begin
        hold_rise[r] = now();
        hold_seen[r] = 1;
      end
      if (!tb.u_dut.hold[r] && hold_r[r]) hold_fall[r] = now();
    end
    prearm_r = tb.u_dut.prearm;
    hold_r   = tb.u_dut.hold;
  end

  function automatic void clear_edges();
    prearm_seen = '0;
    hold_seen   = '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Automatic count monitor
  // ---------------------------------------------------------------------------
  // At every estimate update the target count must follow the adding and
  // shedding rules. The decision monitor below does not judge decisions that
  // fall within COUNT_MARGIN ticks of a dwell boundary; at the boundary itself
  // this monitor judges only that no shed comes DWELL ticks or fewer after the
  // previous change of the count or after the fast path.
  longint           count_change_cycle = -1_000_000_000;
  longint           fast_cycle = -1_000_000_000;
  int               count_prev_r = 0;
  int               adds_checked = 0;
  int               sheds_checked = 0;
  int               holds_checked = 0;
  int               max_add_jump = 0;
  int               shed_steps = 0;
  int               shed_gap_min = 1_000_000_000;
  int               count_errors = 0;
  int               hyst_holds = 0;
  int               dwell_holds = 0;
  int               fast_holds = 0;
  logic   [NPH-1:0] usable_seen_r = '0;
  longint           usable_change_cycle = -1_000_000_000;
  longint           cfg_change_cycle = -1_000_000_000;
  logic   [   11:0] count_cfg_r = '0;
  int               limit_falls = 0;

  function automatic int count_limit();
    int usable_count;
    usable_count = $countones(tb.u_dut.usable);
    return (int'(tb.u_dut.cfg.n_cfg) < usable_count) ? int'(tb.u_dut.cfg.n_cfg) : usable_count;
  endfunction

  always @(posedge i_clk) begin
    int n;
    int d;
    longint c;
    c = tb.u_lib.cycle_r;
    n = int'(tb.u_dut.n_target);
    if (tb.u_dut.fast) fast_cycle = c;
    if (tb.u_dut.usable != usable_seen_r) usable_change_cycle = c;
    usable_seen_r = tb.u_dut.usable;
    if ({tb.u_dut.cfg.n_cfg, tb.u_dut.cfg.n_min, tb.u_dut.cfg.auto_mode, tb.u_dut.cfg.rail_en,
         2'b0} != count_cfg_r)
      cfg_change_cycle = c;
    count_cfg_r = {
      tb.u_dut.cfg.n_cfg, tb.u_dut.cfg.n_min, tb.u_dut.cfg.auto_mode, tb.u_dut.cfg.rail_en, 2'b0
    };
    if (n != count_prev_r) begin
      d = n - count_prev_r;
      if (auto_check && tb.u_dut.rail_run && c - usable_change_cycle > COUNT_SETTLE &&
          c - cfg_change_cycle > COUNT_SETTLE) begin
        if (d > 0) begin
          if (d > max_add_jump) max_add_jump = d;
        end else if (count_prev_r > count_limit()) begin
          // Above the configured maximum the count falls to it at once
          limit_falls++;
          // A hold may end a cycle before the count follows, so only the floor is judged
          check(n >= count_limit(), $sformatf(
                "count fell from %0d to %0d, limit %0d", count_prev_r, n, count_limit()));
        end else begin
          shed_steps++;
          if (c - count_change_cycle < shed_gap_min) shed_gap_min = int'(c - count_change_cycle);
          check(d == -1, $sformatf("count fell from %0d to %0d in one step", count_prev_r, n));
          check(c - count_change_cycle > longint'(dwell), $sformatf(
                "count fell to %0d %0d ticks after the previous change, DWELL %0d",
                n,
                c - count_change_cycle,
                dwell
                ));
          check(
              c - fast_cycle > longint'(dwell), $sformatf(
              "count fell to %0d %0d ticks after the fast path, DWELL %0d", n, c - fast_cycle, dwell
              ));
          check(count_prev_r < 1 || tb.u_dut.hold[count_prev_r-1] == 1'b0, $sformatf(
                "count fell to %0d with rank %0d held", n, count_prev_r - 1));
        end
      end
      count_change_cycle = c;
    end
    count_prev_r = n;
  end

  // Decision at each estimate update, judged once it has settled
  always @(posedge i_clk) begin
    int     n_old;
    int     n_new;
    int     estimate;
    int     want;
    longint since_change;
    longint since_fast;
    bit     shed_ok;
    bit     shed_no;
    int     held_top;
    int     held_early;
    if (auto_check && tb.u_dut.rail_run && tb.u_dut.itot_valid &&
        tb.u_dut.loop_state == LOOP_CLOSED) begin
      n_old        = int'(tb.u_dut.n_target);
      since_change = tb.u_lib.cycle_r - count_change_cycle;
      since_fast   = tb.u_lib.cycle_r - fast_cycle;
      held_early   = -1;
      for (int r = 0; r < NPH; r++) if (tb.u_dut.hold[r] || tb.u_dut.prearm[r]) held_early = r;
      repeat (COUNT_SETTLE / 2) @(posedge i_clk);
      estimate = int'(tb.u_dut.est);
      held_top = -1;
      for (int r = 0; r < NPH; r++) if (tb.u_dut.hold[r] || tb.u_dut.prearm[r]) held_top = r;
      repeat (COUNT_SETTLE / 2) @(posedge i_clk);
      n_new = int'(tb.u_dut.n_target);

      // A hold that ends between the update and the sample is not judged
      if ((held_early >= n_old - 1) == (held_top >= n_old - 1) &&
          tb.u_lib.cycle_r - usable_change_cycle > 4 * COUNT_SETTLE &&
          tb.u_lib.cycle_r - cfg_change_cycle > 4 * COUNT_SETTLE && tb.u_dut.prearm == '0) begin
        want = clamp_count(count_for(estimate, int'(tb.u_dut.cfg.n_cfg)));
        shed_ok = n_old > int'(tb.u_dut.cfg.n_min) && estimate < threshold(n_old) - hyst &&
            since_change >= dwell + COUNT_MARGIN && since_fast > dwell + COUNT_MARGIN &&
            held_top < n_old - 1;
        shed_no = n_old <= int'(tb.u_dut.cfg.n_min) || estimate >= threshold(n_old) - hyst ||
            since_change < dwell - COUNT_MARGIN || since_fast < dwell - COUNT_MARGIN ||
            held_top >= n_old - 1;
        if (n_old <= 8 && n_old >= 2) begin
          if (estimate < threshold(n_old) && estimate >= threshold(n_old) - hyst) hyst_holds++;
          if (estimate < threshold(n_old) - hyst && since_change < dwell - COUNT_MARGIN)
            dwell_holds++;
          if (estimate < threshold(
                  n_old
              ) - hyst && since_fast < dwell - COUNT_MARGIN && since_change >= dwell + COUNT_MARGIN)
            fast_holds++;
        end
        if (want > n_old) begin
          adds_checked++;
          if (n_new != want) count_errors++;
          check(n_new == want, $sformatf(
                "estimate %0d (%.2f A): count %0d, expected a rise from %0d to %0d",
                estimate,
                real'(estimate) / AMP,
                n_new,
                n_old,
                want
                ));
        end else if (shed_ok) begin
          sheds_checked++;
          if (n_new != n_old - 1) count_errors++;
          check(n_new == n_old - 1, $sformatf(
                "estimate %0d (%.2f A): count %0d, expected a shed from %0d (%0d ticks since change)",
                estimate,
                real'(estimate) / AMP,
                n_new,
                n_old,
                since_change
                ));
        end else if (shed_no) begin
          holds_checked++;
          if (n_new != n_old) count_errors++;
          check(n_new == n_old, $sformatf(
                "estimate %0d (%.2f A): count %0d, expected %0d to hold",
                estimate,
                real'(estimate) / AMP,
                n_new,
                n_old
                ));
        end
      end
    end
  end

  // Pre-activated ranks are wanted
  int prearm_floor_checked = 0;
  int prearm_age_r[NPH];

  always @(posedge i_clk) begin
    for (int r = 0; r < NPH; r++) begin
      prearm_age_r[r] = (tb.u_dut.prearm[r] && tb.u_dut.rail_run) ? prearm_age_r[r] + 1 : 0;
      if (prearm_age_r[r] == COUNT_SETTLE && r < usable_count()) begin
        prearm_floor_checked++;
        check(int'(tb.u_dut.n_target) > r, $sformatf(
              "rank %0d pre-activated for %0d cycles, target count %0d",
              r,
              COUNT_SETTLE,
              tb.u_dut.n_target
              ));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bank change and slot monitor
  // ---------------------------------------------------------------------------
  // A bank change pulse is matched with a change of the switching count that
  // falls within BANK_SLACK cycles of it, on either side.
  localparam int BANK_SLACK = 2;

  int     bank_changes_checked = 0;
  int     slots_checked = 0;
  int     count_changes = 0;
  int     bank_offset_min = 100;
  int     bank_offset_max = -100;
  int     n_switching_r = 0;
  bit     change_open = 0;
  bit     pulse_open = 0;
  longint change_cycle_r;
  longint pulse_cycle_r;
  int     pulse_bank_r;

  function automatic int bank_for(input int count);
    int n;
    n = (count == 0) ? 1 : count;
    return (bank_map_r >> (2 * (n - 1))) & 3;
  endfunction

  function automatic void bank_match(input int bank, input int count, input int offset);
    bank_changes_checked++;
    if (offset < bank_offset_min) bank_offset_min = offset;
    if (offset > bank_offset_max) bank_offset_max = offset;
    check(bank == bank_for(count), $sformatf(
          "bank %0d at the change to %0d switching phases, BANK_MAP gives %0d",
          bank,
          count,
          bank_for(
              count
          )
          ));
  endfunction

  always @(posedge i_clk) begin
    int     n;
    int     position;
    longint c;
    n = int'(tb.u_dut.n_switching);
    c = tb.u_lib.cycle_r;
    if (bank_check && tb.u_dut.rst_n === 1'b1) begin
      if (n != n_switching_r) begin
        count_changes++;
        if (pulse_open && c - pulse_cycle_r <= BANK_SLACK) begin
          bank_match(pulse_bank_r, n, int'(pulse_cycle_r - c));
          pulse_open = 0;
        end else begin
          check(!change_open, $sformatf("switching count changed twice with no bank change"));
          change_open    = 1;
          change_cycle_r = c;
        end
      end
      if (tb.u_dut.bank_change) begin
        if (change_open && c - change_cycle_r <= BANK_SLACK) begin
          bank_match(int'(tb.u_dut.bank), n, int'(c - change_cycle_r));
          change_open = 0;
        end else begin
          pulse_open    = 1;
          pulse_cycle_r = c;
          pulse_bank_r  = int'(tb.u_dut.bank);
        end
      end
      if (change_open && c - change_cycle_r > BANK_SLACK) begin
        check(0, $sformatf("no bank change pulse when the switching count became %0d", n));
        change_open = 0;
      end
      if (pulse_open && c - pulse_cycle_r > BANK_SLACK) begin
        check(0, $sformatf("bank change pulse with no change of the switching count (%0d)", n));
        pulse_open = 0;
      end

      // Slot of a switching phase is its position among them
      if (tb.u_dut.wrap) begin
        position = 0;
        for (int p = 0; p < NPH; p++)
        if (tb.u_dut.switching[p]) begin
          check(int'(tb.u_dut.slot[p]) == position, $sformatf(
                "phase %0d in slot %0d, position %0d among switching phases 0x%02h",
                p,
                tb.u_dut.slot[p],
                position,
                tb.u_dut.switching
                ));
          position++;
        end
        check(position == n, $sformatf(
              "switching count %0d, switching mask 0x%02h", n, tb.u_dut.switching));
        slots_checked++;
      end
    end else begin
      change_open = 0;
      pulse_open  = 0;
    end
    n_switching_r = n;
  end

  // ---------------------------------------------------------------------------
  // Register helpers
  // ---------------------------------------------------------------------------
  task automatic read_time(output time_t value);
    data_t low;
    data_t high;
    tb.u_lib.rd(A_TIME_LO, low);
    tb.u_lib.rd(A_TIME_HI, high);
    value = time_t'({high[15:0], low});
  endtask

  task automatic set_ctrl(input bit rail, input bit prefetch);
    tb.u_lib.wr(A_CTRL, tb.u_lib.ctrl_word(rail) | (data_t'(prefetch) << CTRL_PREFETCH_EN));
  endtask

  task automatic write_add_th();
    tb.u_lib.wr(A_ADD_TH_BASE + 12'h0, data_t'((add_th[3] << 16) | add_th[2]));
    tb.u_lib.wr(A_ADD_TH_BASE + 12'h4, data_t'((add_th[5] << 16) | add_th[4]));
    tb.u_lib.wr(A_ADD_TH_BASE + 12'h8, data_t'((add_th[7] << 16) | add_th[6]));
    tb.u_lib.wr(A_ADD_TH_BASE + 12'hC, data_t'(add_th[8]));
  endtask

  task automatic read_phase_status(input int phase, output int state, output int weight,
                                   output int wake);
    data_t data;
    tb.u_lib.rd(A_PHASE_STATUS_BASE + addr_t'(4 * phase), data);
    state  = int'(data[2:0]);
    weight = int'(data[7:4]);
    wake   = int'(data[31:12]);
  endtask

  // Lead of each rank from the wake latencies read back
  task automatic read_leads(output longint lead[NPH], output longint lead_max);
    int state;
    int weight;
    int wake;
    int phase;
    lead_max = 0;
    for (int r = 0; r < NPH; r++) begin
      lead[r] = 0;
      phase   = phase_of_rank(r);
      if (phase < 0) continue;
      read_phase_status(phase, state, weight, wake);
      lead[r] = longint'(wake) + longint'(8 + hint_margin) * longint'(tb.u_dut.cfg.period);
      if (lead[r] > lead_max) lead_max = lead[r];
    end
  endtask

  // ---------------------------------------------------------------------------
  // Hint scoreboard
  // ---------------------------------------------------------------------------
  typedef struct {
    int     tag;
    time_t  ts;
    int     load;
    int     duration;
    int     need;
    longint push_cycle;
    time_t  push_time;
    int     outcome_exp;
    int     first;
    time_t  first_time;
    int     extra;
    int     events;
  } hint_rec_t;

  hint_rec_t hints                    [$];
  int        cancel_miss_expected = 0;
  int        cancel_miss_seen = 0;
  int        events_popped = 0;

  // Index of the latest hint with this tag pushed before the given cycle
  function automatic int find_hint(input int tag, input longint cycle);
    for (int k = hints.size() - 1; k >= 0; k--)
    if (hints[k].tag == tag && hints[k].push_cycle <= cycle) return k;
    return -1;
  endfunction

  task automatic push_hint(input time_t ts, input int tag, input int load, input int duration,
                           input int result, input int outcome_exp, output int index);
    hint_rec_t rec;
    data_t data;
    logic [1:0] resp;
    resp = (result == HPUSH_OK || result == HPUSH_EXPIRED) ? RESP_OKAY : RESP_SLVERR;
    tb.u_lib.wr(A_HINT_TS_LO, data_t'(ts[31:0]));
    tb.u_lib.wr(A_HINT_TS_HI, data_t'(ts[47:32]));
    rec.tag         = tag;
    rec.ts          = ts;
    rec.load        = load;
    rec.duration    = duration;
    rec.need        = hint_need(load);
    rec.push_cycle  = tb.u_lib.cycle_r;
    rec.push_time   = now();
    rec.outcome_exp = outcome_exp;
    rec.first       = 0;
    rec.first_time  = '0;
    rec.extra       = 0;
    rec.events      = 0;
    tb.u_lib.wr_expect(A_HINT_CMD, data_t'((duration << 16) | (load << 6) | tag), 4'hF, resp);
    tb.u_lib.rd(A_HINT_CMD, data);
    check(int'(data[2:0]) == result, $sformatf(
          "push of tag %0d: result %0d, expected %0d", tag, data[2:0], result));
    index = -1;
    if (result == HPUSH_OK || result == HPUSH_EXPIRED) begin
      if (result == HPUSH_EXPIRED) rec.outcome_exp = HEV_EXPIRED;
      hints.push_back(rec);
      index = hints.size() - 1;
    end
  endtask

  task automatic cancel_hint(input int tag, input bit miss);
    tb.u_lib.wr(A_HINT_CANCEL, data_t'(tag));
    if (miss) cancel_miss_expected++;
  endtask

  // Pops the whole log and files each event under its hint
  task automatic pop_events(output int count);
    data_t  data;
    longint cycle;
    time_t  stamp;
    int     k;
    count = 0;
    forever begin
      tb.u_lib.rd(A_HINT_EVENT, data);
      if (!data[31]) break;
      count++;
      events_popped++;
      if (log_cycle_q.size() > 0) begin
        cycle = log_cycle_q.pop_front();
        stamp = log_time_q.pop_front();
      end else begin
        check(0, "event popped with no logged entry seen");
        cycle = tb.u_lib.cycle_r;
        stamp = now();
      end
      if (int'(data[10:8]) == HEV_CANCEL_MISS) begin
        cancel_miss_seen++;
        continue;
      end
      k = find_hint(int'(data[5:0]), cycle);
      if (k < 0) begin
        check(0, $sformatf("event 0x%08h for a tag never pushed", data));
        continue;
      end
      hints[k].events++;
      if (hints[k].first == 0) begin
        hints[k].first      = int'(data[10:8]);
        hints[k].first_time = stamp;
      end else begin
        hints[k].extra = int'(data[10:8]);
        check(
            hints[k].events == 2 && int'(data[10:8]) == HEV_RELEASED &&
              (hints[k].first == HEV_ACTED || hints[k].first == HEV_ACTED_LATE),
            $sformatf(
            "tag %0d: event %0d after outcome %0d", hints[k].tag, data[10:8], hints[k].first));
      end
    end
    check(log_cycle_q.size() == 0, $sformatf("%0d logged entries never popped", log_cycle_q.size()
          ));
  endtask

  // Each settled hint has exactly one outcome, the expected one where given
  task automatic check_outcomes(input string what);
    int count;
    pop_events(count);
    foreach (hints[k]) begin
      check(hints[k].first != 0, $sformatf(
            "%s: tag %0d (T 0x%012h) has no outcome", what, hints[k].tag, hints[k].ts));
      if (hints[k].outcome_exp != 0)
        check(hints[k].first == hints[k].outcome_exp, $sformatf(
              "%s: tag %0d outcome %0d, expected %0d",
              what,
              hints[k].tag,
              hints[k].first,
              hints[k].outcome_exp
              ));
    end
    check(cancel_miss_seen == cancel_miss_expected, $sformatf(
          "%s: %0d CANCEL_MISS events, expected %0d", what, cancel_miss_seen, cancel_miss_expected
          ));
  endtask

  task automatic wait_time(input time_t target);
    while (tdiff(now(), target) < 0) @(posedge i_clk);
  endtask

  // ---------------------------------------------------------------------------
  // Rail set-up for the phase manager tests
  // ---------------------------------------------------------------------------
  // Banks by count: 1-2 on bank 0, 3-4 on bank 1, 5-6 on bank 2, 7-8 on bank 3
  task automatic auto_defaults(input int step_amps);
    tb.u_lib.set_defaults();
    tb.u_lib.auto_mode = 1;
    tb.u_lib.design_count[0] = 2;
    tb.u_lib.design_count[1] = 3;
    tb.u_lib.design_count[2] = 5;
    tb.u_lib.design_count[3] = 7;
    for (int n = 1; n <= NPH; n++) tb.u_lib.count_bank[n] = (n - 1) / 2;
    bank_map_r = 0;
    for (int n = 1; n <= NPH; n++) bank_map_r |= tb.u_lib.count_bank[n] << (2 * (n - 1));
    for (int n = 2; n <= 8; n++) add_th[n] = (n - 1) * step_amps * AMP;
    hyst              = 4 * AMP;
    dwell             = 36000;
    hint_margin       = 2;
    off_min           = 3600;
    est_k             = 6;
    tb.u_lib.n_phase  = 2;
    tb.u_lib.fp_entry = tb.u_loop.arg_int("FP_ENTRY", 10 * MV_E);
    tb.u_lib.fp_exit  = tb.u_loop.arg_int("FP_EXIT", 8 * MV_E);
    tb.u_lib.fp_time  = tb.u_loop.arg_int("FP_TIME", 'h0001_0001);
  endtask

  task automatic write_phase_regs();
    write_add_th();
    tb.u_lib.wr(A_EST_CFG, data_t'(est_k));
    tb.u_lib.wr(A_HYST, data_t'(hyst));
    tb.u_lib.wr(A_DWELL, data_t'(dwell));
    tb.u_lib.wr(A_HINT_CFG, data_t'(hint_margin));
    tb.u_lib.wr(A_OFF_MIN, data_t'(off_min));
  endtask

  task automatic rail_up(output bit ok);
    data_t  data;
    int     polls;
    longint start;
    polls = 0;
    do begin
      tb.u_lib.rd(A_STATUS, data);
      if (data[4]) tb.u_lib.wait_cycles(100);
      polls++;
    end while (data[4] && polls < 100);
    check(!data[4], "STATUS VIN_UV still set before RAIL_EN");
    start = tb.u_lib.cycle_r;
    tb.u_lib.wr(A_CTRL, tb.u_lib.ctrl_word(1));
    tb.u_lib.wait_loop_state(LOOP_CLOSED, RAIL_UP_US, ok);
    check(ok, $sformatf("loop not CLOSED within %.0f us of RAIL_EN", RAIL_UP_US));
    if (!ok) tb.u_lib.dump_status();
    else
      note($sformatf(
           "loop CLOSED %.1f us after RAIL_EN, Vout %.4f V",
           real'(tb.u_lib.cycle_r - start) / CYCLES_PER_US,
           mrm_plant_get(
               "vout"
           )
           ));
  endtask

  task automatic bring_up(output bit ok);
    check(mrm_plant_get("vout") < 0.01, $sformatf(
          "output at %.3f V before the soft start", mrm_plant_get("vout")));
    write_phase_regs();
    tb.u_lib.configure();
    rail_up(ok);
  endtask

  // Automatic mode from few phases. The soft start charges the output with
  // about 200 A, which the estimate holds, so the full count is opened only
  // once the estimate has decayed to the load.
  task automatic open_count(input int target, input real timeout_us, output bit ok);
    data_t  data;
    longint deadline;
    deadline = tb.u_lib.cycle_r + longint'(timeout_us * CYCLES_PER_US);
    ok = 0;
    while (!ok && tb.u_lib.cycle_r < deadline) begin
      tb.u_lib.rd(A_EST, data);
      if (count_for(int'($signed(data[19:0])), 8) <= target) ok = 1;
      else tb.u_lib.wait_cycles(1000);
    end
    check(ok, $sformatf(
          "estimate %0d still above the threshold after %.0f us", $signed(data[19:0]), timeout_us));
    tb.u_lib.wr(A_PHASE_CFG, data_t'((tb.u_lib.populated << 8) | (tb.u_lib.n_min << 4) | 8));
    tb.u_lib.n_phase = 8;
  endtask

  // ---------------------------------------------------------------------------
  // hint_step and nohint_step: 40 A to 200 A at 1 A/ns from two phases
  // ---------------------------------------------------------------------------
  task automatic load_step(input bit with_hint);
    bit               ok;
    string            name;
    time_t            start;
    time_t            step_time;
    longint           lead       [NPH];
    longint           lead_max;
    int               index;
    real              pre_mean;
    real              vmin;
    real              vmax;
    real              post_mean;
    real              undershoot;
    data_t            status;
    logic   [NPH-1:0] on_at_step;

    name = with_hint ? "hint_step" : "nohint_step";
    auto_defaults(25);
    bring_up(ok);
    if (!ok) return;
    set_ctrl(1, 1);

    // Two phases at 40 A
    tb.u_lib.set_load(40.0, 5.0, 1);
    tb.u_loop.wait_switching(2, 100.0, ok);
    open_count(2, 400.0, ok);
    tb.u_lib.wait_us(20.0);
    tb.u_lib.rd(A_STATUS, status);
    check(int'(status[11:8]) == 2 && int'(status[15:12]) == 2, $sformatf(
          "%s: STATUS 0x%08h before the hint, expected two phases", name, status));
    read_leads(lead, lead_max);

    read_time(start);
    step_time = start + time_t'(longint'(60.0 * CYCLES_PER_US));
    if (with_hint) begin
      push_hint(step_time, 5, 200 * QUARTER_AMPS, units_for(150.0), HPUSH_OK, HEV_ACTED, index);
      check(hints[index].need == 8, $sformatf("%s: hint needs %0d phases", name, hints[index].need
            ));
    end

    // Pre-step mean over the last 10 us, then the step at T
    wait_time(step_time - time_t'(3600));
    tb.u_lib.meas_start();
    wait_time(step_time);
    tb.u_lib.meas_stop(pre_mean, vmin, vmax);
    on_at_step = tb.u_dut.rank_on_full;
    tb.u_lib.set_load(200.0, 1000.0, 0);
    tb.u_lib.meas_start();
    tb.u_lib.wait_us(60.0);
    tb.u_lib.meas_stop(post_mean, vmin, vmax);
    undershoot = (pre_mean - vmin) * 1.0e3;
    $display(
        "figure: %s undershoot %.2f mV (pre-step mean %.5f V, minimum %.5f V, peak %.5f V), %0d ranks ON at the step, lead max %.1f us",
        name, undershoot, pre_mean, vmin, vmax, $countones(on_at_step),
        real'(lead_max) / CYCLES_PER_US);
    if (with_hint) begin
      check(undershoot <= 30.0, $sformatf("%s: undershoot %.2f mV, limit 30 mV", name, undershoot));
      check(on_at_step == 8'hFF, $sformatf("%s: ranks ON at T 0x%02h", name, on_at_step));
      tb.u_lib.wait_us(100.0);
      check_outcomes(name);
      $display("figure: %s outcome logged %0d ticks after T", name, tdiff(hints[index].first_time,
                                                                          step_time));
      check(tdiff(hints[index].first_time, step_time) >= 0 && tdiff(
            hints[index].first_time, step_time) <= LOG_SLACK, $sformatf(
            "%s: ACTED logged %0d ticks from T", name, tdiff(hints[index].first_time, step_time)));
      tb.u_lib.check_no_fault({name, " end"});
    end else begin
      tb.u_lib.rd(A_RAIL_CAUSE, status);
      $display("figure: %s RAIL_CAUSE 0x%0h after the step", name, status);
      check(tb.u_lib.meas_count > 0, "no output sample after the step");
    end
    tb.u_loop.report_checker();
  endtask


  // ---------------------------------------------------------------------------
  // Shared steps of the hint and count tests
  // ---------------------------------------------------------------------------
  function automatic int units_for(input real us);
    return int'(us * CYCLES_PER_US / 256.0 + 0.5);
  endfunction

  function automatic time_t ticks(input real us);
    return time_t'(longint'(us * CYCLES_PER_US));
  endfunction

  function automatic time_t hint_end(input int index);
    return hints[index].ts + time_t'(longint'(hints[index].duration) * 256);
  endfunction

  task automatic push_ahead(input real us, input int tag, input real amps, input real duration_us,
                            input int result, input int outcome_exp, output int index);
    time_t t;
    read_time(t);
    push_hint(t + time_t'($signed(longint'(us * CYCLES_PER_US))), tag, int'(amps * QUARTER_AMPS),
              units_for(duration_us), result, outcome_exp, index);
  endtask

  // Logged within LOG_SLACK ticks after the expected time
  function automatic void check_logged_at(input int index, input time_t expected,
                                          input string what);
    longint delta;
    delta = tdiff(hints[index].first_time, expected);
    $display("figure: %s: tag %0d outcome %0d logged %0d ticks after the expected time", what,
             hints[index].tag, hints[index].first, delta);
    check(delta >= 0 && delta <= LOG_SLACK, $sformatf(
          "%s: tag %0d logged %0d ticks from the expected time", what, hints[index].tag, delta));
  endfunction

  // Logged while the push was in progress or just after it
  function automatic void check_logged_at_push(input int index, input string what);
    longint delta;
    delta = tdiff(hints[index].first_time, hints[index].push_time);
    $display("figure: %s: tag %0d outcome %0d logged %0d ticks after the push began", what,
             hints[index].tag, hints[index].first, delta);
    check(delta >= 0 && delta <= 200, $sformatf(
          "%s: tag %0d logged %0d ticks after the push began", what, hints[index].tag, delta));
  endfunction

  function automatic void check_edge(input bit seen, input time_t edge_time, input time_t expected,
                                     input string what);
    longint delta;
    delta = tdiff(edge_time, expected);
    check(seen && delta >= -2 && delta <= FIRE_SLACK, $sformatf(
          "%s: %s %0d ticks from the expected time", what, seen ? "edge" : "no edge", delta));
  endfunction

  task automatic hint_status(output int live, output int logged, output int sticky);
    data_t data;
    tb.u_lib.rd(A_HINT_STATUS, data);
    live   = int'(data[4:0]);
    logged = int'(data[13:8]);
    sticky = int'(data[20:16]);
  endtask

  task automatic wait_state(input int phase, input int state, input real timeout_us, output bit ok);
    longint deadline;
    deadline = tb.u_lib.cycle_r + longint'(timeout_us * CYCLES_PER_US);
    while (int'(tb.u_dut.phase_state[phase]) != state && tb.u_lib.cycle_r < deadline)
      @(posedge i_clk);
    ok = int'(tb.u_dut.phase_state[phase]) == state;
    check(ok, $sformatf("phase %0d not in state %0d within %.0f us", phase, state, timeout_us));
  endtask

  // Every phase above the given count OFF, so that a later add starts from OFF
  task automatic wait_settled(input int count, input real timeout_us, output bit ok);
    longint deadline;
    bit     idle;
    deadline = tb.u_lib.cycle_r + longint'(timeout_us * CYCLES_PER_US);
    do begin
      idle = int'(tb.u_dut.n_switching) == count && int'(tb.u_dut.n_target) == count;
      for (int r = count; r < usable_count(); r++)
      if (int'(tb.u_dut.phase_state[phase_of_rank(r)]) != PH_OFF) idle = 0;
      if (!idle) tb.u_lib.wait_cycles(100);
    end while (!idle && tb.u_lib.cycle_r < deadline);
    ok = idle;
    check(ok, $sformatf(
          "not settled at %0d phases within %.0f us (target %0d, switching %0d)",
          count,
          timeout_us,
          tb.u_dut.n_target,
          tb.u_dut.n_switching
          ));
  endtask

  task automatic auto_start(input real amps, input int count, output bit ok);
    tb.u_lib.n_phase = count;
    bring_up(ok);
    if (!ok) return;
    set_ctrl(1, 1);
    tb.u_lib.set_load(amps, 5.0, 1);
    tb.u_loop.wait_switching(count, 100.0, ok);
    open_count(count, 400.0, ok);
    tb.u_lib.wait_us(30.0);
    check(int'(tb.u_dut.n_switching) == count, $sformatf(
          "%0d phases switching at %.0f A, expected %0d", tb.u_dut.n_switching, amps, count));
    bank_check = 1;
    auto_check = 1;
  endtask

  task automatic report_monitors(input string name);
    $display(
        "figure: %s count decisions: %0d adds, %0d sheds, %0d holds checked (%0d by hysteresis, %0d by dwell, %0d by fast path)",
        name, adds_checked, sheds_checked, holds_checked, hyst_holds, dwell_holds, fast_holds);
    $display(
        "figure: %s count changes: largest add %0d phases, %0d sheds, %0d falls to the limit, closest sheds %0d ticks apart (DWELL %0d)",
        name, max_add_jump, shed_steps, limit_falls, shed_gap_min, dwell);
    $display(
        "figure: %s %0d switching-count changes, %0d bank changes matched (pulse %0d..%0d cycles from the change), %0d wraps with slots checked, %0d pre-activation floors",
        name, count_changes, bank_changes_checked, bank_offset_min, bank_offset_max, slots_checked,
        prearm_floor_checked);
    check(bank_changes_checked == count_changes, $sformatf(
          "%s: %0d bank changes matched for %0d count changes",
          name,
          bank_changes_checked,
          count_changes
          ));
    check(count_changes > 0, {name, ": the switching count never changed"});
    check(slots_checked > 0, {name, ": no slot was checked"});
    check(tb.u_dut.u_checker.u_dpwm_check.offsets_checked > 0, {name, ": no period start checked"});
  endtask

  task automatic finish(input string name);
    auto_check = 0;
    bank_check = 0;
    tb.u_lib.check_no_fault({name, " end"});
    tb.u_loop.report_checker();
  endtask

  // ---------------------------------------------------------------------------
  // sharing: current balance after calibration, with DCR and sense errors
  // ---------------------------------------------------------------------------
  bit     share_on = 0;
  real    share_sum    [NPH];
  longint share_count;

  always @(posedge i_clk) begin
    if (share_on) begin
      for (int p = 0; p < NPH; p++) share_sum[p] += mrm_plant_get(tb.u_lib.il_name[p]);
      share_count++;
    end
  end

  // Largest deviation of a phase from the per-phase mean, in percent
  task automatic measure_sharing(input string what, input real us, output real worst);
    real mean;
    real dev;
    real il[NPH];
    string text;
    for (int p = 0; p < NPH; p++) share_sum[p] = 0.0;
    share_count = 0;
    share_on = 1;
    tb.u_lib.wait_us(us);
    share_on = 0;
    mean = 0.0;
    for (int p = 0; p < NPH; p++) begin
      il[p] = share_sum[p] / real'(share_count);
      mean += il[p] / NPH;
    end
    worst = 0.0;
    text  = "";
    for (int p = 0; p < NPH; p++) begin
      dev  = (il[p] - mean) / mean * 100.0;
      text = {text, $sformatf(" %.3f", il[p])};
      if (dev < 0.0) dev = -dev;
      if (dev > worst) worst = dev;
    end
    $display(
        "figure: sharing %s: per-phase mean %.3f A over %.0f us, worst deviation %.2f %%, phases (A)%s",
        what, mean, us, worst, text);
  endtask

  // Spreads the errors over each range so that both ends are always present
  task automatic inject_mismatch();
    int order[NPH];
    int pick;
    int swap;
    real dcr[NPH];
    real gain[NPH];
    real offset;
    real dcr_spread;
    dcr_spread = tb.u_loop.arg_real("DCR_SPREAD", 0.10);
    for (int kind = 0; kind < 2; kind++) begin
      for (int p = 0; p < NPH; p++) order[p] = p;
      for (int p = NPH - 1; p > 0; p--) begin
        pick = random_below(p + 1);
        swap = order[p];
        order[p] = order[pick];
        order[pick] = swap;
      end
      for (int p = 0; p < NPH; p++) begin
        if (kind == 0) begin
          dcr[p] = 0.5e-3 * (1.0 - dcr_spread + 2.0 * dcr_spread * real'(order[p]) / (NPH - 1));
          mrm_plant_set($sformatf("dcr%0d", p), dcr[p]);
        end else begin
          gain[p] = -0.03 + 0.06 * real'(order[p]) / (NPH - 1);
          mrm_plant_set($sformatf("gain_err%0d", p), gain[p]);
        end
      end
    end
    for (int p = 0; p < NPH; p++) begin
      offset = random_real(-2.0, 2.0);
      mrm_plant_set($sformatf("offset%0d", p), offset);
      note($sformatf(
           "phase %0d: DCR %.4f mOhm, IMON gain error %.4f, offset %.3f A",
           p,
           dcr[p] * 1.0e3,
           gain[p],
           offset
           ));
    end
  endtask

  task automatic sharing();
    bit    ok;
    real   loads[$];
    real   worst;
    string trims;
    data_t data;
    int    kp;
    int    ki;

    tb.u_lib.set_defaults();
    tb.u_lib.n_phase = 8;
    tb.u_loop.arg_list("LOADS", "120,240", loads);
    kp = tb.u_loop.arg_int("BAL_KP", 832);
    ki = tb.u_loop.arg_int("BAL_KI", 4096);
    inject_mismatch();
    tb.u_lib.configure();
    rail_up(ok);
    if (!ok) return;
    tb.u_lib.calibrate_imon(24.0, 160.0);

    // With the balance loop off the spread must exceed the limit, or the test
    // proves nothing
    tb.u_lib.set_load(loads[0], 5.0, 1);
    tb.u_lib.wait_us(80.0);
    measure_sharing($sformatf("at %.0f A, balance off", loads[0]), 100.0, worst);
    check(worst > 3.0, $sformatf("stimulus: only %.2f %% deviation with the balance loop off", worst
          ));

    tb.u_lib.wr(A_BAL_GAIN, data_t'((ki << 16) | kp));
    tb.u_lib.wr(A_BAL_LIM, 32'd64);
    foreach (loads[k]) begin
      tb.u_lib.set_load(loads[k], 5.0, 1);
      tb.u_lib.wait_us(150.0);
      measure_sharing($sformatf("at %.0f A, BAL_KP %0d BAL_KI %0d", loads[k], kp, ki), 100.0,
                      worst);
      check(worst <= 3.0, $sformatf(
            "phase current %.2f %% from the per-phase mean at %.0f A", worst, loads[k]));
      trims = "";
      for (int p = 0; p < NPH; p++) begin
        tb.u_lib.rd(A_TRIM_BASE + addr_t'(4 * p), data);
        trims = {trims, $sformatf(" %0d", $signed(data[15:0]))};
      end
      $display("figure: sharing at %.0f A: trims%s", loads[k], trims);
    end
    tb.u_lib.check_no_fault("end of sharing");
    tb.u_loop.report_checker();
  endtask

  // ---------------------------------------------------------------------------
  // hint_order: overlapping hints act in time order and each gets one outcome
  // ---------------------------------------------------------------------------
  task automatic hint_order();
    bit               ok;
    longint           lead     [NPH];
    longint           lead_max;
    int               a;
    int               b;
    int               c;
    time_t            t0;
    logic   [NPH-1:0] on_at_t;

    auto_defaults(25);
    dwell = 7200;
    auto_start(40.0, 2, ok);
    if (!ok) return;
    read_leads(lead, lead_max);
    $display("figure: hint_order leads (ticks) %0d %0d %0d %0d %0d %0d %0d %0d", lead[0], lead[1],
             lead[2], lead[3], lead[4], lead[5], lead[6], lead[7]);
    check(lead_max == 10800 + 10 * 360, $sformatf(
          "largest lead %0d with unmeasured ranks, expected %0d", lead_max, 10800 + 10 * 360));

    // A (5 ranks) pushed first but due last; B (3 ranks) and C (7 ranks) share
    // a time. The table fires one hint per cycle, so C fires one tick after B,
    // but it is judged on the sample in which both became due and is not late.
    clear_edges();
    read_time(t0);
    push_hint(t0 + ticks(150.0), 21, 100 * QUARTER_AMPS, units_for(60.0), HPUSH_OK, HEV_ACTED, a);
    push_hint(t0 + ticks(100.0), 22, 60 * QUARTER_AMPS, units_for(80.0), HPUSH_OK, HEV_ACTED, b);
    push_hint(t0 + ticks(100.0), 23, 150 * QUARTER_AMPS, units_for(20.0), HPUSH_OK, HEV_ACTED, c);
    check(hints[a].need == 5 && hints[b].need == 3 && hints[c].need == 7, $sformatf(
          "needs %0d %0d %0d, expected 5 3 7", hints[a].need, hints[b].need, hints[c].need));

    // B and C fire at T - L_max and hold ranks 0 to 6
    wait_time(hints[b].ts);
    on_at_t = tb.u_dut.rank_on_full;
    for (int r = 0; r < 7; r++) begin
      if (r >= 2)
        check_edge(hold_seen[r], hold_rise[r], hints[b].ts - time_t'(lead_max), $sformatf(
                   "hold of rank %0d at the fire of B and C", r));
      check_edge(prearm_seen[r], prearm_rise[r], hints[b].ts - time_t'(lead[r]), $sformatf(
                 "pre-activation of rank %0d", r));
    end
    check(!hold_seen[7] && !prearm_seen[7], "rank 7 held or pre-activated by hints that need 7");
    check(on_at_t[6:0] == 7'h7F, $sformatf("ranks ON at the time of B and C 0x%02h", on_at_t));

    // C ends first and releases ranks 5 and 6, A keeps ranks 3 and 4
    wait_time(hint_end(c) + time_t'(100));
    for (int r = 5; r < 7; r++)
      check_edge(1'b1, hold_fall[r], hint_end(c), $sformatf("hold of rank %0d at the end of C", r));
    check(tb.u_dut.hold == 8'h1F, $sformatf("holds 0x%02h after C ended", tb.u_dut.hold));
    wait_time(hints[a].ts);
    on_at_t = tb.u_dut.rank_on_full;
    check(on_at_t[4:0] == 5'h1F, $sformatf("ranks ON at the time of A 0x%02h", on_at_t));
    wait_time(hint_end(b) + time_t'(100));
    check(tb.u_dut.hold == 8'h1F, $sformatf("holds 0x%02h after B ended", tb.u_dut.hold));
    wait_time(hint_end(a) + time_t'(100));
    check(tb.u_dut.hold == '0 && tb.u_dut.prearm == '0, "holds left after every hint ended");

    // B and C at their T in arrival order, then A at its T
    check_outcomes("hint_order");
    check_logged_at(b, hints[b].ts, "hint_order B");
    check_logged_at(c, hints[c].ts, "hint_order C");
    check_logged_at(a, hints[a].ts, "hint_order A");
    check(tdiff(hints[b].first_time, hints[c].first_time) < 0 && tdiff(
          hints[c].first_time, hints[a].first_time) < 0,
          "outcomes not logged in the order B, C, A");

    // Back to two phases one at a time
    wait_settled(2, 250.0, ok);
    report_monitors("hint_order");
    check(shed_steps >= 5, $sformatf("%0d sheds after the hints, expected 5", shed_steps));
    finish("hint_order");
  endtask

  // ---------------------------------------------------------------------------
  // hint_edge: pushes at reset, in the past, inside the lead, cancels, table limits
  // ---------------------------------------------------------------------------
  // A push accepted in the first cycle after the internal reset is released
  task automatic first_cycle_push();
    longint           rise_cycle;
    logic   [NPH-1:0] enabled;
    data_t            data;
    int               live;
    int               logged;
    int               sticky;
    int               index;

    tb.u_lib.hold_reset();
    tb.u_lib.wait_cycles(6);
    tb.u_axi.zero_delay = 1;
    rise_cycle = -1;
    fork
      tb.u_axi.write(A_HINT_CMD, 32'h0010_0101, 4'hF, RESP_SLVERR);
      begin
        tb.u_lib.wait_cycles(3);
        tb.u_lib.release_reset();
        while (tb.u_dut.rst_n !== 1'b1) @(posedge i_clk);
        rise_cycle = tb.u_axi.cycle_r;
      end
    join
    tb.u_axi.zero_delay = 0;
    check(tb.u_axi.aw_cycle == rise_cycle && tb.u_axi.w_cycle == rise_cycle, $sformatf(
          "HINT_CMD taken %0d/%0d cycles after the internal reset release",
          tb.u_axi.aw_cycle - rise_cycle,
          tb.u_axi.w_cycle - rise_cycle
          ));
    tb.u_lib.rd_check(A_HINT_CMD, HPUSH_PREFETCH_OFF, 32'h7, "result of the push at reset");
    hint_status(live, logged, sticky);
    check(live == 0 && logged == 0 && sticky == (1 << (STICKY_PREFETCH_OFF - 16)), $sformatf(
          "HINT_STATUS after the push at reset: live %0d logged %0d sticky 0x%02h",
          live,
          logged,
          sticky
          ));
    tb.u_lib.wr(A_HINT_STATUS, 32'h1F << 16);

    // With prefetch on the time base has just restarted, and the rail is off
    tb.u_lib.wr(A_CTRL, 32'h1 << CTRL_PREFETCH_EN);
    check(tdiff(now(), time_t'(1000)) < 0, $sformatf("time 0x%012h just after reset", now()));
    push_hint(time_t'(3000), 9, 100 * QUARTER_AMPS, 20, HPUSH_OK, HEV_ACTED_LATE, index);
    enabled = '0;
    while (tdiff(
        now(), hint_end(index) + time_t'(100)
    ) < 0) begin
      enabled |= tb.o_phase_en;
      @(posedge i_clk);
    end
    check(enabled == '0, $sformatf("phases 0x%02h enabled by a hint with the rail off", enabled));
    check(tb.u_dut.hold == '0 && tb.u_dut.prearm == '0, "holds left after the hint ended");
    check_outcomes("push after reset");
    check_logged_at_push(index, "push after reset");
    tb.u_lib.wr(A_CTRL, 32'h0);
  endtask

  task automatic hint_edge();
    bit    ok;
    int    index;
    int    past_met;
    int    past_late;
    int    in_lead;
    int    live;
    int    logged;
    int    sticky;
    time_t t0;

    first_cycle_push();
    auto_defaults(25);
    dwell = 7200;
    auto_start(40.0, 2, ok);
    if (!ok) return;

    // Already past: met at once, or late at once
    push_ahead(-10.0, 1, 40.0, 100.0, HPUSH_OK, HEV_ACTED, past_met);
    push_ahead(-5.0, 2, 100.0, 40.0, HPUSH_OK, HEV_ACTED_LATE, past_late);
    tb.u_lib.wait_cycles(COUNT_SETTLE);
    check(tb.u_dut.prearm[4:0] == 5'h1F && int'(tb.u_dut.n_target) >= 5, $sformatf(
          "late past hint: pre-activation 0x%02h, target %0d", tb.u_dut.prearm, tb.u_dut.n_target));

    // Inside its lead time
    push_ahead(15.0, 3, 150.0, 20.0, HPUSH_OK, HEV_ACTED_LATE, in_lead);

    // Over before it is pushed
    push_ahead(-300.0, 4, 40.0, 2.0, HPUSH_EXPIRED, HEV_EXPIRED, index);
    check_outcomes("hint_edge past");
    check_logged_at_push(past_met, "already past, ranks ON");
    check_logged_at_push(past_late, "already past, ranks missing");
    check_logged_at_push(in_lead, "inside the lead time");
    check_logged_at_push(index, "expired");
    wait_time(hint_end(past_met) + time_t'(100));
    wait_settled(2, 300.0, ok);

    // Cancel before the fire: nothing is held or pre-activated
    clear_edges();
    push_ahead(300.0, 5, 60.0, 10.0, HPUSH_OK, HEV_CANCELLED, index);
    tb.u_lib.wait_us(5.0);
    cancel_hint(5, 0);
    tb.u_lib.wait_us(2.0);
    check(hold_seen == '0 && prearm_seen == '0, $sformatf(
          "cancel before the fire: holds 0x%02h pre-activations 0x%02h seen", hold_seen, prearm_seen
          ));

    // Cancel after the fire and the pre-activation, before T
    push_ahead(50.0, 6, 125.0, 20.0, HPUSH_OK, HEV_RELEASED, index);
    check(hints[index].need == 6, $sformatf("need %0d, expected 6", hints[index].need));
    wait (tb.u_dut.prearm[5]);
    tb.u_lib.wait_us(2.0);
    check(tb.o_phase_en[5] == 1'b1, "rank 5 not woken by the pre-activation");
    cancel_hint(6, 0);
    tb.u_lib.wait_cycles(COUNT_SETTLE);
    check(tb.u_dut.hold == '0 && tb.u_dut.prearm == '0, $sformatf(
          "cancel after the fire: holds 0x%02h pre-activations 0x%02h left",
          tb.u_dut.hold,
          tb.u_dut.prearm
          ));
    check_outcomes("hint_edge cancels");
    wait_settled(2, 300.0, ok);

    // Duplicate tag, too far, full table
    read_time(t0);
    push_hint(t0 + ticks(5000.0), 7, 60 * QUARTER_AMPS, 4, HPUSH_OK, HEV_CANCELLED, index);
    push_hint(t0 + ticks(6000.0), 7, 60 * QUARTER_AMPS, 4, HPUSH_TAG_LIVE, 0, index);
    push_hint(t0 + (time_t'(1) << 46) + time_t'(1 << 20), 8, 4, 4, HPUSH_TOO_FAR, 0, index);
    for (int k = 0; k < 15; k++)
      push_hint(t0 + ticks(5000.0 + 10.0 * k), 10 + k, 60 * QUARTER_AMPS, 4, HPUSH_OK,
                HEV_CANCELLED, index);
    hint_status(live, logged, sticky);
    check(live == 16, $sformatf("%0d live hints, expected 16", live));
    push_hint(t0 + ticks(7000.0), 30, 60 * QUARTER_AMPS, 4, HPUSH_FULL, 0, index);
    hint_status(live, logged, sticky);
    check(
        live == 16 && sticky == ((1 << (STICKY_FULL - 16)) | (1 << (STICKY_TAG_LIVE - 16)) |
                                   (1 << (STICKY_TOO_FAR - 16))),
        $sformatf("full table: live %0d sticky 0x%02h", live, sticky));

    // The tag is free again once its hint has left
    cancel_hint(7, 0);
    push_hint(t0 + ticks(6000.0), 7, 60 * QUARTER_AMPS, 4, HPUSH_OK, HEV_CANCELLED, index);
    for (int k = 0; k < 15; k++) cancel_hint(10 + k, 0);
    cancel_hint(7, 0);
    cancel_hint(7, 1);
    hint_status(live, logged, sticky);
    check(live == 0, $sformatf("%0d live hints after the cancels", live));
    check_outcomes("hint_edge table");
    tb.u_lib.wr(A_HINT_STATUS, 32'h1F << 16);
    hint_status(live, logged, sticky);
    check(sticky == 0, $sformatf("sticky flags 0x%02h after the clear", sticky));
    finish("hint_edge");
  endtask

  // ---------------------------------------------------------------------------
  // hint_log: prefetch off with live hints and a full log
  // ---------------------------------------------------------------------------
  task automatic hint_log();
    bit    ok;
    int    acted;
    int    fired;
    int    queued[2];
    int    index;
    int    fills;
    int    live;
    int    logged;
    int    sticky;
    int    reserve;
    int    popped;
    int    generated;
    data_t data;
    data_t drops;
    time_t t0;

    auto_defaults(25);
    auto_start(40.0, 2, ok);
    if (!ok) return;

    // Acted and still live, fired before T, and two queued
    push_ahead(-2.0, 1, 40.0, 400.0, HPUSH_OK, HEV_ACTED, acted);
    push_ahead(42.0, 2, 60.0, 20.0, HPUSH_OK, HEV_RELEASED, fired);
    push_ahead(2000.0, 3, 40.0, 10.0, HPUSH_OK, HEV_CANCELLED, queued[0]);
    push_ahead(2000.0, 4, 40.0, 10.0, HPUSH_OK, HEV_CANCELLED, queued[1]);
    wait (tb.u_dut.hold[2]);

    // Fill the log with expired pushes while a free entry is left on any reading
    read_time(t0);
    fills = 0;
    do begin
      push_hint(t0 - time_t'(3_600_000), 32 + fills, 4, 1, HPUSH_EXPIRED, HEV_EXPIRED, index);
      fills++;
      hint_status(live, logged, sticky);
    end while (logged + 4 < EVLOG_DEPTH && fills < 40);
    check(live == 4 && logged == 1 + fills && sticky == 0, $sformatf(
          "after the fill: live %0d logged %0d sticky 0x%02h, expected 4, %0d and 0",
          live,
          logged,
          sticky,
          1 + fills
          ));

    // A miss now tells whether the acted hint still holds an entry back
    tb.u_lib.wr(A_HINT_CANCEL, 32'd63);
    tb.u_lib.rd(A_HINT_DROPS, drops);
    hint_status(live, logged, sticky);
    reserve = (drops == 1) ? 4 : 3;
    if (reserve == 3) cancel_miss_expected++;
    $display(
        "figure: hint_log: %0d entries logged, %0d held back for 4 live hints of which 3 have no outcome",
        logged, EVLOG_DEPTH - logged);
    check((drops == 1 && logged == 1 + fills) || (drops == 0 && logged == 2 + fills), $sformatf(
          "CANCEL_MISS with %0d free entries: drops %0d logged %0d", 4 - reserve, drops, logged));

    // Full on every reading: a push is refused and a miss is dropped
    push_hint(t0 - time_t'(3_600_000), 62, 4, 1, HPUSH_NO_LOG, 0, index);
    hint_status(live, logged, sticky);
    check(sticky == (1 << (STICKY_NO_LOG - 16)), $sformatf("sticky flags 0x%02h", sticky));
    tb.u_lib.wr(A_HINT_CANCEL, 32'd63);
    tb.u_lib.rd(A_HINT_DROPS, drops);
    check(int'(drops) == reserve - 2, $sformatf("%0d drops after a miss on a full log", drops));
    check(tdiff(now(), hints[fired].ts) < 0, "the fill ran past T of the fired hint");

    // Prefetch off: every hint without an outcome gets one
    set_ctrl(1, 0);
    tb.u_lib.wait_cycles(40);
    hint_status(live, logged, sticky);
    tb.u_lib.rd(A_HINT_DROPS, drops);
    $display("figure: hint_log: after prefetch off %0d live, %0d logged, %0d dropped", live,
             logged, drops);
    check(live == 0 && logged == EVLOG_DEPTH, $sformatf(
          "after prefetch off: %0d live, %0d logged", live, logged));
    check(int'(drops) == 2, $sformatf("%0d drops, expected 2", drops));
    popped = events_popped;
    check_outcomes("hint_log");
    popped = events_popped - popped;
    generated = 1 + fills + 2 + 4;
    $display("figure: hint_log: %0d events generated, %0d popped, %0d dropped", generated, popped,
             drops);
    check(popped + int'(drops) == generated, $sformatf(
          "%0d popped and %0d dropped of %0d events", popped, drops, generated));
    check(hints[acted].extra == ((reserve == 4) ? HEV_RELEASED : 0), $sformatf(
          "acted hint: second event %0d", hints[acted].extra));

    // The log works again and the counter clears
    tb.u_lib.wr(A_HINT_DROPS, 32'h1);
    tb.u_lib.rd_check(A_HINT_DROPS, 32'h0, 32'hFFFF, "HINT_DROPS cleared");
    tb.u_lib.wr(A_HINT_STATUS, 32'h1F << 16);
    set_ctrl(1, 1);
    push_ahead(5.0, 5, 40.0, 10.0, HPUSH_OK, HEV_ACTED, index);
    tb.u_lib.wait_us(20.0);
    check_outcomes("hint_log after");
    finish("hint_log");
  endtask

  // ---------------------------------------------------------------------------
  // hint_late: a period change and a phase fault between the fire and T
  // ---------------------------------------------------------------------------
  task automatic hint_late();
    bit               ok;
    int               index;
    longint           lead      [NPH];
    longint           lead_max;
    time_t            fire_time;
    logic   [NPH-1:0] on_at_t;

    auto_defaults(25);
    dwell = 7200;

    // Fast-path settings inside the ranges of the Block Specification, section
    // 5.9, because a 10 mV entry with a one-update holdoff cycles at a steady load
    tb.u_lib.fp_entry = 20 * MV_E;
    tb.u_lib.fp_exit  = 5 * MV_E;
    tb.u_lib.fp_time  = 'h0020_0002;
    auto_start(40.0, 2, ok);
    if (!ok) return;

    // Every rank wakes once, so that each lead holds a measured latency
    push_ahead(0.0, 1, 200.0, 20.0, HPUSH_OK, HEV_ACTED_LATE, index);
    wait (tb.u_dut.rank_on_full == 8'hFF);
    wait_time(hint_end(index));
    wait_settled(2, 300.0, ok);
    read_leads(lead, lead_max);
    $display("figure: hint_late measured leads (ticks) %0d %0d %0d %0d %0d %0d %0d %0d", lead[0],
             lead[1], lead[2], lead[3], lead[4], lead[5], lead[6], lead[7]);
    for (int r = 0; r < NPH; r++)
      check(lead[r] >= 3600 + 3600 && lead[r] <= 3606 + 3600, $sformatf(
            "rank %0d lead %0d with a 10 us wake", r, lead[r]));

    // Control: undisturbed, the ranks are ON at T
    clear_edges();
    push_ahead(40.0, 2, 75.0, 20.0, HPUSH_OK, HEV_ACTED, index);
    wait_time(hints[index].ts);
    on_at_t = tb.u_dut.rank_on_full;
    check(on_at_t[3:0] == 4'hF, $sformatf("control: ranks ON at T 0x%02h", on_at_t));
    check_edge(hold_seen[2], hold_rise[2], hints[index].ts - time_t'(lead_max),
               "control: fire at T - L_max");
    wait_time(hint_end(index) + time_t'(100));
    check_outcomes("hint_late control");
    check_logged_at(index, hints[index].ts, "hint_late control");
    wait_settled(2, 300.0, ok);

    // Slower switching right after the fire stretches the ramp past T
    clear_edges();
    push_ahead(40.0, 3, 200.0, 30.0, HPUSH_OK, HEV_ACTED_LATE, index);
    wait (tb.u_dut.hold[7]);
    fire_time = now();
    tb.u_lib.wr(A_PERIOD, 32'd900);
    check_edge(hold_seen[7], hold_rise[7], hints[index].ts - time_t'(lead_max),
               "period change: fire at T - L_max");
    wait_time(hints[index].ts);
    on_at_t = tb.u_dut.rank_on_full;
    $display("figure: hint_late period change: fired %.1f us before T, ranks ON at T 0x%02h",
             real'(tdiff(hints[index].ts, fire_time)) / CYCLES_PER_US, on_at_t);
    check(on_at_t != 8'hFF, "period change: every rank ON at T, the case did not arise");
    wait_time(hints[index].ts + time_t'(100));
    check_outcomes("hint_late period change");
    check_logged_at(index, hints[index].ts, "hint_late period change");
    wait_time(hint_end(index));
    tb.u_lib.wr(A_PERIOD, 32'd360);
    wait_settled(2, 400.0, ok);

    // A phase fault after the ranks are ON re-ranks an OFF phase below N_h
    push_ahead(40.0, 4, 75.0, 20.0, HPUSH_OK, HEV_ACTED_LATE, index);
    wait (tb.u_dut.rank_on_full[3:0] == 4'hF);
    check(tdiff(now(), hints[index].ts) < 0, "fault case: ranks ON only after T");
    mrm_plant_set("stage_fault1", 1.0);
    wait_time(hints[index].ts);
    on_at_t = tb.u_dut.rank_on_full;
    $display("figure: hint_late fault: usable 0x%02h, ranks ON at T 0x%02h", tb.u_dut.usable,
             on_at_t);
    check(tb.u_dut.usable == 8'hFD && on_at_t[3] == 1'b0, $sformatf(
          "fault case: usable 0x%02h, ranks ON 0x%02h", tb.u_dut.usable, on_at_t));
    wait_time(hints[index].ts + time_t'(100));
    check_outcomes("hint_late fault");
    check_logged_at(index, hints[index].ts, "hint_late fault");
    mrm_plant_set("stage_fault1", 0.0);
    tb.u_lib.wait_cycles(20);
    tb.u_lib.rd_check(A_PHASE_CAUSE_BASE + 12'h4, 32'h2, 32'hFFFF_FFFF, "STAGE_FAULT on phase 1");
    tb.u_lib.wr(A_PHASE_CAUSE_BASE + 12'h4, 32'h2);
    wait_time(hint_end(index));
    wait_settled(2, 300.0, ok);
    finish("hint_late");
  endtask

  // ---------------------------------------------------------------------------
  // hint_wrap: hints across the 48-bit wrap of the time base
  // ---------------------------------------------------------------------------
  task automatic hint_wrap();
    bit     ok;
    int     after_wrap;
    int     before_wrap;
    int     past;
    int     index;
    longint lead        [NPH];
    longint lead_max;
    time_t  base;
    time_t  t0;

    auto_defaults(25);
    auto_start(40.0, 2, ok);
    if (!ok) return;
    read_leads(lead, lead_max);

    // 60 us before the wrap
    base = time_t'(0) - ticks(60.0);
    tb.u_lib.wr(A_TIME_LO, data_t'(base[31:0]));
    tb.u_lib.wr(A_TIME_HI, data_t'(base[47:32]));
    read_time(t0);
    check(tdiff(t0, base) >= 0 && tdiff(t0, base) < 200, $sformatf(
          "time 0x%012h after loading 0x%012h", t0, base));

    clear_edges();
    push_hint(t0 + ticks(90.0), 1, 75 * QUARTER_AMPS, units_for(20.0), HPUSH_OK, HEV_ACTED,
              after_wrap);
    push_hint(t0 + ticks(45.0), 2, 60 * QUARTER_AMPS, units_for(20.0), HPUSH_OK, HEV_ACTED,
              before_wrap);
    push_hint(t0 - time_t'(1000), 3, 40 * QUARTER_AMPS, units_for(200.0), HPUSH_OK, HEV_ACTED,
              past);
    push_hint(t0 + (time_t'(1) << 46) + time_t'(1 << 20), 4, 4, 4, HPUSH_TOO_FAR, 0, index);
    check(hints[after_wrap].ts < t0 && hints[before_wrap].ts > t0,
          "stimulus: T values do not straddle the wrap");

    // The hint before the wrap fires first, then the one after it, still
    // before the wrap
    wait_time(hints[after_wrap].ts + time_t'(100));
    check(now() < t0, "time base did not wrap");
    check_edge(hold_seen[2], hold_rise[2], hints[before_wrap].ts - time_t'(lead_max),
               "fire of the hint before the wrap");
    check_edge(hold_seen[3], hold_rise[3], hints[after_wrap].ts - time_t'(lead_max),
               "fire of the hint after the wrap");

    // After the wrap, a T just below 2^48 is in the past
    push_hint(time_t'(0) - time_t'(2000), 5, 40 * QUARTER_AMPS, 1, HPUSH_EXPIRED, HEV_EXPIRED,
              index);
    wait_time(hint_end(past) + time_t'(100));
    check_outcomes("hint_wrap");
    check_logged_at_push(past, "hint_wrap past");
    check_logged_at(before_wrap, hints[before_wrap].ts, "hint_wrap before the wrap");
    check_logged_at(after_wrap, hints[after_wrap].ts, "hint_wrap after the wrap");
    check_logged_at_push(index, "hint_wrap expired");
    check(tdiff(hints[after_wrap].first_time, hints[before_wrap].first_time) > 0,
          "the hint after the wrap acted first");
    wait_settled(2, 300.0, ok);
    finish("hint_wrap");
  endtask

  // ---------------------------------------------------------------------------
  // hint_rampout: a step, a hint and a re-add around the ramp-out
  // ---------------------------------------------------------------------------
  // State changes of phase 2, with the weight just before and just after each
  int state_trace[$];
  int weight_before[$];
  int weight_after[$];
  bit trace_on = 0;
  logic [2:0] trace_state_r;
  logic [WEIGHT_W-1:0] trace_weight_r;

  always @(posedge i_clk) begin
    if (trace_on && tb.u_dut.phase_state[2] != trace_state_r) begin
      state_trace.push_back(int'(tb.u_dut.phase_state[2]));
      weight_before.push_back(int'(trace_weight_r));
      weight_after.push_back(int'(tb.u_dut.weight[2]));
    end
    trace_state_r  = tb.u_dut.phase_state[2];
    trace_weight_r = tb.u_dut.weight[2];
  end

  function automatic void trace_start();
    state_trace.delete();
    weight_before.delete();
    weight_after.delete();
    trace_on = 1;
  endfunction

  // Turned back from RAMP_OUT at its present weight, without leaving the set
  task automatic check_turn_back(input string what);
    string text;
    while (state_trace.size() > 0 && state_trace[0] == PH_RAMP_OUT) begin
      void'(state_trace.pop_front());
      void'(weight_before.pop_front());
      void'(weight_after.pop_front());
    end
    text = "";
    foreach (state_trace[k])
      text = {
        text,
        $sformatf(" %0d (weight %0d to %0d)", state_trace[k], weight_before[k], weight_after[k])
      };
    $display("figure: hint_rampout %s: phase 2 states from RAMP_OUT%s", what, text);
    check(
        state_trace.size() >= 1 && state_trace[0] == PH_RAMP_IN && weight_before[0] > 0 &&
          weight_after[0] == weight_before[0],
        $sformatf("%s: phase 2 did not turn back at its weight:%s", what, text));
    foreach (state_trace[k])
      check(state_trace[k] == PH_RAMP_IN || state_trace[k] == PH_ON, $sformatf(
            "%s: phase 2 went to state %0d", what, state_trace[k]));
  endtask

  task automatic hint_rampout();
    bit     ok;
    int     index;
    int     state;
    int     weight;
    int     wake;
    longint lead            [NPH];
    longint lead_max;
    longint leave_cycle;
    longint fall_cycle;
    longint ready_low_cycle;
    longint rise_cycle;
    time_t  t0;

    auto_defaults(25);
    dwell = 7200;
    auto_start(60.0, 3, ok);
    if (!ok) return;
    read_leads(lead, lead_max);

    // A load step during the ramp-out turns the phase back
    tb.u_lib.set_load(30.0, 5.0, 0);
    wait_state(2, PH_RAMP_OUT, 300.0, ok);
    trace_start();
    @(posedge i_clk iff int'(tb.u_dut.weight[2]) <= 7);
    tb.u_lib.set_load(60.0, 1000.0, 0);
    wait_state(2, PH_ON, 60.0, ok);
    trace_on = 0;
    check_turn_back("load step");

    // A hint during the ramp-out turns it back and is met at T
    tb.u_lib.wait_us(30.0);
    tb.u_lib.set_load(30.0, 5.0, 0);
    wait_state(2, PH_RAMP_OUT, 300.0, ok);
    trace_start();
    push_ahead(real'(lead[2] + 2 * 360) / CYCLES_PER_US, 1, 60.0, 20.0, HPUSH_OK, HEV_ACTED, index);
    wait_state(2, PH_ON, 60.0, ok);
    trace_on = 0;
    check_turn_back("hint");
    wait_time(hint_end(index) + time_t'(100));
    check_outcomes("hint_rampout hint");
    check_logged_at(index, hints[index].ts, "hint_rampout hint");

    // A re-add right after the enable falls. The wake is made slower and the
    // ready fall later than OFF_MIN, so that a stale ready would show as a
    // short latency.
    mrm_plant_set("wake_us2", 13.0);
    mrm_plant_set("ready_fall_us", 15.0);
    read_time(t0);
    tb.u_lib.wr(A_HINT_TS_LO, data_t'(t0[31:0]));
    tb.u_lib.wr(A_HINT_TS_HI, data_t'(t0[47:32]));
    wait_state(2, PH_RAMP_OUT, 300.0, ok);
    @(posedge i_clk iff !tb.u_dut.switching[2]);
    leave_cycle = tb.u_lib.cycle_r;
    @(posedge i_clk iff !tb.o_phase_en[2]);
    fall_cycle = tb.u_lib.cycle_r;
    $display(
        "figure: hint_rampout enable fell %0d ticks after phase 2 left the switching set (P + 1 = %0d)",
        fall_cycle - leave_cycle, int'(tb.u_dut.cfg.period) + 1);
    check(
        fall_cycle - leave_cycle >= int'(tb.u_dut.cfg.period) + 1 &&
          fall_cycle - leave_cycle <= int'(tb.u_dut.cfg.period) + 3,
        $sformatf(
        "enable fell %0d ticks after the phase left the switching set", fall_cycle - leave_cycle));
    tb.u_axi.zero_delay = 1;
    hints.push_back('{tag: 2, ts: t0, load: 60 * QUARTER_AMPS, duration: units_for(60.0),
                    need: 3, push_cycle: tb.u_lib.cycle_r, push_time: now(),
                    outcome_exp: HEV_ACTED_LATE, first: 0, first_time: '0, extra: 0, events: 0
                    });
    index = hints.size() - 1;
    tb.u_lib.wr(A_HINT_CMD, data_t'((units_for(60.0) << 16) | ((60 * QUARTER_AMPS) << 6) | 2));
    tb.u_axi.zero_delay = 0;
    tb.u_lib.wait_cycles(COUNT_SETTLE);
    check(tb.u_dut.prearm[2], "rank 2 not pre-activated by the re-add");
    @(posedge i_clk iff !tb.u_dut.ready_sync[2]);
    ready_low_cycle = tb.u_lib.cycle_r;
    @(posedge i_clk iff tb.o_phase_en[2]);
    rise_cycle = tb.u_lib.cycle_r;
    $display(
        "figure: hint_rampout re-add: enable low %0d ticks (OFF_MIN %0d), ready seen low %0d ticks after the fall",
        rise_cycle - fall_cycle, off_min, ready_low_cycle - fall_cycle);
    check(rise_cycle - fall_cycle >= off_min && rise_cycle > ready_low_cycle, $sformatf(
          "enable back %0d ticks after it fell, ready low after %0d",
          rise_cycle - fall_cycle,
          ready_low_cycle - fall_cycle
          ));
    wait_state(2, PH_ON, 60.0, ok);
    read_phase_status(2, state, weight, wake);
    $display("figure: hint_rampout wake latency read back %0d ticks for a 13 us wake (%0d)", wake,
             int'(13.0 * CYCLES_PER_US));
    check(wake >= 4680 && wake <= 4686, $sformatf("wake latency %0d, expected 4680 to 4686", wake));
    check(state == PH_ON && weight == 8, $sformatf(
          "PHASE_STATUS[2] state %0d weight %0d", state, weight));
    wait_time(hint_end(index) + time_t'(100));
    check_outcomes("hint_rampout re-add");
    check_logged_at_push(index, "hint_rampout re-add");
    mrm_plant_set("wake_us2", 10.0);
    mrm_plant_set("ready_fall_us", 0.5);
    report_monitors("hint_rampout");
    finish("hint_rampout");
  endtask

  // ---------------------------------------------------------------------------
  // shed_fast: no shed while the fast path is active or was in the last DWELL
  // ---------------------------------------------------------------------------
  task automatic shed_fast();
    bit     ok;
    int     kicks;
    int     kick_total;
    int     holds_before;
    longint shed_cycle;
    longint last_fast;
    longint kick_end;

    auto_defaults(25);
    dwell = 7200;
    tb.u_lib.fp_entry = 10 * MV_E;
    tb.u_lib.fp_exit = 8 * MV_E;
    tb.u_lib.fp_time = tb.u_loop.arg_int("FP_TIME", 'h0010_0001);
    auto_start(60.0, 3, ok);
    if (!ok) return;

    // The load drops to 5 A, so that the estimate soon falls below every
    // threshold, while the reference of the error ADC is kicked up by 15 mV
    // every 12 us, which trips the fast path each time
    tb.u_lib.set_load(5.0, 1000.0, 0);
    tb.u_lib.wait_us(5.0);
    holds_before = fast_holds;
    kick_total = tb.u_loop.arg_int("KICKS", 8);
    kicks = 0;
    while (kicks < kick_total) begin
      mrm_plant_set("vref", VREF_V + 0.015);
      tb.u_lib.wait_us(0.2);
      mrm_plant_set("vref", VREF_V);
      tb.u_lib.wait_us(11.8);
      check(int'(tb.u_dut.n_target) == 3, $sformatf(
            "count %0d during the fast-path kicks", tb.u_dut.n_target));
      kicks++;
    end
    kick_end = tb.u_lib.cycle_r;
    while (int'(tb.u_dut.n_target) >= 3 && tb.u_lib.cycle_r <= kick_end + 8 * dwell)
      @(posedge i_clk);
    shed_cycle = tb.u_lib.cycle_r;
    last_fast  = fast_cycle;
    $display(
        "figure: shed_fast: %0d kicks, %0d fast-path rises, %0d decisions held by the fast path, shed %0d ticks after the kicks and %0d after the last fast-path cycle (DWELL %0d)",
        kicks, tb.u_dut.u_checker.fast_rises, fast_holds - holds_before, shed_cycle - kick_end,
        shed_cycle - last_fast, dwell);
    check(fast_holds > holds_before, "no shed decision was held by the fast path");
    check(int'(tb.u_dut.n_target) == 2, "no shed after the fast path stopped");
    check(shed_cycle - last_fast > dwell && shed_cycle - last_fast <= dwell + 360 + 32, $sformatf(
          "shed %0d ticks after the fast path", shed_cycle - last_fast));
    check(tb.u_dut.u_checker.fast_rises >= kicks, $sformatf(
          "%0d fast-path rises for %0d kicks", tb.u_dut.u_checker.fast_rises, kicks));
    tb.u_lib.wait_us(20.0);
    report_monitors("shed_fast");
    finish("shed_fast");
  endtask

  // ---------------------------------------------------------------------------
  // auto_count: adds at once, sheds after the dwell with hysteresis, banks
  // ---------------------------------------------------------------------------
  task automatic auto_count();
    bit    ok;
    data_t status;

    // Thresholds 12 A apart, so that a step crosses several in one update
    auto_defaults(12);
    dwell = 7200;
    auto_start(18.0, 2, ok);
    if (!ok) return;

    // Several phases at once
    tb.u_lib.set_load(100.0, 1000.0, 0);
    tb.u_loop.wait_switching(8, 100.0, ok);
    $display("figure: auto_count: 18 A to 100 A at 1 A/ns added up to %0d phases in one step",
             max_add_jump);
    check(max_add_jump >= 3, $sformatf(
          "largest add %0d phases, expected several at once", max_add_jump));
    tb.u_lib.wait_us(20.0);

    // Down to 46 A: sheds to 5, where the hysteresis holds above ADD_TH[4]
    tb.u_lib.set_load(46.0, 5.0, 1);
    tb.u_lib.wait_us(200.0);
    tb.u_lib.rd(A_STATUS, status);
    check(int'(status[15:12]) == 5 && int'(status[11:8]) == 5, $sformatf(
          "STATUS 0x%08h at 46 A, expected 5 phases held by the hysteresis", status));
    check(hyst_holds > 0, "no decision was held by the hysteresis");

    // Down to 15 A with a longer dwell, which then sets the pace of the sheds
    dwell = 18000;
    tb.u_lib.wr(A_DWELL, data_t'(dwell));
    tb.u_lib.set_load(15.0, 5.0, 1);
    tb.u_loop.wait_switching(2, 250.0, ok);
    check(dwell_holds > 0, "no decision was held by the dwell");
    tb.u_lib.wait_us(20.0);

    // A step to 65 A adds several at once
    tb.u_lib.set_load(65.0, 1000.0, 0);
    tb.u_loop.wait_switching(6, 100.0, ok);
    tb.u_lib.wait_us(20.0);
    report_monitors("auto_count");
    check(shed_steps == 6, $sformatf("%0d sheds, expected 8 to 5 and 5 to 2", shed_steps));
    check(count_errors == 0, $sformatf("%0d count decisions differ from the rules", count_errors));
    finish("auto_count");
  endtask

endmodule
