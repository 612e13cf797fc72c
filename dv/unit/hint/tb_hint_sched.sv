// =============================================================================
// tb_hint_sched.sv : self-checking testbench of the hint scheduler
// =============================================================================

`timescale 1ns / 1ps

module tb_hint_sched;
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
  import hint_ref_pkg::*;

  // ---------------------------------------------------------------------------
  // Time grid
  // ---------------------------------------------------------------------------
  // Hint times sit on multiples of GRID and every lead is LEAD_PHASE modulo
  // GRID, so fires, outcomes at T, rank changes, lead changes and bus
  // commands fall in separate parts of each grid. A decision of the design
  // then never depends on its own latency, and the reference model, which has
  // none, must match it exactly.
  localparam int GRID = 512;
  localparam int LEAD_PHASE = 256;
  localparam int SLOT_A = 96;
  localparam int SLOT_B = 352;
  localparam int RETUNE = 384;
  localparam int CMD_SLOTS = 6;
  localparam int CMD_OFFSET[CMD_SLOTS] = '{128, 152, 176, 200, 432, 456};

  // Cycles the design may trail the model by
  localparam int LAG = 32;
  localparam int HIST = 64;
  localparam int PUSH_TIMEOUT = 40;
  localparam int RAMP_PERIODS = 8;
  localparam int TAGS = 32;

  localparam longint FAR = 64'sd1 <<< 46;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                        clk;
  logic                                        rst_n;
  cfg_t                                        cfg;
  time_t                                       time_now;
  logic                                        push;
  time_t                                       push_ts;
  hint_tag_t                                   push_tag;
  hint_load_t                                  push_load;
  hint_dur_t                                   push_dur;
  logic                                        push_done;
  hint_push_e                                  push_result;
  logic                                        cancel;
  hint_tag_t                                   cancel_tag;
  logic                                        pop;
  logic                                        event_valid;
  hint_event_t                                 event_head;
  logic        [ HINT_IDX_W:0]                 live_count;
  logic        [EVLOG_IDX_W:0]                 log_count;
  logic                                        empty;
  logic        [         15:0]                 drops;
  logic                                        drops_clr;
  logic        [      NPH-1:0][WAKE_LAT_W-1:0] rank_wake_lat;
  logic        [      NPH-1:0]                 rank_on_full;
  logic        [ PH_CNT_W-1:0]                 usable_count;
  logic        [      NPH-1:0]                 prearm;
  logic        [      NPH-1:0]                 hold;

  mrm_hint_sched dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_time         (time_now),
      .i_push         (push),
      .i_push_ts      (push_ts),
      .i_push_tag     (push_tag),
      .i_push_load    (push_load),
      .i_push_dur     (push_dur),
      .o_push_done    (push_done),
      .o_push_result  (push_result),
      .i_cancel       (cancel),
      .i_cancel_tag   (cancel_tag),
      .i_pop          (pop),
      .o_event_valid  (event_valid),
      .o_event        (event_head),
      .o_live_count   (live_count),
      .o_log_count    (log_count),
      .o_empty        (empty),
      .o_drops        (drops),
      .i_drops_clr    (drops_clr),
      .i_rank_wake_lat(rank_wake_lat),
      .i_rank_on_full (rank_on_full),
      .i_usable_count (usable_count),
      .o_prearm       (prearm),
      .o_hold         (hold)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  int     passed;
  int     failed;
  longint cycle = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("[cycle %0d, time 0x%012h] %s", cycle, time_now, what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Environment state
  // ---------------------------------------------------------------------------
  typedef enum int {
    RK_OFF,
    RK_WAKE,
    RK_RAMP,
    RK_ON
  } rank_state_e;

  hint_ref     model = new();
  bit          in_reset = 1'b1;
  bit          restart;
  int          period;
  int          margin;
  int          usable;
  int          base_need;
  int          wake_rep           [ NPH];
  int          wake_actual        [ NPH];
  rank_state_e rank_state         [ NPH];
  int          rank_count         [ NPH];
  int          rank_periods       [ NPH];
  int          remap_from;
  int          add_th             [ 2:8];

  rank_mask_t  hold_hist          [HIST];
  rank_mask_t  prearm_hist        [HIST];
  longint      reset_cycle;
  longint      last_cmd_cycle;

  // Commands for the next cycle
  bit          cmd_push;
  time_t       cmd_ts;
  hint_tag_t   cmd_tag;
  int          cmd_load;
  int          cmd_dur;
  bit          cmd_cancel;
  hint_tag_t   cmd_cancel_tag;
  bit          cmd_prefetch;
  bit          cmd_prefetch_value;
  bit          cmd_jump;
  time_t       cmd_jump_value;
  bit          cmd_drops_clr;
  bit          cmd_retune;
  int          cmd_period;
  int          cmd_margin;
  int          cmd_usable;
  int          cmd_bases          [ NPH];
  int          cmd_jitter         [ NPH];
  bit          cmd_pop;

  // Push in flight
  bit          push_waiting;
  bit          push_seen;
  hint_push_e  push_got;
  hint_push_e  push_expect;
  int          push_id;

  // Pops
  int          pop_rate;
  longint      pop_quiet_until;
  hint_event_t got_events         [   $];

  // Outcome accounting per accepted hint
  int          outcome_of         [int];
  bit          released_of        [int];
  hint_push_e  accepted_as        [int];

  // Statistics
  int          count_result       [   8];
  int          count_outcome      [   8];
  int          window_checks;
  int          count_jumps;
  int          count_flushes;
  int          count_remaps;
  int          count_retunes;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic int offset_of(time_t t);
    return int'(t[8:0]);
  endfunction

  function automatic time_t grid_of(time_t t);
    return {t[TIME_W-1:9], 9'd0};
  endfunction

  function automatic time_t next_time();
    return time_now + 1;
  endfunction

  function automatic longint lead_of(int r);
    return longint'(wake_rep[r]) + longint'((8 + margin) * period);
  endfunction

  function automatic longint lead_max();
    longint value;
    value = 0;
    for (int r = 0; r < usable; r++) begin
      if (lead_of(r) > value) begin
        value = lead_of(r);
      end
    end
    return value;
  endfunction

  function automatic int wake_residue(int p, int m);
    int value;
    value = (LEAD_PHASE - (8 + m) * p) % GRID;
    return (value < 0) ? value + GRID : value;
  endfunction

  function automatic int need_of(int load);
    return hint_need(load, int'(cfg.n_cfg), add_th);
  endfunction

  // ---------------------------------------------------------------------------
  // One clock cycle
  // ---------------------------------------------------------------------------
  // Outputs are read at the falling edge, after the design has taken the
  // previous cycle, and the inputs for the next rising edge are set then.
  // The test sequence sets the commands and waits for the cycle to be taken.
  event stepped;

  always @(negedge clk) begin
    cycle++;
    observe();
    drive();
    ->stepped;
  end

  task automatic step();
    @(stepped);
  endtask

  function automatic void observe();
    rank_mask_t dut_value;
    if (in_reset) begin
      return;
    end

    if (push_done) begin
      check(push_waiting && !push_seen, "push answer without a push in flight");
      push_seen = 1'b1;
      push_got  = push_result;
    end

    // Holds and pre-activations against the model over the last LAG cycles
    for (int kind = 0; kind < 2; kind++) begin
      dut_value = kind ? prearm : hold;
      for (int r = 0; r < NPH; r++) begin
        bit seen_low;
        bit seen_high;
        seen_low  = 1'b0;
        seen_high = 1'b0;
        for (int k = 1; k <= LAG + 1; k++) begin
          longint index;
          bit     value;
          index = cycle - k;
          if (index < reset_cycle) begin
            seen_low = 1'b1;
          end else begin
            value     = kind ? prearm_hist[index%HIST][r] : hold_hist[index%HIST][r];
            seen_low  = seen_low | !value;
            seen_high = seen_high | value;
          end
        end
        if (dut_value[r] ? !seen_high : !seen_low) begin
          check(1'b0, $sformatf(
                "%s[%0d] is %0b, the model had %0b throughout",
                kind ? "prearm" : "hold",
                r,
                dut_value[r],
                !dut_value[r]
                ));
        end
        window_checks++;
      end
    end

    if (event_valid != (log_count != 0)) begin
      check(1'b0, "event valid differs from the log count");
    end

    // Counts once the design has caught up with the model
    if (cycle - model.busy_cycle > LAG && cycle - last_cmd_cycle > LAG && !push_waiting) begin
      if (live_count != model.hints.size() || log_count != model.events.size()
          || empty != (model.hints.size() == 0) || drops != model.drops) begin
        check(1'b0, $sformatf(
              "live %0d log %0d empty %0b drops %0d, model %0d %0d %0d",
              live_count,
              log_count,
              empty,
              drops,
              model.hints.size(),
              model.events.size(),
              model.drops
              ));
      end
    end
  endfunction

  function automatic void account(int id, hint_outcome_e outcome);
    if (id < 0) begin
      return;
    end
    if (!outcome_of.exists(id)) begin
      outcome_of[id] = int'(outcome);
      check((outcome == HEV_EXPIRED) == (accepted_as[id] == HPUSH_EXPIRED), $sformatf(
            "hint %0d ended %s after a push result %s", id, outcome.name(), accepted_as[id].name()
            ));
    end else if (outcome == HEV_RELEASED && !released_of.exists(
            id
        ) && outcome_of[id] inside {HEV_ACTED, HEV_ACTED_LATE}) begin
      released_of[id] = 1'b1;
    end else begin
      check(1'b0, $sformatf("hint %0d got %s after %0d", id, outcome.name(), outcome_of[id]));
    end
  endfunction

  function automatic void do_pop();
    ref_event_t expect_event;
    pop = 1'b1;
    if (event_valid) begin
      if (model.events.size() == 0) begin
        check(1'b0, $sformatf(
              "event %s tag %0d that the model never logged",
              event_head.outcome.name(),
              event_head.tag
              ));
      end else begin
        expect_event = model.events[0];
        check(event_head.tag == expect_event.tag && event_head.outcome == expect_event.outcome,
              $sformatf(
              "popped %s tag %0d, expected %s tag %0d",
              event_head.outcome.name(),
              event_head.tag,
              expect_event.outcome.name(),
              expect_event.tag
              ));
        account(expect_event.id, expect_event.outcome);
        count_outcome[expect_event.outcome]++;
        model.pop();
      end
      got_events.push_back(event_head);
    end else if (model.events.size() != 0) begin
      check(cycle - model.events[0].cycle <= LAG, $sformatf(
            "event %s tag %0d logged at cycle %0d is missing",
            model.events[0].outcome.name(),
            model.events[0].tag,
            model.events[0].cycle
            ));
    end
  endfunction

  function automatic void drive();
    longint     lead              [REF_RANKS];
    rank_mask_t on;
    bit         cmd_prefetch_seen;

    if (in_reset && !restart) begin
      return;
    end
    if (restart) begin
      restart     = 1'b0;
      rst_n       = 1'b1;
      in_reset    = 1'b0;
      time_now    = '0;
      reset_cycle = cycle;
    end else if (cmd_jump) begin
      time_now       = cmd_jump_value;
      last_cmd_cycle = cycle;
    end else begin
      time_now = time_now + 1;
    end
    cmd_jump = 1'b0;

    // Pop first, as the design pops the old head before a new event lands
    pop = 1'b0;
    if (cmd_pop || (pop_rate > 0 && cycle >= pop_quiet_until && $urandom_range(
            99
        ) < pop_rate)) begin
      do_pop();
    end
    cmd_pop   = 1'b0;

    // Configuration
    drops_clr = cmd_drops_clr;
    if (cmd_drops_clr) begin
      model.drops    = 0;
      last_cmd_cycle = cycle;
    end
    cmd_drops_clr = 1'b0;

    if (cmd_retune) begin
      period = cmd_period;
      margin = cmd_margin;
      usable = cmd_usable;
      for (int r = 0; r < NPH; r++) begin
        wake_rep[r]    = GRID * cmd_bases[r] + wake_residue(period, margin);
        wake_actual[r] = wake_rep[r] + cmd_jitter[r];
      end
      cfg.period      = period_t'(period);
      cfg.hint_margin = 4'(margin);
      last_cmd_cycle  = cycle;
    end
    cmd_retune = 1'b0;

    for (int r = 0; r < NPH; r++) begin
      lead[r] = lead_of(r);
    end

    cmd_prefetch_seen = cmd_prefetch && !cmd_prefetch_value;
    if (cmd_prefetch) begin
      cfg.prefetch_en = cmd_prefetch_value;
      last_cmd_cycle  = cycle;
      if (!cmd_prefetch_value) begin
        model.flush(cycle);
      end
    end
    cmd_prefetch = 1'b0;

    // Bus commands
    push = cmd_push;
    cancel = cmd_cancel;
    if (cmd_push) begin
      push_ts = cmd_ts;
      push_tag = cmd_tag;
      push_load = hint_load_t'(cmd_load);
      push_dur = hint_dur_t'(cmd_dur);
      push_waiting = 1'b1;
      push_seen = 1'b0;
      push_expect = model.push(time_now, cmd_ts, cmd_tag, need_of(cmd_load), cmd_dur,
                               cfg.prefetch_en, cycle, push_id);
      if (push_id >= 0) begin
        accepted_as[push_id] = push_expect;
      end
      count_result[push_expect]++;
    end
    if (cmd_cancel) begin
      cancel_tag = cmd_cancel_tag;
      model.cancel(cmd_cancel_tag, cycle);
    end
    if ((cmd_push || cmd_cancel || cmd_prefetch_seen)
        && model.events.size() + model.hints.size() >= 24) begin
      pop_quiet_until = cycle + LAG;
    end
    cmd_push   = 1'b0;
    cmd_cancel = 1'b0;

    phase_model();
    on = rank_on_full;

    model.step(time_now, lead, lead_max(), on, cycle);
    hold_hist[cycle%HIST]   = model.hold(time_now);
    prearm_hist[cycle%HIST] = model.prearm(time_now, lead);
  endfunction

  // Ranks wake when wanted, ramp for RAMP_PERIODS periods and are then ON.
  // A change is shown to the design only at the two rank slots of a grid.
  function automatic void phase_model();
    bit slot;
    slot = offset_of(time_now) inside {SLOT_A, SLOT_B};
    for (int r = 0; r < NPH; r++) begin
      bit wanted;
      wanted = r < usable && (prearm[r] || hold[r] || r < base_need);
      if (r >= remap_from) begin
        rank_state[r] = RK_OFF;
      end
      if (!wanted) begin
        rank_state[r] = RK_OFF;
      end else begin
        unique case (rank_state[r])
          RK_OFF: begin
            rank_state[r] = RK_WAKE;
            rank_count[r] = wake_actual[r];
          end
          RK_WAKE: begin
            if (rank_count[r] <= 0) begin
              rank_state[r]   = RK_RAMP;
              rank_periods[r] = RAMP_PERIODS;
              rank_count[r]   = period;
            end else begin
              rank_count[r]--;
            end
          end
          RK_RAMP: begin
            rank_count[r]--;
            if (rank_count[r] <= 0) begin
              rank_periods[r]--;
              rank_count[r] = period;
              if (rank_periods[r] == 0) begin
                rank_state[r] = RK_ON;
              end
            end
          end
          default: ;
        endcase
      end
      if (slot) begin
        rank_on_full[r] = (rank_state[r] == RK_ON);
      end
      rank_wake_lat[r] = WAKE_LAT_W'(wake_rep[r]);
    end
    remap_from   = NPH;
    usable_count = PH_CNT_W'(usable);
  endfunction

  // ---------------------------------------------------------------------------
  // Test steps
  // ---------------------------------------------------------------------------
  task automatic idle(int cycles);
    repeat (cycles) step();
  endtask

  // Run until the next cycle has the given offset in the grid
  task automatic goto(int offset);
    while (offset_of(
        next_time()
    ) != offset) begin
      step();
    end
  endtask

  task automatic goto_time(time_t t);
    while (tdiff(
        t, next_time()
    ) > 0) begin
      step();
    end
  endtask

  task automatic push_hint(input time_t ts, input hint_tag_t tag, input int load, input int dur,
                           output hint_push_e got);
    cmd_push = 1'b1;
    cmd_ts   = ts;
    cmd_tag  = tag;
    cmd_load = load;
    cmd_dur  = dur;
    step();
    for (int k = 0; k < PUSH_TIMEOUT && !push_seen; k++) begin
      step();
    end
    check(push_seen, $sformatf("no answer to the push of tag %0d", tag));
    if (push_seen) begin
      check(push_got == push_expect, $sformatf(
            "push of tag %0d gave %s, expected %s", tag, push_got.name(), push_expect.name()));
    end
    got          = push_got;
    push_waiting = 1'b0;
    push_seen    = 1'b0;
  endtask

  // Push and check against a result worked out by hand as well
  task automatic push_expect_result(input time_t ts, input hint_tag_t tag, input int load,
                                    input int dur, input hint_push_e want);
    hint_push_e got;
    push_hint(ts, tag, load, dur, got);
    check(push_expect == want, $sformatf(
          "model gave %s for tag %0d, the test expects %s", push_expect.name(), tag, want.name()));
  endtask

  task automatic cancel_hint(hint_tag_t tag);
    cmd_cancel     = 1'b1;
    cmd_cancel_tag = tag;
    step();
    step();
  endtask

  task automatic set_prefetch(bit value);
    cmd_prefetch       = 1'b1;
    cmd_prefetch_value = value;
    step();
  endtask

  function automatic void retune(int p, int m, int u, int bases[NPH], int jitter[NPH]);
    cmd_retune = 1'b1;
    cmd_period = p;
    cmd_margin = m;
    cmd_usable = u;
    cmd_bases  = bases;
    cmd_jitter = jitter;
  endfunction

  task automatic drain();
    int spins;
    spins = 0;
    while ((model.events.size() != 0 || event_valid) && spins < 200) begin
      cmd_pop = 1'b1;
      step();
      spins++;
    end
    idle(LAG + 2);
    check(model.events.size() == 0 && !event_valid, "log not drained");
  endtask

  // Popped events since the last call against a list worked out by hand
  function automatic void expect_events(hint_tag_t tags[$], hint_outcome_e outcomes[$],
                                        string what);
    bit same;
    same = (got_events.size() == tags.size());
    for (int i = 0; same && i < tags.size(); i++) begin
      same = got_events[i].tag == tags[i] && got_events[i].outcome == outcomes[i];
    end
    if (!same) begin
      string text;
      text = "";
      foreach (got_events[i]) begin
        text = {text, $sformatf(" %s/%0d", got_events[i].outcome.name(), got_events[i].tag)};
      end
      check(1'b0, $sformatf("%s: events%s", what, text));
    end else begin
      check(1'b1, what);
    end
    got_events.delete();
  endfunction

  function automatic void check_accounting(string what);
    int open;
    open = 0;
    foreach (accepted_as[id]) begin
      if (!outcome_of.exists(id)) begin
        open++;
      end
    end
    check(open == 0 && model.hints.size() == 0, $sformatf(
          "%s: %0d hints without an outcome", what, open));
  endfunction

  // ---------------------------------------------------------------------------
  // Reset and default set-up
  // ---------------------------------------------------------------------------
  // P = 360 and HINT_MARGIN = 2 give lead(r) = 512 x (bases[r] + 7) + 256
  int default_bases[NPH] = '{2, 3, 4, 5, 6, 7, 8, 9};
  int no_jitter    [NPH] = '{default: 0};

  task automatic reset_all(int n_cfg = 4, int u = 4, int need = 1);
    step();
    rst_n           = 1'b0;
    in_reset        = 1'b1;
    push            = 1'b0;
    cancel          = 1'b0;
    pop             = 1'b0;
    drops_clr       = 1'b0;
    push_ts         = '0;
    push_tag        = '0;
    push_load       = '0;
    push_dur        = '0;
    cancel_tag      = '0;
    time_now        = '0;

    cfg             = '0;
    cfg.prefetch_en = 1'b1;
    cfg.n_cfg       = PH_CNT_W'(n_cfg);
    cfg.n_min       = RST_N_MIN;
    cfg.populated   = RST_POPULATED;
    cfg.period      = RST_PERIOD;
    cfg.hint_margin = RST_HINT_MARGIN;
    for (int n = 2; n <= NPH; n++) begin
      add_th[n]       = 64 * (n - 1);
      cfg.add_th[n-2] = 16'(add_th[n]);
    end

    period    = int'(RST_PERIOD);
    margin    = int'(RST_HINT_MARGIN);
    usable    = u;
    base_need = need;
    for (int r = 0; r < NPH; r++) begin
      wake_rep[r]     = GRID * default_bases[r] + wake_residue(period, margin);
      wake_actual[r]  = wake_rep[r];
      rank_state[r]   = RK_OFF;
      rank_count[r]   = 0;
      rank_periods[r] = 0;
    end
    rank_on_full  = '0;
    rank_wake_lat = '0;
    usable_count  = '0;
    remap_from    = NPH;

    foreach (hold_hist[i]) begin
      hold_hist[i]   = '0;
      prearm_hist[i] = '0;
    end
    model.reset();
    outcome_of.delete();
    released_of.delete();
    accepted_as.delete();
    got_events.delete();
    cmd_push        = 1'b0;
    cmd_cancel      = 1'b0;
    cmd_prefetch    = 1'b0;
    cmd_jump        = 1'b0;
    cmd_drops_clr   = 1'b0;
    cmd_retune      = 1'b0;
    cmd_pop         = 1'b0;
    push_waiting    = 1'b0;
    push_seen       = 1'b0;
    pop_rate        = 0;
    pop_quiet_until = 0;
    last_cmd_cycle  = cycle;

    repeat (3) step();
    restart = 1'b1;
  endtask

  // Ranks below base_need are ON once they have woken and ramped
  task automatic settle_ranks();
    idle(wake_actual[usable-1] + RAMP_PERIODS * period + GRID + 16);
  endtask

  // ---------------------------------------------------------------------------
  // Directed tests
  // ---------------------------------------------------------------------------
  task automatic test_reset_push();
    time_t ts;
    reset_all();
    ts = time_t'(40 * GRID);
    push_expect_result(ts, 6'd1, 8, 4, HPUSH_OK);
    check(live_count == 1, "push right after reset is live");
    goto_time(ts - 64);
    check(hold == 8'b0000_0111 && (prearm & ~8'b0000_0111) == '0,
          "hold of three ranks between fire and T");
    goto_time(ts + 4 * 256 + 64);
    check(hold == '0 && prearm == '0 && live_count == 0, "hold ends after T + D");
    drain();
    expect_events('{6'd1}, '{HEV_ACTED}, "push right after reset acted");
    check_accounting("reset push");
  endtask

  task automatic test_past();
    time_t base;
    reset_all();
    settle_ranks();
    goto(CMD_OFFSET[0]);
    base = grid_of(next_time());
    push_expect_result(base, 6'd2, 8, 2, HPUSH_OK);
    idle(20);
    check(hold == 8'b0000_0111, "past hint holds its ranks at once");
    goto(CMD_OFFSET[2]);
    push_expect_result(base, 6'd3, 0, 2, HPUSH_OK);
    goto(CMD_OFFSET[3]);
    push_expect_result(base - 2 * GRID, 6'd4, 0, 2, HPUSH_EXPIRED);
    goto_time(base + 2 * 256 + 64);
    check(hold == '0 && live_count == 0, "past hints retire at T + D");
    drain();
    expect_events('{6'd2, 6'd3, 6'd4}, '{HEV_ACTED_LATE, HEV_ACTED, HEV_EXPIRED},
                  "past hints: late, acted on rank 0, expired");
    check_accounting("past");
  endtask

  task automatic test_inside_lead();
    time_t base;
    reset_all(4, 4, 3);
    settle_ranks();
    goto(CMD_OFFSET[0]);
    base = grid_of(next_time());
    // T - now = 1920 is below every lead, ranks 0 to 2 are ON and rank 3 is not
    push_expect_result(base + 4 * GRID, 6'd5, 8, 2, HPUSH_OK);
    goto(CMD_OFFSET[2]);
    push_expect_result(base + 4 * GRID, 6'd6, 12, 2, HPUSH_OK);
    idle(20);
    check(hold == 8'b0000_1111, "both hints hold their ranks");
    check(prearm == 8'b0000_1111, "inside its lead every rank is pre-activated");
    goto_time(base + 6 * GRID + 64);
    drain();
    expect_events('{6'd6, 6'd5}, '{HEV_ACTED_LATE, HEV_ACTED},
                  "inside the lead: late at fire for rank 3, acted for ranks 0 to 2");
    check_accounting("inside lead");
  endtask

  task automatic test_cancel();
    time_t base;
    reset_all();
    goto(CMD_OFFSET[0]);
    base = grid_of(next_time());
    push_expect_result(base + 40 * GRID, 6'd10, 8, 4, HPUSH_OK);
    goto(CMD_OFFSET[1]);
    cancel_hint(6'd10);
    push_expect_result(base + 16 * GRID, 6'd11, 8, 4, HPUSH_OK);
    push_expect_result(base + 15 * GRID, 6'd12, 0, 8, HPUSH_OK);
    goto(CMD_OFFSET[4]);
    cancel_hint(6'd13);
    // Hint 11 fires at T - 6400 and pre-activates ranks 1 and 2 from T - 5376
    // and T - 5888; rank 0 is pre-activated by hint 12
    goto_time(base + 6 * GRID);
    goto(CMD_OFFSET[0]);
    check(model.is_fired(6'd11) && hold == 8'b0000_0111 && prearm == 8'b0000_0111, $sformatf(
          "hint 11 fired and pre-activates (hold %b prearm %b)", hold, prearm));
    cancel_hint(6'd11);
    idle(10);
    check(hold == 8'b0000_0001 && prearm == 8'b0000_0001,
          "release of hint 11 ends its holds and pre-activations");
    goto_time(base + 15 * GRID + 256);
    goto(CMD_OFFSET[0]);
    cancel_hint(6'd12);
    idle(10);
    check(hold == '0, "release of hint 12 ends its hold");
    drain();
    expect_events('{6'd10, 6'd13, 6'd11, 6'd12, 6'd12},
                  '{HEV_CANCELLED, HEV_CANCEL_MISS, HEV_RELEASED, HEV_ACTED, HEV_RELEASED},
                  "cancel queued, unknown, fired, after its outcome");
    check_accounting("cancel");
  endtask

  task automatic test_full_table();
    time_t         base;
    hint_tag_t     tags    [$];
    hint_outcome_e outcomes[$];
    reset_all();
    goto(CMD_OFFSET[0]);
    base = grid_of(next_time());
    for (int i = 0; i < HINT_DEPTH; i++) begin
      push_expect_result(base + (40 + i % 3) * GRID, hint_tag_t'(20 + i), i, 2, HPUSH_OK);
      idle(6);
    end
    check(live_count == HINT_DEPTH, "sixteen live hints");
    push_expect_result(base + 40 * GRID, 6'd36, 0, 2, HPUSH_FULL);
    push_expect_result(base + 40 * GRID, 6'd20, 0, 2, HPUSH_TAG_LIVE);
    push_expect_result(next_time() + time_t'(FAR) + 1, 6'd20, 0, 2, HPUSH_TOO_FAR);
    push_expect_result(base - 8 * GRID, 6'd37, 0, 2, HPUSH_EXPIRED);
    // Sixteen reserved entries leave fifteen for extra events
    for (int i = 0; i < 16; i++) begin
      cancel_hint(6'd50);
    end
    idle(8);
    check(drops == 1, "the sixteenth miss finds only reserved entries");
    push_expect_result(base + 40 * GRID, 6'd36, 0, 2, HPUSH_NO_LOG);
    push_expect_result(base + 40 * GRID, 6'd21, 0, 2, HPUSH_TAG_LIVE);
    cmd_pop = 1'b1;
    step();
    idle(4);
    push_expect_result(base + 40 * GRID, 6'd36, 0, 2, HPUSH_FULL);
    cmd_drops_clr = 1'b1;
    step();
    idle(2);
    check(drops == 0, "drops cleared");
    drain();
    tags.push_back(6'd37);
    outcomes.push_back(HEV_EXPIRED);
    for (int i = 0; i < 15; i++) begin
      tags.push_back(6'd50);
      outcomes.push_back(HEV_CANCEL_MISS);
    end
    expect_events(tags, outcomes, "full table and log");
    set_prefetch(1'b0);
    idle(40);
    drain();
    set_prefetch(1'b1);
    check_accounting("full table");
  endtask

  task automatic test_dup_tag();
    time_t base;
    reset_all();
    goto(CMD_OFFSET[0]);
    base = grid_of(next_time());
    push_expect_result(base + 30 * GRID, 6'd7, 4, 2, HPUSH_OK);
    push_expect_result(base + 20 * GRID, 6'd7, 4, 2, HPUSH_TAG_LIVE);
    cancel_hint(6'd7);
    push_expect_result(base + 20 * GRID, 6'd7, 4, 2, HPUSH_OK);
    goto_time(base + 22 * GRID);
    drain();
    expect_events('{6'd7, 6'd7}, '{HEV_CANCELLED, HEV_ACTED}, "tag reused after cancel");
    check_accounting("duplicate tag");
  endtask

  task automatic test_flush_full();
    time_t         base;
    hint_tag_t     tags    [ $];
    hint_outcome_e outcomes[ $];
    int            order   [16] = '{5, 3, 9, 0, 12, 7, 1, 14, 2, 11, 8, 15, 4, 10, 6, 13};

    // Sixteen queued hints and sixteen extra events fill the log exactly
    reset_all();
    goto(CMD_OFFSET[0]);
    base = grid_of(next_time());
    for (int i = 0; i < 16; i++) begin
      push_expect_result(base + (30 + order[i]) * GRID, hint_tag_t'(order[i]), 0, 2, HPUSH_OK);
      idle(6);
    end
    for (int i = 0; i < 17; i++) begin
      cancel_hint(6'd40);
    end
    idle(8);
    check(log_count == 16 && drops == 1, "log holds sixteen misses beside sixteen reserves");
    set_prefetch(1'b0);
    idle(40);
    check(log_count == 32 && live_count == 0 && drops == 1, "flush fills the log with outcomes");
    drain();
    for (int i = 0; i < 16; i++) begin
      tags.push_back(6'd40);
      outcomes.push_back(HEV_CANCEL_MISS);
    end
    for (int i = 0; i < 16; i++) begin
      tags.push_back(hint_tag_t'(i));
      outcomes.push_back(HEV_CANCELLED);
    end
    expect_events(tags, outcomes, "flush of sixteen queued hints with a full log");
    set_prefetch(1'b1);
    check_accounting("flush queued");

    // Eight hints late at fire and eight queued; their releases are extra
    reset_all();
    goto(CMD_OFFSET[0]);
    base = grid_of(next_time());
    tags.delete();
    outcomes.delete();
    for (int i = 0; i < 8; i++) begin
      push_expect_result(base + 4 * GRID, hint_tag_t'(i), 8, 64, HPUSH_OK);
      idle(10);
    end
    for (int i = 8; i < 16; i++) begin
      push_expect_result(base + 40 * GRID, hint_tag_t'(i), 8, 64, HPUSH_OK);
      idle(6);
    end
    for (int i = 0; i < 18; i++) begin
      cancel_hint(6'd40);
    end
    idle(8);
    check(log_count == 24 && drops == 2, "eight outcomes and sixteen misses");
    set_prefetch(1'b0);
    idle(40);
    check(log_count == 32 && live_count == 0 && drops == 10,
          "releases after an outcome are dropped, cancellations kept");
    drain();
    for (int i = 0; i < 8; i++) begin
      tags.push_back(hint_tag_t'(i));
      outcomes.push_back(HEV_ACTED_LATE);
    end
    for (int i = 0; i < 16; i++) begin
      tags.push_back(6'd40);
      outcomes.push_back(HEV_CANCEL_MISS);
    end
    for (int i = 8; i < 16; i++) begin
      tags.push_back(hint_tag_t'(i));
      outcomes.push_back(HEV_CANCELLED);
    end
    expect_events(tags, outcomes, "flush of fired and queued hints with a full log");
    set_prefetch(1'b1);
    check_accounting("flush mixed");
  endtask

  task automatic test_late_at_t();
    time_t base;
    time_t t_freq;
    time_t t_map;
    int    bases_slow[NPH] = '{1, 2, 3, 4, 5, 6, 7, 8};
    reset_all();
    settle_ranks();
    goto(CMD_OFFSET[0]);
    base   = grid_of(next_time());
    t_freq = base + 28 * GRID;
    t_map  = base + 44 * GRID;
    push_expect_result(base + 14 * GRID, 6'd1, 8, 2, HPUSH_OK);
    push_expect_result(t_freq, 6'd2, 8, 2, HPUSH_OK);
    push_expect_result(t_map, 6'd3, 8, 2, HPUSH_OK);

    // Slower switching after hint 2 fired: the ramp no longer ends by T
    goto_time(t_freq - 6400 + 8);
    goto(RETUNE);
    check(model.is_fired(6'd2) && log_count == 1, "hint 1 acted, hint 2 fired and not late");
    retune(900, 2, 4, bases_slow, no_jitter);
    step();
    goto_time(t_freq - 16);
    check(log_count == 1, "no outcome for hint 2 before T");
    goto_time(t_freq + 256);
    goto(RETUNE);
    retune(360, 2, 4, default_bases, no_jitter);
    step();

    // Rank 1 moves to another phase after hint 3 fired and its ranks came on
    goto_time(t_map - 3 * GRID);
    check(model.is_fired(6'd3) && rank_on_full[2:0] == 3'b111, "ranks of hint 3 are ON");
    remap_from = 1;
    goto_time(t_map - 16);
    check(log_count == 2 && !rank_on_full[1], "rank 1 lost before T, no outcome yet");
    goto_time(t_map + 4 * GRID);
    drain();
    expect_events('{6'd1, 6'd2, 6'd3}, '{HEV_ACTED, HEV_ACTED_LATE, HEV_ACTED_LATE},
                  "frequency change and re-map between fire and T");
    check_accounting("late at T");
  endtask

  task automatic test_wrap();
    time_t base;
    time_t top;
    reset_all(4, 4, 4);
    settle_ranks();
    top = time_t'(0) - time_t'(20 * GRID);
    goto(CMD_OFFSET[0]);
    cmd_jump       = 1'b1;
    cmd_jump_value = top + time_t'(offset_of(next_time()));
    step();
    goto(CMD_OFFSET[1]);
    base = grid_of(next_time());
    check(base == top, "time base just below the wrap");
    push_expect_result(base + 22 * GRID, 6'd4, 0, 2, HPUSH_OK);
    push_expect_result(base + 16 * GRID, 6'd1, 0, 2, HPUSH_OK);
    goto(CMD_OFFSET[4]);
    push_expect_result(base + 24 * GRID, 6'd5, 0, 2, HPUSH_OK);
    push_expect_result(base + 18 * GRID, 6'd2, 0, 16, HPUSH_OK);
    goto(CMD_OFFSET[0]);
    push_expect_result(base + 20 * GRID, 6'd3, 0, 2, HPUSH_OK);
    push_expect_result(base - 2 * GRID, 6'd6, 0, 2, HPUSH_EXPIRED);
    goto_time(base + 28 * GRID);
    check(time_now < time_t'(10 * GRID) && live_count == 0, "all hints retired across the wrap");
    drain();
    expect_events('{6'd6, 6'd1, 6'd2, 6'd3, 6'd4, 6'd5},
                  '{HEV_EXPIRED, HEV_ACTED, HEV_ACTED, HEV_ACTED, HEV_ACTED, HEV_ACTED},
                  "hints across the wrap act in time order");
    check_accounting("wrap");
  endtask

  task automatic test_far();
    time_t now;
    reset_all();
    goto(CMD_OFFSET[0]);
    now = next_time();
    push_expect_result(now + time_t'(FAR) + 1, 6'd1, 0, 2, HPUSH_TOO_FAR);
    now = next_time();
    push_expect_result(now + time_t'(FAR), 6'd1, 0, 2, HPUSH_OK);
    now = next_time();
    push_expect_result(now + time_t'(FAR) + 1, 6'd1, 0, 2, HPUSH_TOO_FAR);
    now = next_time();
    push_expect_result(now + (time_t'(1) << 47) - 1, 6'd2, 0, 2, HPUSH_TOO_FAR);
    now = next_time();
    push_expect_result(now + (time_t'(1) << 47), 6'd2, 0, 2, HPUSH_EXPIRED);
    now = next_time();
    push_expect_result(now - time_t'(FAR), 6'd3, 0, 65535, HPUSH_EXPIRED);
    cancel_hint(6'd1);
    set_prefetch(1'b0);
    now = next_time();
    push_expect_result(now + time_t'(FAR) + 1, 6'd4, 0, 2, HPUSH_PREFETCH_OFF);
    set_prefetch(1'b1);
    drain();
    expect_events('{6'd2, 6'd3, 6'd1}, '{HEV_EXPIRED, HEV_EXPIRED, HEV_CANCELLED},
                  "pushes at and beyond 2^46");
    check_accounting("far");
  endtask

  task automatic test_order();
    time_t base;
    reset_all(4, 4, 3);
    settle_ranks();
    goto(CMD_OFFSET[0]);
    base = grid_of(next_time());
    push_expect_result(base + 30 * GRID, 6'd1, 0, 2, HPUSH_OK);
    push_expect_result(base + 20 * GRID, 6'd2, 0, 2, HPUSH_OK);
    push_expect_result(base + 25 * GRID, 6'd3, 0, 2, HPUSH_OK);
    goto(CMD_OFFSET[4]);
    push_expect_result(base + 20 * GRID, 6'd4, 0, 2, HPUSH_OK);
    push_expect_result(base + 22 * GRID, 6'd5, 0, 2, HPUSH_OK);
    goto(CMD_OFFSET[0]);
    // A tie that needs rank 3: the second fires one cycle after the first,
    // on the same time sample, and neither is late
    push_expect_result(base + 27 * GRID, 6'd6, 12, 2, HPUSH_OK);
    push_expect_result(base + 27 * GRID, 6'd7, 12, 2, HPUSH_OK);
    goto_time(base + 32 * GRID);
    drain();
    expect_events('{6'd2, 6'd4, 6'd5, 6'd3, 6'd6, 6'd7, 6'd1},
                  '{HEV_ACTED, HEV_ACTED, HEV_ACTED, HEV_ACTED, HEV_ACTED, HEV_ACTED, HEV_ACTED},
                  "outcomes in time order, ties in arrival order");
    check_accounting("order");
  endtask

  task automatic test_prefetch_toggle();
    time_t base;
    reset_all();
    goto(CMD_OFFSET[0]);
    base = grid_of(next_time());
    for (int i = 0; i < 10; i++) begin
      push_expect_result(base + (30 + i) * GRID, hint_tag_t'(i), 0, 2, HPUSH_OK);
    end
    set_prefetch(1'b0);
    set_prefetch(1'b1);
    push_expect_result(base + 30 * GRID, 6'd0, 0, 2, HPUSH_OK);
    check(live_count == 1, "flush completed before the next push");
    // A pop in the cycle of a miss frees the entry the miss needs
    cancel_hint(6'd0);
    drain();
    got_events.delete();
    for (int i = 0; i < 16; i++) begin
      push_expect_result(base + 30 * GRID, hint_tag_t'(i), 0, 2, HPUSH_OK);
    end
    for (int i = 0; i < 16; i++) begin
      cancel_hint(6'd30);
    end
    idle(8);
    check(log_count == 16 && drops == 0, "log full beside the reserves");
    cmd_pop        = 1'b1;
    cmd_cancel     = 1'b1;
    cmd_cancel_tag = 6'd31;
    step();
    idle(LAG + 2);
    check(log_count == 16 && drops == 0, "miss kept when a pop frees its entry");
    set_prefetch(1'b0);
    idle(40);
    drain();
    set_prefetch(1'b1);
    check_accounting("prefetch toggle");
  endtask

  // Two hints with one timestamp are judged on the sample in which they became
  // due, each by its own ranks
  task automatic test_tie();
    time_t t_first;
    time_t t_second;
    reset_all(4, 4, 2);
    settle_ranks();
    goto(CMD_OFFSET[0]);
    t_first = grid_of(next_time()) + 30 * GRID;

    // Ranks 2 and 3 are off; at the fire T - now = lead(3) = 6400
    push_expect_result(t_first, 6'd1, 8, 2, HPUSH_OK);
    push_expect_result(t_first, 6'd2, 12, 2, HPUSH_OK);
    goto_time(t_first - 6400 + 64);
    check(model.is_fired(6'd1) && model.is_fired(6'd2), "both hints of the tie fired");
    check(log_count == 0, "second hint of the tie late at its fire");
    check(hold[3:0] == 4'b1111 && prearm[3:0] == 4'b1000,
          "tie holds ranks 0 to 3 and pre-activates rank 3");
    goto_time(t_first + 64);
    check(log_count == 2 && rank_on_full[3:0] == 4'b1111, "both hints of the tie acted at T");
    goto_time(t_first + 2 * GRID);

    // Pushed inside the leads of ranks 2 and 3, which are off again
    goto(CMD_OFFSET[0]);
    t_second = grid_of(next_time()) + 4 * GRID;
    check(rank_on_full[3:2] == 2'b00, "ranks 2 and 3 off before the second tie");
    push_expect_result(t_second, 6'd3, 4, 2, HPUSH_OK);
    push_expect_result(t_second, 6'd4, 8, 2, HPUSH_OK);
    idle(20);
    check(log_count == 3, "only the hint that needs rank 2 is late at its fire");
    goto_time(t_second + 4 * GRID);
    drain();
    expect_events('{6'd1, 6'd2, 6'd4, 6'd3}, '{HEV_ACTED, HEV_ACTED, HEV_ACTED_LATE, HEV_ACTED},
                  "ties judged on one sample, each by its own ranks");
    check_accounting("tie");
  endtask

  // Leads stay live after the fire: a longer lead starts pre-activation
  // sooner, and the verdict at the fire stands
  task automatic test_lead_live();
    time_t ts;
    int    bases_slow[NPH] = '{1, 2, 3, 4, 5, 6, 7, 8};
    reset_all(4, 4, 1);
    settle_ranks();
    goto(CMD_OFFSET[0]);
    ts = grid_of(next_time()) + 40 * GRID;
    push_expect_result(ts, 6'd1, 12, 8, HPUSH_OK);
    goto_time(ts - 6400 + 64);
    check(model.is_fired(6'd1) && log_count == 0, "hint fired on time");
    check(prearm[3:0] == 4'b1000, $sformatf("pre-activation %b before the retune", prearm[3:0]));

    // P = 900 raises every lead to at least 9984 at T - 6272
    goto(RETUNE);
    retune(900, 2, 4, bases_slow, no_jitter);
    step();
    idle(40);
    check(prearm[3:0] == 4'b1111, $sformatf(
          "pre-activation %b after the leads grew, expected every rank", prearm[3:0]));
    check(log_count == 0, "verdict at the fire revisited after the retune");
    goto_time(ts - 16);
    check(log_count == 0, "outcome before T");
    goto_time(ts + 64);
    check(log_count == 1, "no outcome at T");
    goto_time(ts + 8 * 256 + 64);
    check(hold == '0 && prearm == '0 && live_count == 0, "hint retired at T + D");
    goto(RETUNE);
    retune(360, 2, 4, default_bases, no_jitter);
    step();
    drain();
    expect_events('{6'd1}, '{HEV_ACTED_LATE},
                  "ramps at the longer period end after T, so the hint is late at T");
    check_accounting("lead live");
  endtask

  // A hint keeps one log entry in reserve until its outcome takes it, and none
  // after ACTED
  task automatic test_reserve_after_acted();
    time_t         ts;
    hint_tag_t     tags    [$];
    hint_outcome_e outcomes[$];
    reset_all();
    settle_ranks();
    goto(CMD_OFFSET[0]);
    ts = grid_of(next_time()) + 20 * GRID;
    push_expect_result(ts, 6'd1, 0, 200, HPUSH_OK);
    for (int i = 0; i < 32; i++) begin
      cancel_hint(6'd50);
    end
    idle(8);
    check(log_count == 31 && drops == 1 && live_count == 1,
          "queued hint leaves 31 entries for extra events");
    goto_time(ts - 16);
    check(log_count == 31, "outcome before T");
    goto_time(ts + 64);
    check(log_count == 32 && drops == 1 && live_count == 1,
          "ACTED takes the reserved entry of a full log");
    push_expect_result(ts + 40 * GRID, 6'd2, 0, 2, HPUSH_NO_LOG);

    // One pop makes room for a push while the acted hint is still live
    cmd_pop = 1'b1;
    step();
    idle(4);
    push_expect_result(ts + 40 * GRID, 6'd2, 0, 2, HPUSH_OK);
    check(live_count == 2 && log_count == 31, "acted hint live beside the new one");
    goto(CMD_OFFSET[0]);
    cancel_hint(6'd1);
    idle(8);
    check(log_count == 31 && drops == 2 && live_count == 1,
          "RELEASED after ACTED finds no reserve and is dropped");
    cancel_hint(6'd2);
    idle(8);
    check(log_count == 32 && live_count == 0, "CANCELLED takes the reserved entry");
    drain();
    for (int i = 0; i < 31; i++) begin
      tags.push_back(6'd50);
      outcomes.push_back(HEV_CANCEL_MISS);
    end
    tags.push_back(6'd1);
    outcomes.push_back(HEV_ACTED);
    tags.push_back(6'd2);
    outcomes.push_back(HEV_CANCELLED);
    expect_events(tags, outcomes, "misses, ACTED and CANCELLED each in its reserved entry");
    check_accounting("reserve after ACTED");
  endtask

  // ---------------------------------------------------------------------------
  // Random test
  // ---------------------------------------------------------------------------
  task automatic random_retune();
    int bases [NPH];
    int jitter[NPH];
    for (int r = 0; r < NPH; r++) begin
      bases[r] = $urandom_range(8, 1);
      jitter[r] = ($urandom_range(9) == 0) ? $urandom_range(4000, 1000) : $urandom_range(600) - 300;
    end
    retune($urandom_range(900, 360), ($urandom_range(7) == 0) ? $urandom_range(15) : $urandom_range(
           6, 1), ($urandom_range(7) == 0) ? $urandom_range(2, 1) : $urandom_range(NPH, 3), bases,
           jitter);
  endtask

  task automatic random_push();
    time_t base;
    time_t ts;
    int    kind;
    int    dur;
    int    load;
    hint_push_e got;
    base = grid_of(next_time());
    kind = $urandom_range(99);
    dur  = 2 * $urandom_range(12);
    load = ($urandom_range(3) == 0) ? $urandom_range(1023) : $urandom_range(16);
    if (kind < 60) begin
      ts = base + time_t'((int'(lead_max() / GRID) + $urandom_range(24, 2)) * GRID);
    end else if (kind < 70) begin
      ts = base + time_t'($urandom_range(int'(lead_max() / GRID) + 1, 1) * GRID);
    end else if (kind < 85) begin
      ts = base - time_t'($urandom_range(6) * GRID);
    end else if (kind < 90) begin
      ts  = base + time_t'($urandom_range(48, 1) * GRID);
      dur = 2 * $urandom_range(200, 40);
    end else if (kind < 93) begin
      ts = next_time() + time_t'(FAR) + time_t'($urandom_range(2)) - 1;
    end else begin
      ts = base + time_t'($urandom_range(4, 1) * GRID);
    end
    push_hint(ts, hint_tag_t'($urandom_range(TAGS - 1)), load, dur, got);
  endtask

  task automatic random_command();
    int choice;
    choice = $urandom_range(99);
    if (choice < 60) begin
      random_push();
    end else if (choice < 72) begin
      if (model.hints.size() != 0 && $urandom_range(2) != 0) begin
        cancel_hint(model.hints[$urandom_range(model.hints.size()-1)].tag);
      end else begin
        cancel_hint(hint_tag_t'($urandom_range(TAGS + 4)));
      end
    end else if (choice < 74) begin
      if (!cfg.prefetch_en || $urandom_range(3) == 0) begin
        count_flushes += cfg.prefetch_en;
        set_prefetch(!cfg.prefetch_en);
      end
    end else if (choice < 77) begin
      if (empty && model.hints.size() == 0) begin
        time_t target;
        target = ($urandom_range(2) == 0) ? time_t'(0) -
            time_t'($urandom_range(60, 1) * GRID) : {$urandom, $urandom} & ~time_t'(GRID - 1);
        cmd_jump = 1'b1;
        cmd_jump_value = grid_of(target) + time_t'(offset_of(next_time()));
        count_jumps++;
        step();
      end
    end else if (choice < 79) begin
      cmd_drops_clr = 1'b1;
      step();
    end else if (choice < 80) begin
      if ($urandom_range(2) == 0) begin
        remap_from = $urandom_range(NPH - 1);
        count_remaps++;
      end
    end else if (choice < 81) begin
      base_need = $urandom_range(usable);
    end
    if (!cfg.prefetch_en && $urandom_range(1) == 0) begin
      set_prefetch(1'b1);
    end
  endtask

  int stat_acted;
  int stat_late_rank;
  int stat_late_order;
  int stat_late_at_t;

  task automatic test_random(int grids);
    int rates[4] = '{0, 3, 30, 100};
    reset_all($urandom_range(NPH, 1), $urandom_range(NPH, 3), 1);
    base_need = $urandom_range(usable);
    // Start most runs shortly below the wrap of the time base
    if ($urandom_range(3) != 0) begin
      cmd_jump = 1'b1;
      cmd_jump_value = time_t'(0) - time_t'($urandom_range(grids, 1) * GRID) +
          time_t'(offset_of(next_time()));
      count_jumps++;
      step();
    end
    for (int g = 0; g < grids; g++) begin
      if (g % 20 == 0) begin
        pop_rate = rates[$urandom_range(3)];
      end
      for (int slot = 0; slot < CMD_SLOTS; slot++) begin
        if (slot == 4 && $urandom_range(9) == 0) begin
          goto(RETUNE);
          random_retune();
          count_retunes++;
          step();
        end
        goto(CMD_OFFSET[slot]);
        if ($urandom_range(3) != 0) begin
          random_command();
        end
      end
    end
    if (cfg.prefetch_en) begin
      goto(CMD_OFFSET[0]);
      set_prefetch(1'b0);
    end
    idle(LAG + 8);
    drain();
    check_accounting("random");
    stat_acted += model.acted_count;
    stat_late_rank += model.late_rank;
    stat_late_order += model.late_order;
    stat_late_at_t += model.late_at_t;
    set_prefetch(1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int grids;
    int seed;
    passed  = 0;
    failed  = 0;
    rst_n   = 1'b0;
    restart = 1'b0;
    if (!$value$plusargs("grids=%d", grids)) begin
      grids = 400;
    end
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end

    test_reset_push();
    test_past();
    test_inside_lead();
    test_cancel();
    test_full_table();
    test_dup_tag();
    test_flush_full();
    test_late_at_t();
    test_wrap();
    test_far();
    test_order();
    test_prefetch_toggle();
    test_tie();
    test_lead_live();
    test_reserve_after_acted();
    for (int run = 0; run < 4; run++) begin
      test_random(grids);
    end

    check(model.errors == 0, "reference model consistent");
    $display("push results: OK %0d EXPIRED %0d FULL %0d TAG_LIVE %0d PREFETCH_OFF %0d",
             count_result[HPUSH_OK], count_result[HPUSH_EXPIRED], count_result[HPUSH_FULL],
             count_result[HPUSH_TAG_LIVE], count_result[HPUSH_PREFETCH_OFF]);
    $display("push results: TOO_FAR %0d NO_LOG %0d", count_result[HPUSH_TOO_FAR],
             count_result[HPUSH_NO_LOG]);
    $display("events: ACTED %0d ACTED_LATE %0d EXPIRED %0d CANCELLED %0d RELEASED %0d MISS %0d",
             count_outcome[HEV_ACTED], count_outcome[HEV_ACTED_LATE], count_outcome[HEV_EXPIRED],
             count_outcome[HEV_CANCELLED], count_outcome[HEV_RELEASED],
             count_outcome[HEV_CANCEL_MISS]);
    $display(
        "random outcomes: acted %0d, late at fire for a rank %0d, for order %0d, late at T %0d",
        stat_acted, stat_late_rank, stat_late_order, stat_late_at_t);
    $display("random stimulus: %0d time jumps, %0d prefetch clears, %0d re-maps, %0d retunes",
             count_jumps, count_flushes, count_remaps, count_retunes);
    $display("output window checks: %0d, cycles: %0d", window_checks, cycle);
    if (failed != 0) begin
      $error("hint scheduler testbench failed");
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
