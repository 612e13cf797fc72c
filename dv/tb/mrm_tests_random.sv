// =============================================================================
// mrm_tests_random.sv : random run-time mode changes against the plant
// =============================================================================

module mrm_tests_random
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
  localparam real AMPS_PER_PHASE = 25.0;
  localparam real RAIL_UP_US = 600.0;
  localparam real RUN_US = 2400.0;

  // Load line of 0.1 to 0.25 mOhm, so that the droop at the largest load stays
  // well inside the UV threshold, which compares the raw error sample
  localparam int RLL_MIN = 102;
  localparam int RLL_MAX = 256;

  // Hint timing slack, in ticks
  localparam int LOG_SLACK = 8;
  localparam int RANK_WINDOW = 8;
  localparam int LIVE_MAX = 12;
  localparam int LOG_POP_AT = 8;

  localparam int STICKY_MASK = 32'h001F_0000;

  // A hint within this many ticks of T + D may or may not have retired
  localparam int RETIRE_MARGIN = 400;

  // ---------------------------------------------------------------------------
  // Present settings
  // ---------------------------------------------------------------------------
  int  n_cfg;
  int  n_min;
  int  period;
  bit  auto_on;
  bit  skip_on;
  bit  ll_on;
  bit  prefetch_on;
  int  rll;
  int  add_step;
  int  hyst;
  int  dwell;
  int  design_count   [NBANK];
  int  bank_map;
  real load;
  int  faulted        [  NPH];
  int  fault_kind     [  NPH];

  int  actions = 0;
  int  rail_trips = 0;

  // Plant parameter of a phase fault. An if keeps Verilator from padding the
  // shorter of two string literals in a conditional.
  function automatic string fault_param(input bit ready_loss, input int phase);
    if (ready_loss) return $sformatf("ready_drop%0d", phase);
    return $sformatf("stage_fault%0d", phase);
  endfunction

  function automatic longint now();
    return tb.u_lib.cycle_r;
  endfunction

  function automatic time_t tnow();
    return tb.u_dut.time_now;
  endfunction

  function automatic longint tdiff(input time_t a, input time_t b);
    time_t d;
    d = a - b;
    return longint'($signed(d));
  endfunction

  function automatic int faults_active();
    int count;
    count = 0;
    for (int p = 0; p < NPH; p++) if (faulted[p] != 0) count++;
    return count;
  endfunction

  // Load the phases that will switch can carry
  function automatic real load_cap(input int count, input int faults);
    int usable;
    usable = NPH - faults;
    if (count > usable) count = usable;
    if (count < 1) count = 1;
    return AMPS_PER_PHASE * real'(count);
  endfunction

  function automatic data_t ctrl_word();
    return data_t'({1'b0, prefetch_on, ll_on, skip_on, auto_on, 1'b1});
  endfunction

  // ---------------------------------------------------------------------------
  // Bank map: each count takes the bank designed nearest to it
  // ---------------------------------------------------------------------------
  // Bank b is designed for a count of 2b + 1 or 2b + 2, and a count takes a
  // random bank designed within two phases of it, or the nearest one
  function automatic int distance(input int bank, input int count);
    return (design_count[bank] > count) ? design_count[bank] - count : count - design_count[bank];
  endfunction

  function automatic int nearest_map();
    int map;
    int best;
    int near [$];
    map = 0;
    for (int n = 1; n <= NPH; n++) begin
      best = 0;
      near.delete();
      for (int b = 0; b < NBANK; b++) begin
        if (distance(b, n) < distance(best, n)) best = b;
        if (distance(b, n) <= 2) near.push_back(b);
      end
      if (near.size() > 0) best = near[random_below(near.size())];
      map |= best << (2 * (n - 1));
    end
    return map;
  endfunction

  function automatic int segment_count(input int bank);
    return 2 * bank + 1 + int'(random_below(2));
  endfunction

  task automatic write_bank_map();
    bank_map = nearest_map();
    tb.u_lib.wr(A_BANK_MAP, data_t'(bank_map));
  endtask

  task automatic commit_design(input int bank, input int count);
    design_count[bank] = count;
    tb.u_lib.load_design(bank, count, period, tb.u_lib.vin);
  endtask

  // ---------------------------------------------------------------------------
  // Automatic count settings
  // ---------------------------------------------------------------------------
  task automatic write_count_regs();
    for (int n = 2; n <= 8; n++) tb.u_hint.add_th[n] = (n - 1) * add_step;
    tb.u_hint.hyst  = hyst;
    tb.u_hint.dwell = dwell;
    tb.u_hint.write_add_th();
    tb.u_lib.wr(A_HYST, data_t'(hyst));
    tb.u_lib.wr(A_DWELL, data_t'(dwell));
  endtask

  // ---------------------------------------------------------------------------
  // Hint scoreboard
  // ---------------------------------------------------------------------------
  typedef struct {
    int     tag;
    time_t  ts;
    int     duration;
    int     need;
    longint push_cycle;
    time_t  push_time;
    time_t  push_done;
    int     result;
    time_t  stop_time;
    bit     stopped;
    int     first;
    time_t  first_time;
    int     events;
  } hint_rec_t;

  hint_rec_t hints[$];
  int cancel_miss_expected = 0;
  int cancel_miss_seen = 0;
  int released_extra = 0;
  int outcomes_at_t = 0;
  int outcomes_early = 0;
  int outcome_count[8];
  int pushes = 0;
  int cancels_past = 0;
  int cancels_lead = 0;
  int cancels_ahead = 0;
  time_t last_at_t_ts;
  bit last_at_t_valid = 0;

  // Stamp of each logged entry with the cycle, the time base and the ranks ON
  // over the last RANK_WINDOW cycles
  longint log_cycle_q[$];
  time_t log_time_q[$];
  logic [NPH-1:0] log_all_on_q[$];
  logic [NPH-1:0] log_any_off_q[$];
  int log_count_r = 0;
  bit log_pop_r = 0;
  logic [NPH-1:0] on_hist[RANK_WINDOW];

  always @(posedge i_clk) begin
    int delta;
    logic [NPH-1:0] all_on;
    logic [NPH-1:0] any_off;
    for (int k = RANK_WINDOW - 1; k > 0; k--) on_hist[k] = on_hist[k-1];
    on_hist[0] = tb.u_dut.rank_on_full;
    if (tb.u_dut.rst_n !== 1'b1) begin
      log_cycle_q.delete();
      log_time_q.delete();
      log_all_on_q.delete();
      log_any_off_q.delete();
      log_count_r = 0;
      log_pop_r   = 0;
    end else begin
      delta   = int'(tb.u_dut.hint_log_count) - log_count_r + (log_pop_r ? 1 : 0);
      all_on  = '0;
      any_off = '0;
      for (int k = 0; k < RANK_WINDOW; k++) begin
        all_on |= on_hist[k];
        any_off |= ~on_hist[k];
      end
      for (int k = 0; k < delta; k++) begin
        log_cycle_q.push_back(now());
        log_time_q.push_back(tnow());
        log_all_on_q.push_back(all_on);
        log_any_off_q.push_back(any_off);
      end
      log_count_r = int'(tb.u_dut.hint_log_count);
      log_pop_r   = tb.u_dut.hint_pop;
    end
  end

  function automatic int hint_need(input int load_quarters);
    int count;
    count = 1;
    for (int n = 2; n <= n_cfg; n++) if ((n - 1) * add_step <= 16 * load_quarters) count++;
    return count;
  endfunction

  function automatic bit tag_busy(input int tag);
    foreach (hints[k])
    if (hints[k].tag == tag && hints[k].result == HPUSH_OK && !(hints[k].stopped || tdiff(
            tnow(), hints[k].ts + time_t'(256 * hints[k].duration)
        ) > RETIRE_MARGIN))
      return 1;
    return 0;
  endfunction

  function automatic int live_count();
    int count;
    count = 0;
    foreach (hints[k])
    if (hints[k].result == HPUSH_OK && !hints[k].stopped && tdiff(
            tnow(), hints[k].ts + time_t'(256 * hints[k].duration)
        ) <= RETIRE_MARGIN)
      count++;
    return count;
  endfunction

  function automatic int find_hint(input int tag, input longint cycle);
    for (int k = hints.size() - 1; k >= 0; k--)
    if (hints[k].tag == tag && hints[k].push_cycle <= cycle &&
        (hints[k].result == HPUSH_OK || hints[k].result == HPUSH_EXPIRED))
      return k;
    return -1;
  endfunction

  // Every popped event is filed under the hint it belongs to and judged
  task automatic pop_events();
    data_t data;
    longint cycle;
    time_t stamp;
    logic [NPH-1:0] all_on;
    logic [NPH-1:0] any_off;
    logic [NPH-1:0] need_mask;
    int outcome;
    int k;
    forever begin
      tb.u_lib.rd(A_HINT_EVENT, data);
      if (!data[31]) break;
      outcome = int'(data[10:8]);
      if (outcome < 8) outcome_count[outcome]++;
      if (log_cycle_q.size() == 0) begin
        check(0, $sformatf("event 0x%08h popped with no logged entry seen", data));
        continue;
      end
      cycle   = log_cycle_q.pop_front();
      stamp   = log_time_q.pop_front();
      all_on  = log_all_on_q.pop_front();
      any_off = log_any_off_q.pop_front();
      if (outcome == HEV_CANCEL_MISS) begin
        cancel_miss_seen++;
        continue;
      end
      k = find_hint(int'(data[5:0]), cycle);
      if (k < 0) begin
        check(0, $sformatf("event 0x%08h for a tag with no hint pushed", data));
        continue;
      end
      hints[k].events++;
      need_mask = NPH'((1 << hints[k].need) - 1);
      if (hints[k].first != 0) begin
        check(
            outcome == HEV_RELEASED && hints[k].events == 2 &&
              (hints[k].first == HEV_ACTED || hints[k].first == HEV_ACTED_LATE) &&
              hints[k].stopped,
            $sformatf(
            "tag %0d (T 0x%012h): event %0d after outcome %0d",
            hints[k].tag,
            hints[k].ts,
            outcome,
            hints[k].first
            ));
        released_extra++;
        continue;
      end
      hints[k].first      = outcome;
      hints[k].first_time = stamp;
      case (outcome)
        HEV_EXPIRED: begin
          check(hints[k].result == HPUSH_EXPIRED, $sformatf(
                "tag %0d: EXPIRED logged for a push with result %0d", hints[k].tag, hints[k].result
                ));
        end
        HEV_CANCELLED, HEV_RELEASED: begin
          check(hints[k].stopped && tdiff(stamp, hints[k].stop_time) >= 0, $sformatf(
                "tag %0d (T 0x%012h): outcome %0d at 0x%012h with no cancel before it",
                hints[k].tag,
                hints[k].ts,
                outcome,
                stamp
                ));
          // A hint still far from T is QUEUED and one past T has fired
          if (hints[k].stopped && tdiff(hints[k].ts, hints[k].stop_time) > 40_000)
            check(outcome == HEV_CANCELLED, $sformatf(
                  "tag %0d: RELEASED for a cancel %0d ticks before T",
                  hints[k].tag,
                  tdiff(
                      hints[k].ts, hints[k].stop_time
                  )
                  ));
          if (hints[k].stopped && tdiff(hints[k].ts, hints[k].stop_time) < -LOG_SLACK)
            check(outcome == HEV_RELEASED, $sformatf(
                  "tag %0d: CANCELLED for a cancel %0d ticks after T",
                  hints[k].tag,
                  -tdiff(
                      hints[k].ts, hints[k].stop_time
                  )
                  ));
        end
        HEV_ACTED, HEV_ACTED_LATE: begin
          check(hints[k].result == HPUSH_OK, $sformatf(
                "tag %0d: outcome %0d for a push with result %0d",
                hints[k].tag,
                outcome,
                hints[k].result
                ));
          check(!hints[k].stopped || tdiff(hints[k].stop_time, stamp) >= -LOG_SLACK, $sformatf(
                "tag %0d: outcome %0d logged after its cancel", hints[k].tag, outcome));
          if (tdiff(hints[k].push_done, hints[k].ts) >= 0) begin
            // Pushed after T, or with T inside the HINT_CMD write, so judged at once
            check(tdiff(stamp, hints[k].push_time) >= 0 && tdiff(stamp, hints[k].push_time) <= 2000,
                  $sformatf(
                  "tag %0d pushed %0d ticks after T: outcome %0d %0d ticks after the push",
                  hints[k].tag,
                  tdiff(
                      hints[k].push_time, hints[k].ts
                  ),
                  outcome,
                  tdiff(
                      stamp, hints[k].push_time
                  )
                  ));

            // Stored before T or just after it, so the outcome follows the write response
            if (tdiff(hints[k].push_time, hints[k].ts) < 0)
              check(tdiff(stamp, hints[k].push_done) <= LOG_SLACK, $sformatf(
                    "tag %0d with T inside the push: outcome %0d %0d ticks after the write response",
                    hints[k].tag,
                    outcome,
                    tdiff(
                        stamp, hints[k].push_done
                    )
                    ));
            if (outcome == HEV_ACTED)
              check((all_on & need_mask) == need_mask, $sformatf(
                    "tag %0d: ACTED with ranks ON 0x%02h, needs %0d",
                    hints[k].tag,
                    all_on,
                    hints[k].need
                    ));
          end else if (tdiff(stamp, hints[k].ts) >= 0) begin
            // Logged at T, in timestamp order with the others logged at T
            outcomes_at_t++;
            check(tdiff(stamp, hints[k].ts) <= LOG_SLACK, $sformatf(
                  "tag %0d: outcome %0d logged %0d ticks after T",
                  hints[k].tag,
                  outcome,
                  tdiff(
                      stamp, hints[k].ts
                  )
                  ));
            check(!last_at_t_valid || tdiff(hints[k].ts, last_at_t_ts) >= 0, $sformatf(
                  "tag %0d: T 0x%012h logged after a hint with T 0x%012h",
                  hints[k].tag,
                  hints[k].ts,
                  last_at_t_ts
                  ));
            last_at_t_ts    = hints[k].ts;
            last_at_t_valid = 1;
            if (outcome == HEV_ACTED)
              check((all_on & need_mask) == need_mask, $sformatf(
                    "tag %0d: ACTED with ranks ON 0x%02h, needs %0d",
                    hints[k].tag,
                    all_on,
                    hints[k].need
                    ));
            else
              check(
                  (any_off & need_mask) != '0, $sformatf(
                  "tag %0d: ACTED_LATE at T with ranks 0 to %0d ON", hints[k].tag, hints[k].need - 1
                  ));
          end else begin
            // Late at its fire, which comes after the push and before T
            outcomes_early++;
            check(
                outcome == HEV_ACTED_LATE, $sformatf(
                "tag %0d: ACTED logged %0d ticks before T", hints[k].tag, tdiff(hints[k].ts, stamp)
                ));
            check(tdiff(stamp, hints[k].push_time) >= 0 && tdiff(hints[k].ts, stamp) <= 40_000,
                  $sformatf(
                  "tag %0d: ACTED_LATE logged %0d ticks before T",
                  hints[k].tag,
                  tdiff(
                      hints[k].ts, stamp
                  )
                  ));
          end
        end
        default: check(0, $sformatf("tag %0d: unknown outcome %0d", hints[k].tag, outcome));
      endcase
    end
  endtask

  task automatic maybe_pop();
    if (int'(tb.u_dut.hint_log_count) >= LOG_POP_AT || random_below(4) == 0) pop_events();
  endtask

  // Push with the result the present state calls for
  task automatic push(input time_t ts, input int tag, input int quarters, input int duration);
    hint_rec_t rec;
    data_t data;
    int expected;
    logic [1:0] resp;
    maybe_pop();
    if (int'(tb.u_dut.hint_log_count) + live_count() >= 24) pop_events();
    expected = !prefetch_on ? HPUSH_PREFETCH_OFF :
        (tdiff(ts + time_t'(256 * duration), tnow()) < -2000) ? HPUSH_EXPIRED : HPUSH_OK;
    resp = (expected == HPUSH_OK || expected == HPUSH_EXPIRED) ? RESP_OKAY : RESP_SLVERR;
    tb.u_lib.wr(A_HINT_TS_LO, data_t'(ts[31:0]));
    tb.u_lib.wr(A_HINT_TS_HI, data_t'(ts[47:32]));
    rec.tag        = tag;
    rec.ts         = ts;
    rec.duration   = duration;
    rec.need       = hint_need(quarters);
    rec.push_cycle = now();
    rec.push_time  = tnow();
    rec.result     = expected;
    rec.stopped    = 0;
    rec.stop_time  = '0;
    rec.first      = 0;
    rec.first_time = '0;
    rec.events     = 0;
    tb.u_lib.wr_expect(A_HINT_CMD, data_t'((duration << 16) | (quarters << 6) | tag), 4'hF, resp);
    rec.push_done = tnow();
    tb.u_lib.rd(A_HINT_CMD, data);
    check(int'(data[2:0]) == expected, $sformatf(
          "push of tag %0d (T - now %0d, D %0d): result %0d, expected %0d",
          tag,
          tdiff(
              ts, rec.push_time
          ),
          duration,
          data[2:0],
          expected
          ));
    rec.result = int'(data[2:0]);
    hints.push_back(rec);
    pushes++;
    if (expected == HPUSH_PREFETCH_OFF) tb.u_lib.wr(A_HINT_STATUS, data_t'(STICKY_MASK));
  endtask

  task automatic random_hint();
    int tag;
    int quarters;
    int duration;
    int kind;
    longint ahead;
    for (int tries = 0; tries < 64; tries++) begin
      tag = int'(random_below(64));
      if (!tag_busy(tag)) break;
    end
    if (tag_busy(tag) || live_count() >= LIVE_MAX) return;
    quarters = int'(random_below(int'(load_cap(n_cfg, faults_active()) * 4.0)));
    duration = 8 + int'(random_below(300));
    kind = int'(random_below(8));
    case (kind)
      0: ahead = -longint'(256 * duration) - 3000 - longint'(random_below(20_000));
      1: ahead = -longint'(random_below(256 * duration - 3000 > 0 ? 256 * duration - 3000 : 1));
      2, 3: ahead = longint'(random_below(14_400));
      default: ahead = 14_400 + longint'(random_below(90_000));
    endcase
    note($sformatf(
         "hint tag %0d T - now %0d load %.2f A D %0d ticks",
         tag,
         ahead,
         real'(quarters) / 4.0,
         256 * duration
         ));
    push(tnow() + time_t'(ahead), tag, quarters, duration);
  endtask

  // Cancels a live hint, one past its T, one inside its lead, or a tag that is not live
  task automatic random_cancel();
    int pick;
    int live [$];
    foreach (hints[k])
      if (hints[k].result == HPUSH_OK && !hints[k].stopped && tdiff(
              tnow(), hints[k].ts + time_t'(256 * hints[k].duration)
          ) < -RETIRE_MARGIN)
        live.push_back(k);
    if (live.size() == 0 || random_below(5) == 0) begin
      for (int tries = 0; tries < 64; tries++) begin
        pick = int'(random_below(64));
        if (!tag_busy(pick)) break;
      end
      if (tag_busy(pick)) return;
      note($sformatf("cancel of tag %0d, not live", pick));
      tb.u_lib.wr(A_HINT_CANCEL, data_t'(pick));
      cancel_miss_expected++;
      return;
    end
    pick = live[random_below(live.size())];
    note($sformatf("cancel of tag %0d, T - now %0d", hints[pick].tag, tdiff(hints[pick].ts, tnow())
         ));
    if (tdiff(hints[pick].ts, tnow()) < 0) cancels_past++;
    else if (tdiff(hints[pick].ts, tnow()) < 14_400) cancels_lead++;
    else cancels_ahead++;
    hints[pick].stopped   = 1;
    hints[pick].stop_time = tnow();
    tb.u_lib.wr(A_HINT_CANCEL, data_t'(hints[pick].tag));
  endtask

  task automatic set_prefetch(input bit on);
    if (!on) begin
      foreach (hints[k])
      if (hints[k].result == HPUSH_OK && !hints[k].stopped && tdiff(
              tnow(), hints[k].ts + time_t'(256 * hints[k].duration)
          ) <= RETIRE_MARGIN) begin
        hints[k].stopped   = 1;
        hints[k].stop_time = tnow();
      end
    end
    prefetch_on = on;
    tb.u_lib.wr(A_CTRL, ctrl_word());
  endtask

  // ---------------------------------------------------------------------------
  // Load, faults and rail
  // ---------------------------------------------------------------------------
  // A rise is limited by the phases switching now, because the count follows
  // the estimate only after a wake and a ramp
  task automatic set_load(input real amps);
    real slew;
    real rise_max;
    rise_max = 20.0 * real'((tb.u_dut.n_switching > 0) ? tb.u_dut.n_switching : 1);
    if (amps > load + rise_max) amps = load + rise_max;
    slew = (amps > load) ? 1.0 + real'(random_below(25)) : 1.0 + real'(random_below(50));
    load = amps;
    note($sformatf("load to %.1f A at %.0f A/us", amps, slew));
    tb.u_lib.set_load(amps, slew, 0);
  endtask

  // The load stays within what the remaining phases carry before any cut
  task automatic fit_load(input int count, input int faults);
    if (load > load_cap(count, faults)) begin
      set_load(load_cap(count, faults) * random_real(0.3, 0.9));
      tb.u_lib.wait_us(load / 5.0 + 20.0);
    end
  endtask

  task automatic inject_fault();
    int p;
    bit ready_loss;
    data_t data;
    p = int'(random_below(NPH));
    if (faulted[p] != 0 || faults_active() >= 2) return;
    fit_load(n_cfg, faults_active() + 1);
    ready_loss = random_below(2) != 0;
    if (ready_loss && !tb.u_dut.switching[p]) ready_loss = 0;
    faulted[p]    = 1;
    fault_kind[p] = ready_loss ? 2 : 1;
    note($sformatf("phase %0d %s", p, ready_loss ? "loses ready while switching" : "stage fault"));
    mrm_plant_set(fault_param(ready_loss, p), 1.0);
    tb.u_lib.wait_us(2.0);
    tb.u_lib.rd(A_PHASE_CAUSE_BASE + addr_t'(4 * p), data);
    check(data[fault_kind[p]] == 1'b1, $sformatf(
          "phase %0d: PHASE_CAUSE 0x%02h after a %s",
          p,
          data,
          ready_loss ? "ready loss" : "stage fault"
          ));
  endtask

  task automatic release_fault();
    int p;
    int list[$];
    data_t data;
    for (int q = 0; q < NPH; q++) if (faulted[q] != 0) list.push_back(q);
    if (list.size() == 0) return;
    p = list[random_below(list.size())];
    note($sformatf("phase %0d fault released and cleared", p));
    mrm_plant_set(fault_param(fault_kind[p] == 2, p), 0.0);
    tb.u_lib.wait_us(1.0);
    tb.u_lib.wr(A_PHASE_CAUSE_BASE + addr_t'(4 * p), 32'h1F);
    tb.u_lib.rd(A_PHASE_CAUSE_BASE + addr_t'(4 * p), data);
    check(data == 0, $sformatf("phase %0d: PHASE_CAUSE 0x%02h after its clear", p, data));
    faulted[p] = 0;
  endtask

  // Causes of phases that were not faulted, and the rail
  task automatic check_causes();
    data_t data;
    bit ok;
    tb.u_lib.rd(A_RAIL_CAUSE, data);
    if (data != 0) begin
      rail_trips++;
      check(0, $sformatf(
            "RAIL_CAUSE 0x%0h, Vout %.4f V, load %.1f A", data, mrm_plant_get("vout"), load));
      tb.u_lib.dump_status();

      // The run goes on from a new start
      set_load(0.0);
      tb.u_lib.wait_us(200.0);
      tb.u_lib.wr(A_RAIL_CAUSE, 32'hF);
      tb.u_lib.wr(A_CTRL, ctrl_word());
      tb.u_lib.wait_loop_state(LOOP_CLOSED, RAIL_UP_US, ok);
      check(ok, "loop not CLOSED after a restart");
    end
    for (int p = 0; p < NPH; p++) begin
      if (faulted[p] != 0) continue;
      tb.u_lib.rd(A_PHASE_CAUSE_BASE + addr_t'(4 * p), data);
      check(data == 0, $sformatf("phase %0d: PHASE_CAUSE 0x%02h with no fault injected", p, data));
      if (data != 0) tb.u_lib.wr(A_PHASE_CAUSE_BASE + addr_t'(4 * p), 32'h1F);
    end
  endtask

  // Moment of every rail stop, for the case of a trip
  logic rail_run_r = 1'b0;

  always @(posedge i_clk) begin
    if (rail_run_r && !tb.u_dut.rail_run)
      note($sformatf(
           "rail stopped: Vout %.4f V, load %.1f A, duty %0d, I %0d, skip %0b, %0d phases switching",
           mrm_plant_get(
               "vout"
           ),
           mrm_plant_get(
               "iload"
           ),
           tb.u_dut.duty,
           $signed(
               tb.u_dut.comp_i
           ),
           tb.u_dut.cfg.skip_en,
           tb.u_dut.n_switching
           ));
    rail_run_r = tb.u_dut.rail_run;
  end

  // ---------------------------------------------------------------------------
  // Mode changes
  // ---------------------------------------------------------------------------
  task automatic set_phase_cfg();
    int count;
    count = 1 + int'(random_below(NPH));
    fit_load(count, faults_active());
    n_cfg = count;
    n_min = 1 + int'(random_below(n_cfg));
    if (random_below(2) != 0) n_min = 1;
    note($sformatf("N_CFG %0d N_MIN %0d", n_cfg, n_min));
    tb.u_lib.wr(A_PHASE_CFG, data_t'(16'hFF00 | (n_min << 4) | n_cfg));
  endtask

  task automatic set_mode(input bit auto_mode);
    auto_on = auto_mode;
    tb.u_hint.auto_check = 0;
    note($sformatf("%s mode", auto_on ? "automatic" : "fixed"));
    tb.u_lib.wr(A_CTRL, ctrl_word());
    tb.u_hint.auto_check = auto_on;
  endtask

  task automatic set_period();
    int banks[NBANK];
    period = 360 + int'(random_below(541));
    note($sformatf("PERIOD %0d (%.0f kHz)", period, 360.0e3 / real'(period)));
    tb.u_lib.period = period;
    tb.u_lib.wr(A_PERIOD, data_t'(period));

    // Every bank is designed again for the new period, in random order
    for (int b = 0; b < NBANK; b++) banks[b] = b;
    for (int b = NBANK - 1; b > 0; b--) begin
      int j;
      int t;
      j = int'(random_below(b + 1));
      t = banks[b];
      banks[b] = banks[j];
      banks[j] = t;
    end
    for (int b = 0; b < NBANK; b++) commit_design(banks[b], design_count[banks[b]]);
  endtask

  task automatic random_commit();
    int bank;
    bank = int'(random_below(NBANK));
    commit_design(bank, segment_count(bank));
    write_bank_map();
    note($sformatf("bank %0d committed, BANK_MAP 0x%04h", bank, bank_map));
  endtask

  task automatic random_bank_map();
    write_bank_map();
    note($sformatf("BANK_MAP 0x%04h", bank_map));
  endtask

  task automatic set_ll(input bit on);
    ll_on = on;
    if (on) begin
      rll = RLL_MIN + int'(random_below(RLL_MAX - RLL_MIN + 1));
      tb.u_lib.wr(A_RLL, data_t'(rll));
    end
    note($sformatf("load line %s, RLL %0d", on ? "on" : "off", rll));
    tb.u_lib.wr(A_CTRL, ctrl_word());
  endtask

  task automatic set_skip(input bit on);
    skip_on = on;
    note($sformatf("skip %s", on ? "on" : "off"));
    tb.u_lib.wr(A_CTRL, ctrl_word());
  endtask

  task automatic set_bus_timing();
    tb.u_axi.max_valid_delay = random_below(9);
    tb.u_axi.ready_percent   = 20 + random_below(81);
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  task automatic run();
    bit ok;
    int choice;
    longint end_cycle;
    data_t data;
    longint model_updates;

    tb.u_lib.set_defaults();
    tb.u_lib.vin = random_real(10.8, 13.2);
    period = 360 + int'(random_below(541));
    tb.u_lib.period = period;
    n_cfg = 1 + int'(random_below(NPH));
    n_min = 1;
    tb.u_lib.n_phase = n_cfg;
    auto_on = 0;
    skip_on = 0;
    ll_on = 0;
    prefetch_on = 1;
    rll = 205;
    tb.u_lib.rll = rll;
    add_step = int'(random_real(18.0, AMPS_PER_PHASE) * real'(AMP));
    hyst = int'(random_below(6 * AMP));
    dwell = 3600 + int'(random_below(32_400));
    load = 0.0;
    for (int p = 0; p < NPH; p++) begin
      faulted[p]    = 0;
      fault_kind[p] = 0;
    end
    for (int b = 0; b < NBANK; b++) begin
      design_count[b] = segment_count(b);
      tb.u_lib.design_count[b] = design_count[b];
    end
    bank_map = nearest_map();
    for (int n = 1; n <= NPH; n++) tb.u_lib.count_bank[n] = (bank_map >> (2 * (n - 1))) & 3;
    note($sformatf(
         "start: Vin %.2f V, PERIOD %0d, %0d phases, ADD_TH step %.1f A, DWELL %0d",
         tb.u_lib.vin,
         period,
         n_cfg,
         real'(add_step) / AMP,
         dwell
         ));

    tb.u_lib.configure();
    write_count_regs();
    tb.u_lib.rail_up(RAIL_UP_US, ok);
    if (!ok) return;
    tb.u_lib.wr(A_CTRL, ctrl_word());

    end_cycle = now() + longint'(RUN_US * CYCLES_PER_US);
    while (now() < end_cycle) begin
      set_bus_timing();
      choice = int'(random_below(16));
      actions++;
      case (choice)
        0: set_phase_cfg();
        1: set_mode(!auto_on);
        2: set_period();
        3: random_commit();
        4: random_bank_map();
        5: set_skip(!skip_on);
        6: set_ll(!ll_on);
        7: set_prefetch(!prefetch_on);
        8, 9: random_hint();
        10: random_cancel();
        11, 12: set_load(random_real(0.0, load_cap(n_cfg, faults_active())));
        13: inject_fault();
        14: release_fault();
        default: begin
          if (!prefetch_on) set_prefetch(1);
          random_hint();
          random_hint();
        end
      endcase
      tb.u_lib.wait_us(random_real(2.0, 40.0));
      check_causes();
      maybe_pop();
    end

    // Drain: faults cleared, every hint retired, the log emptied
    set_bus_timing();
    for (int p = 0; p < NPH; p++)
      if (faulted[p] != 0) begin
        mrm_plant_set(fault_param(fault_kind[p] == 2, p), 0.0);
        tb.u_lib.wait_us(1.0);
        tb.u_lib.wr(A_PHASE_CAUSE_BASE + addr_t'(4 * p), 32'h1F);
        faulted[p] = 0;
      end
    if (!prefetch_on) set_prefetch(1);
    for (int k = 0; k < 400 && live_count() > 0; k++) begin
      tb.u_lib.wait_us(5.0);
      maybe_pop();
    end
    tb.u_lib.wait_us(5.0);
    pop_events();
    tb.u_lib.rd(A_HINT_STATUS, data);
    check(data[4:0] == 0 && data[13:8] == 0, $sformatf(
          "HINT_STATUS 0x%08h after every hint retired", data));
    tb.u_lib.rd(A_HINT_DROPS, data);
    check(
        cancel_miss_seen <= cancel_miss_expected &&
          cancel_miss_seen + int'(data[15:0]) >= cancel_miss_expected,
        $sformatf(
        "%0d CANCEL_MISS events, %0d expected, HINT_DROPS %0d",
        cancel_miss_seen,
        cancel_miss_expected,
        data[15:0]
        ));
    foreach (hints[k]) begin
      if (hints[k].result != HPUSH_OK && hints[k].result != HPUSH_EXPIRED) continue;
      check(hints[k].first != 0, $sformatf(
            "tag %0d (T 0x%012h, pushed at 0x%012h) has no outcome",
            hints[k].tag,
            hints[k].ts,
            hints[k].push_time
            ));
    end
    check(log_cycle_q.size() == 0, $sformatf("%0d logged events never popped", log_cycle_q.size()));
    check_causes();

    // Summary
    model_updates = mrm_ref_comp_get("updates");
    $display(
        "random: %0d actions, %0d pushes, outcomes ACTED %0d ACTED_LATE %0d EXPIRED %0d CANCELLED %0d RELEASED %0d CANCEL_MISS %0d, %0d at T, %0d at fire",
        actions, pushes, outcome_count[HEV_ACTED], outcome_count[HEV_ACTED_LATE],
        outcome_count[HEV_EXPIRED], outcome_count[HEV_CANCELLED], outcome_count[HEV_RELEASED],
        outcome_count[HEV_CANCEL_MISS], outcomes_at_t, outcomes_early);
    $display(
        "random: %0d updates checked of %0d, %0d bank events, %0d commits, %0d on-counts, %0d pulses, %0d offsets, %0d rail trips",
        tb.u_dut.u_checker.updates_checked, model_updates, tb.u_dut.u_checker.bank_events,
        tb.u_dut.u_checker.commit_events, tb.u_dut.u_checker.u_dpwm_check.oncounts_checked,
        tb.u_dut.u_checker.u_dpwm_check.pulses_checked,
        tb.u_dut.u_checker.u_dpwm_check.offsets_checked, rail_trips);
    check(tb.u_dut.u_checker.updates_checked > 1000, "too few compensator updates checked");
    check(tb.u_dut.u_checker.u_dpwm_check.pulses_checked > 1000, "too few pulses checked");
    $display(
        "random: cancels of live hints past T %0d, inside the largest lead %0d, further ahead %0d",
        cancels_past, cancels_lead, cancels_ahead);
    check(pushes > 10, "too few hints pushed");
  endtask

endmodule
