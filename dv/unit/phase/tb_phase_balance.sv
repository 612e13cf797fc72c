// =============================================================================
// tb_phase_balance.sv : unit testbench of the current-balance loop
// =============================================================================

`timescale 1ns / 1ps

module tb_phase_balance;
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
  import mrm_dpi_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int SEGMENTS = 28;
  localparam int DRIFT_UPDATES = 10000;
  localparam int DRIFT_TOTAL = 1004;
  localparam int DRIFT_SHARE = 126;
  localparam int DRIFT_KP = 1024;
  localparam int DRIFT_KI = 8192;
  // Without the mean removal the accumulators would rise by 4 per update together and
  // reach DRIFT_LIM after about 4,100 updates
  localparam int DRIFT_LIM = 64;
  localparam int DRIFT_SUM_TOL = 8;
  localparam int LATENCY_WINDOW = 200;
  // Longer than two master periods, so that every phase that leaves the switching states
  // is seen idle by at least one update before it can switch again
  localparam int OFF_MIN_TICKS = 2400;
  localparam int NOISE = 24;
  localparam int ERR_SAT = 1 << 20;
  localparam int PRINT_LIMIT = 30;
  localparam int IDLE_DELAY = 4;

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  logic                                       clk;
  logic                                       rst_n;
  cfg_t                                       cfg;
  logic        [     NPH-1:0]                 usable;
  logic        [     NPH-1:0]                 ready;
  logic                                       rail_run;
  logic        [     NPH-1:0]                 force_low;
  logic        [     NPH-1:0]                 truncated;
  logic        [     NPH-1:0]                 output_skip;
  loop_state_e                                loop_state;
  logic                                       fast;
  logic                                       itot_valid;
  itot_t                                      itot;
  ical_t       [     NPH-1:0]                 avg;
  logic                                       share_valid;
  share_t                                     share;
  logic        [     NPH-1:0]                 period_start;
  logic        [     NPH-1:0]                 prearm;
  logic        [     NPH-1:0]                 hold;

  logic        [     NPH-1:0]                 phase_en;
  logic        [     NPH-1:0]                 switching;
  logic        [     NPH-1:0][  PH_IDX_W-1:0] slot;
  logic        [PH_CNT_W-1:0]                 n_switching;
  logic        [PH_CNT_W-1:0]                 n_target;
  trim_t       [     NPH-1:0]                 trim;
  logic        [    N8_W-1:0]                 n8;
  logic                                       phases_ready;
  bank_t                                      bank;
  logic                                       bank_change;
  logic        [     NPH-1:0][WAKE_LAT_W-1:0] rank_wake_lat;
  logic        [     NPH-1:0]                 rank_on_full;
  logic        [PH_CNT_W-1:0]                 usable_count;
  logic        [     NPH-1:0]                 evt_wake_timeout;
  logic        [     NPH-1:0]                 evt_ready_stuck;
  logic        [     NPH-1:0]                 evt_ready_lost;
  logic        [     NPH-1:0][           2:0] phase_state;
  logic        [     NPH-1:0][  WEIGHT_W-1:0] weight;
  logic        [     NPH-1:0][WAKE_LAT_W-1:0] wake_lat;
  itot_t                                      est;

  mrm_phase_mgr dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_usable          (usable),
      .i_ready_sync      (ready),
      .i_rail_run        (rail_run),
      .i_force_low       (force_low),
      .i_truncated       (truncated),
      .i_output_skip     (output_skip),
      .i_loop_state      (loop_state),
      .i_fast            (fast),
      .i_itot_valid      (itot_valid),
      .i_itot            (itot),
      .i_avg             (avg),
      .i_share_valid     (share_valid),
      .i_share           (share),
      .i_period_start    (period_start),
      .i_prearm          (prearm),
      .i_hold            (hold),
      .o_phase_en        (phase_en),
      .o_switching       (switching),
      .o_slot            (slot),
      .o_n_switching     (n_switching),
      .o_n_target        (n_target),
      .o_trim            (trim),
      .o_n8              (n8),
      .o_phases_ready    (phases_ready),
      .o_bank            (bank),
      .o_bank_change     (bank_change),
      .o_rank_wake_lat   (rank_wake_lat),
      .o_rank_on_full    (rank_on_full),
      .o_usable_count    (usable_count),
      .o_evt_wake_timeout(evt_wake_timeout),
      .o_evt_ready_stuck (evt_ready_stuck),
      .o_evt_ready_lost  (evt_ready_lost),
      .o_phase_state     (phase_state),
      .o_ramp            (),
      .o_weight          (weight),
      .o_wake_lat        (wake_lat),
      .o_est             (est)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------
  int                    passed;
  int                    failed;
  longint                cycle;

  // Processing times measured at the start
  int                    trim_latency;
  int                    est_latency;
  bit                    measuring;

  // Expected outputs and the update that changes them
  int                    trim_expect        [NPH];
  int                    trim_pending       [NPH];
  longint                trim_due;
  bit                    trim_hold_bad;
  string                 trim_hold_note;
  string                 trim_case;
  int                    est_expect;
  int                    est_pending;
  int                    est_model;
  longint                est_due;
  bit                    est_hold_bad;
  string                 est_hold_note;
  string                 est_case;

  // Traffic
  bit                    traffic;
  bit                    wild;
  bit                    drift;
  bit                    drift_armed;
  bit                    itot_drift;
  bit                    share_drift;
  bit                    trim_drift;
  bit                    cfg_request;
  cfg_t                  cfg_next;
  int                    period;
  int                    master_count;
  logic   [NPH-1:0]      captured_switching;
  int                    captured_slot      [NPH];
  int                    captured_count;
  longint                itot_due;
  int                    itot_hold;
  longint                share_due;
  int                    share_hold;
  longint                last_share;
  bit                    share_prev;
  int                    load;
  int                    offset             [NPH];
  int                    fast_left;
  int                    fast_gap_max;
  int                    trunc_rate;
  bit                    trunc_seen         [NPH];
  bit                    left_switching     [NPH];
  bit                    was_switching      [NPH];
  int                    idle_cycles        [NPH];

  // Power stages
  int                    wake_left          [NPH];
  int                    fall_left          [NPH];
  logic   [NPH-1:0]      enable_prev;

  // Counters
  int                    updates;
  int                    est_updates;
  int                    drift_updates;
  int                    drift_sum_max;
  int                    drift_trim_max;
  int                    cov_integrate;
  int                    cov_fast;
  int                    cov_trunc;
  int                    cov_ramp_in;
  int                    cov_ramp_out;
  int                    cov_idle;
  int                    cov_err_sat;
  int                    cov_lim;
  int                    cov_lim_zero;
  int                    cov_mean_two;
  int                    cov_k16;
  int                    cov_decay;
  int                    cov_negative;
  int                    cov_all_idle;
  int                    cov_fast_before;
  int                    cov_fast_after;
  int                    cov_trunc_before;
  int                    cov_trunc_after;
  int                    cov_auto;
  int                    resets;
  int                    rail_stops;
  bit                    usable_drops;
  bit                    bank_changes;
  longint                trace_from;
  logic   [NPH-1:0][2:0] trace_state;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= PRINT_LIMIT) $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic int clamp(int x, int lo, int hi);
    return x > hi ? hi : x < lo ? lo : x;
  endfunction

  function automatic int pick(int lo, int hi);
    return int'($urandom_range(hi - lo, 0)) + lo;
  endfunction

  function automatic bit is_switching(int state);
    return state == PH_RAMP_IN || state == PH_ON || state == PH_RAMP_OUT;
  endfunction

  function automatic int state_of(int p);
    return int'(phase_state[p]);
  endfunction

  function automatic int trim_of(int p);
    return int'($signed(trim[p]));
  endfunction

  function automatic int avg_of(int p);
    return int'($signed(avg[p]));
  endfunction

  // Zero is also taken while a phase is leaving the switching states
  function automatic bit trim_ok(int p, int expected);
    if (trim[p] === trim_t'(expected)) return 1'b1;
    return trim[p] === '0 && idle_cycles[p] > 0 && idle_cycles[p] < IDLE_DELAY;
  endfunction

  function automatic string state_name(int state);
    case (state)
      PH_OFF:      return "OFF";
      PH_WAKING:   return "WAKING";
      PH_RAMP_IN:  return "RAMP_IN";
      PH_ON:       return "ON";
      PH_RAMP_OUT: return "RAMP_OUT";
      PH_OFF_WAIT: return "OFF_WAIT";
      default:     return "?";
    endcase
  endfunction

  // Slot offset of the DPWM, round half up of j x P / N
  function automatic int slot_offset(int j, int p, int n);
    return (2 * j * p + n) / (2 * n);
  endfunction

  function automatic int realistic_avg(int p);
    int base;
    base = 0;
    if (switching[p] && n8 != 0) base = load * int'(weight[p]) / int'(n8);
    return clamp(base + offset[p] + pick(-NOISE, NOISE), -32768, 32767);
  endfunction

  function automatic int wild_avg();
    case (pick(
        0, 5
    ))
      0:       return -32768;
      1:       return 32767;
      default: return pick(-32768, 32767);
    endcase
  endfunction

  function automatic int wild_share();
    case (pick(
        0, 5
    ))
      0:       return (1 << SHARE_W) - 1;
      1:       return pick(ERR_SAT, (1 << SHARE_W) - 1);
      2:       return 0;
      default: return pick(0, 40000);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model calls
  // ---------------------------------------------------------------------------
  task automatic balance_update();
    int    ki;
    int    kp;
    int    lim;
    int    on_count;
    string note;
    kp  = int'(cfg.bal_kp);
    ki  = int'(cfg.bal_ki);
    lim = int'(cfg.bal_lim);
    for (int p = 0; p < NPH; p++) mrm_ref_bal_phase(p, avg_of(p), state_of(p), trunc_seen[p]);
    mrm_ref_bal_update(int'(share), kp, ki, lim, int'(fast));

    note = $sformatf("S=%0d kp=%0d ki=%0d lim=%0d fast=%0d", share, kp, ki, lim, fast);
    on_count = 0;
    for (int p = 0; p < NPH; p++) begin
      int err;
      trim_pending[p] = mrm_ref_bal_trim(p);
      note = {
        note,
        $sformatf(" | p%0d %s avg=%0d tr=%0d", p, state_name(state_of(p)), avg_of(p), trunc_seen[p])
      };
      err = int'(share) - avg_of(p);
      case (state_of(
          p
      ))
        PH_ON: begin
          on_count++;
          if (fast) cov_fast++;
          else if (trunc_seen[p]) cov_trunc++;
          else cov_integrate++;
          if (err >= ERR_SAT || err < -ERR_SAT) cov_err_sat++;
          if (lim > 0 && (trim_pending[p] == lim || trim_pending[p] == -lim)) cov_lim++;
          if (lim == 0) cov_lim_zero++;
        end
        PH_RAMP_IN:  cov_ramp_in++;
        PH_RAMP_OUT: cov_ramp_out++;
        default:     cov_idle++;
      endcase
      trunc_seen[p]     = 1'b0;
      left_switching[p] = 1'b0;
    end
    if (on_count >= 2) cov_mean_two++;
    if (cfg.auto_mode) cov_auto++;
    trim_case  = note;
    trim_drift = share_drift && drift_armed;
    if (trim_drift)
      check(on_count == NPH && n8 == N8_W'(NPH * WEIGHT_FULL) && share == share_t'(DRIFT_SHARE),
            $sformatf("drift case: %0d phases ON, n8 %0d, quotient %0d", on_count, n8, share));

    check(measuring || trim_due < 0, "quotient strobes closer than the processing time");
    trim_due   = measuring ? -1 : cycle + trim_latency;
    last_share = cycle;
    updates++;
  endtask

  task automatic estimate_update();
    int k;
    k = int'(cfg.est_k);
    if (itot_hold <= est_model) cov_decay++;
    if (k == EST_K_MAX) cov_k16++;
    if (itot_hold < 0) cov_negative++;
    est_pending = mrm_ref_est_update(itot_hold, k);
    est_model   = est_pending;
    est_case    = $sformatf("itot=%0d k=%0d", itot_hold, k);
    check(measuring || est_due < 0, "total-current strobes closer than the processing time");
    est_due = measuring ? -1 : cycle + est_latency;
    est_updates++;
  endtask

  // ---------------------------------------------------------------------------
  // Per-cycle observation, before the inputs of the cycle are driven
  // ---------------------------------------------------------------------------
  task automatic observe();
    bit any_switching;
    if (!rst_n || measuring) return;

    // A phase outside the switching states shows a zero trim within IDLE_DELAY cycles of
    // leaving them or of an update, and keeps it to the next update
    for (int p = 0; p < NPH; p++) begin
      if (is_switching(state_of(p))) idle_cycles[p] = 0;
      else if (idle_cycles[p] < IDLE_DELAY) idle_cycles[p]++;
    end

    // Trims at the end of processing, held otherwise
    if (cycle == trim_due) begin
      for (int p = 0; p < NPH; p++) begin
        if (idle_cycles[p] > 0) idle_cycles[p] = 1;
        check(trim_ok(p, trim_pending[p]), $sformatf(
              "o_trim[%0d] expected %0d seen %0d after update (%s)",
              p,
              trim_pending[p],
              trim_of(
                  p
              ),
              trim_case
              ));
        trim_expect[p] = trim_pending[p];
      end
      check(!trim_hold_bad, {"trim changed between updates: ", trim_hold_note});
      trim_hold_bad = 1'b0;
      trim_due      = -1;
      if (trim_drift) drift_check();
    end else if (trim_due < 0) begin
      for (int p = 0; p < NPH; p++) begin
        if (idle_cycles[p] >= IDLE_DELAY) trim_expect[p] = 0;
        if (!trim_ok(p, trim_expect[p]) && !trim_hold_bad) begin
          trim_hold_bad = 1'b1;
          trim_hold_note = $sformatf(
              "o_trim[%0d] expected %0d seen %0d at cycle %0d in %s",
              p,
              trim_expect[p],
              trim_of(
                  p
              ),
              cycle,
              state_name(
                  state_of(p)
              )
          );
        end
      end
    end

    // Estimate
    if (cycle == est_due) begin
      check(est === itot_t'(est_pending), $sformatf(
            "o_est expected %0d seen %0d (%s)", est_pending, $signed(est), est_case));
      check(!est_hold_bad, {"estimate changed between updates: ", est_hold_note});
      est_hold_bad = 1'b0;
      est_expect   = est_pending;
      est_due      = -1;
    end else if (est_due < 0 && est !== itot_t'(est_expect) && !est_hold_bad) begin
      est_hold_bad = 1'b1;
      est_hold_note =
          $sformatf("expected %0d seen %0d at cycle %0d", est_expect, $signed(est), cycle);
    end

    // A phase outside the switching states has a zero accumulator. With no phase switching
    // there is no quotient, so the model is cleared here instead of at an update.
    any_switching = 1'b0;
    for (int p = 0; p < NPH; p++) any_switching |= is_switching(state_of(p));
    if (!any_switching) begin
      mrm_ref_bal_reset();
      cov_all_idle++;
      for (int p = 0; p < NPH; p++) left_switching[p] = 1'b0;
    end
    for (int p = 0; p < NPH; p++) begin
      if (!is_switching(state_of(p))) begin
        if (was_switching[p]) left_switching[p] = 1'b1;
      end else if (left_switching[p]) begin
        check(1'b0, $sformatf("stimulus: phase %0d switches again with no update since it left", p
              ));
        left_switching[p] = 1'b0;
      end
      was_switching[p] = is_switching(state_of(p));
    end
  endtask

  // Sum and limit of the drift case
  task automatic drift_check();
    int sum;
    int peak;
    sum  = 0;
    peak = 0;
    for (int p = 0; p < NPH; p++) begin
      sum += trim_of(p);
      if (trim_of(p) > peak) peak = trim_of(p);
      if (-trim_of(p) > peak) peak = -trim_of(p);
    end
    if (sum > drift_sum_max) drift_sum_max = sum;
    if (-sum > drift_sum_max) drift_sum_max = -sum;
    if (peak > drift_trim_max) drift_trim_max = peak;
    check(sum <= DRIFT_SUM_TOL && sum >= -DRIFT_SUM_TOL, $sformatf(
          "drift case: trims sum to %0d after update %0d", sum, drift_updates));
    check(peak < DRIFT_LIM, $sformatf(
          "drift case: a trim reached %0d after update %0d", peak, drift_updates));
    drift_updates++;
  endtask

  // ---------------------------------------------------------------------------
  // Per-cycle stimulus
  // ---------------------------------------------------------------------------
  task automatic drive();
    bit share_now;
    bit wrap;
    share_now   = rst_n && cycle == share_due;
    itot_valid  = 1'b0;
    share_valid = 1'b0;
    truncated   = '0;
    output_skip = '0;

    // Power stages: ready follows the enable after a wake or fall delay
    for (int p = 0; p < NPH; p++) begin
      if (phase_en[p] && !enable_prev[p]) wake_left[p] = pick(4, 400);
      if (!phase_en[p] && enable_prev[p]) fall_left[p] = pick(1, 40);
      if (phase_en[p] && !ready[p]) begin
        if (wake_left[p] > 0) wake_left[p]--;
        else ready[p] = 1'b1;
      end
      if (!phase_en[p] && ready[p]) begin
        if (fall_left[p] > 0) fall_left[p]--;
        else ready[p] = 1'b0;
      end
      enable_prev[p] = phase_en[p];
    end

    if (!rst_n) begin
      share_prev = 1'b0;
      return;
    end

    // Fast-path intervals, level kept across the quotient strobe and the cycle after it
    if (fast_left > 0) fast_left--;
    if (fast_left == 0 && !share_now && !share_prev) begin
      if (fast) begin
        fast      = 1'b0;
        fast_left = pick(50, fast_gap_max);
      end else if (fast_gap_max > 0) begin
        fast      = 1'b1;
        fast_left = pick(20, 4000);
      end else begin
        fast_left = 1000;
      end
    end

    // Edges one cycle before a quotient and two after it pin the cycle in which fast is taken
    if (fast_gap_max > 0 && (cycle == share_due - 1 || cycle == last_share + 2) && pick(
            0, 15
        ) == 0) begin
      if (cycle == last_share + 2) cov_fast_after++;
      else cov_fast_before++;
      fast      = !fast;
      fast_left = pick(20, 2000);
    end

    // Calibrated averages move at any time, often right after a quotient
    if (!drift) begin
      if (pick(0, 3) == 0) begin
        int p;
        p      = pick(0, NPH - 1);
        avg[p] = ical_t'(wild ? wild_avg() : realistic_avg(p));
      end
      if (share_prev && pick(0, 1) == 0)
        for (int p = 0; p < NPH; p++) avg[p] = ical_t'(wild ? wild_avg() : realistic_avg(p));
    end

    // Truncation and output-rule skip pulses on switching phases, never in
    // the cycle of a quotient. Either freezes the phase for its update.
    if (!share_now && trunc_rate > 0) begin
      for (int p = 0; p < NPH; p++) begin
        if (switching[p] && pick(0, 99999) < trunc_rate) begin
          truncated[p]  = 1'b1;
          trunc_seen[p] = 1'b1;
        end
        if (switching[p] && pick(0, 99999) < trunc_rate) begin
          output_skip[p] = 1'b1;
          trunc_seen[p]  = 1'b1;
        end
      end
    end
    if (trunc_rate > 0 && (cycle == share_due - 1 || cycle == last_share + 1) && pick(
            0, 3
        ) == 0) begin
      int p;
      p = pick(0, NPH - 1);
      if (switching[p]) begin
        truncated[p]  = 1'b1;
        trunc_seen[p] = 1'b1;
        if (cycle == last_share + 1) cov_trunc_after++;
        else cov_trunc_before++;
      end
    end

    // Master counter and period starts
    wrap = master_count == 0;
    if (wrap) begin
      if (cfg_request) begin
        cfg         = cfg_next;
        period      = int'(cfg.period);
        cfg_request = 1'b0;
      end
      captured_switching = switching;
      captured_count     = int'(n_switching);
      for (int p = 0; p < NPH; p++) captured_slot[p] = int'(slot[p]);
      if (traffic) wrap_events();
    end
    for (int p = 0; p < NPH; p++)
      period_start[p] = captured_switching[p] && captured_count > 0 &&
          master_count == slot_offset(captured_slot[p], period, captured_count);
    master_count = master_count + 1 >= period ? 0 : master_count + 1;

    // Total current, then the quotient through the divider
    if (cycle == itot_due) begin
      itot_valid = 1'b1;
      itot       = itot_t'(itot_hold);
      itot_due   = -1;
      estimate_update();
      if (traffic && n8 != 0 && share_due < 0) begin
        share_due   = cycle + 18 + pick(0, 17);
        share_drift = itot_drift;
        if (wild && !itot_drift) share_hold = wild_share();
        else share_hold = mrm_ref_share(itot_hold, int'(n8));
        if (itot_drift) drift_averages();
      end
    end
    if (share_now) begin
      share_valid = 1'b1;
      share       = share_t'(share_hold);
      share_due   = -1;
      balance_update();
    end
    share_prev = share_now;
  endtask

  // Load steps, usable changes and a new total at each master wrap
  task automatic wrap_events();
    if (!drift) begin
      if (pick(0, 39) == 0) load = pick(0, 16000);
      if (pick(0, 29) == 0) for (int p = 0; p < NPH; p++) offset[p] = pick(-300, 300);
      if (usable_drops && pick(0, 59) == 0) begin
        if (usable != cfg.populated) usable = cfg.populated;
        else usable[pick(0, NPH-1)] = 1'b0;
        if (usable == '0) usable = cfg.populated;
      end
    end
    if (itot_due < 0) begin
      itot_due   = cycle + pick(1, 4);
      itot_drift = drift;
      if (drift) begin
        itot_hold = DRIFT_TOTAL;
      end else if (wild) begin
        itot_hold = pick(-(1 << (ITOT_W - 1)), (1 << (ITOT_W - 1)) - 1);
      end else begin
        itot_hold = 0;
        for (int p = 0; p < NPH; p++) if (switching[p]) itot_hold += avg_of(p);
      end
    end
  endtask

  // Averages of 125 and 126 that add up to the total. Its quotient of 125.5 rounds up to
  // 126, above the mean of every phase, at every update.
  task automatic drift_averages();
    int order[NPH];
    for (int p = 0; p < NPH; p++) order[p] = p;
    for (int p = NPH - 1; p > 0; p--) begin
      int q;
      int swap;
      q        = pick(0, p);
      swap     = order[p];
      order[p] = order[q];
      order[q] = swap;
    end
    for (int p = 0; p < NPH; p++) avg[order[p]] = ical_t'(p < NPH / 2 ? 126 : 125);
  endtask

  // State changes and strobes from +trace_from=CYCLE on, for debugging
  task automatic trace();
    string line;
    line = $sformatf(
        "%0d en=%b rdy=%b sw=%b N=%0d/%0d n8=%0d",
        cycle,
        phase_en,
        ready,
        switching,
        n_switching,
        n_target,
        n8
    );
    for (int p = 0; p < NPH; p++)
      line = {line, $sformatf(" %s/%0d/%0d", state_name(state_of(p)), weight[p], trim_of(p))};
    $display("%s", line);
  endtask

  task automatic tick();
    @(negedge clk);
    cycle++;
    if (trace_from >= 0 && cycle >= trace_from &&
        (phase_state != trace_state || share_valid || itot_valid))
      trace();
    trace_state = phase_state;
    observe();
    drive();
  endtask

  task automatic ticks(input int n);
    repeat (n) tick();
  endtask

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  function automatic cfg_t base_cfg();
    cfg_t c;
    c               = '0;
    c.rail_en       = 1'b1;
    c.n_cfg         = 4'd8;
    c.n_min         = 4'd1;
    c.populated     = '1;
    c.period        = period_t'(PERIOD_MIN);
    c.min_on        = RST_MIN_ON;
    c.min_off       = RST_MIN_OFF;
    c.duty_max      = RST_DUTY_MAX;
    c.vref          = RST_VREF;
    c.est_k         = RST_EST_K;
    c.dwell         = 32'd2000;
    c.wake_timeout  = 32'd1000000;
    c.wake_default  = RST_WAKE_DEFAULT;
    c.off_min       = timer_t'(OFF_MIN_TICKS);
    c.stuck_timeout = 32'd1000000;
    for (int n = 2; n <= NPH; n++) c.add_th[n-2] = 16'((n - 1) * 1900);
    return c;
  endfunction

  function automatic cfg_t random_cfg();
    cfg_t c;
    c           = base_cfg();
    c.auto_mode = pick(0, 1);
    c.n_cfg     = PH_CNT_W'(pick(1, NPH));
    c.n_min     = PH_CNT_W'(pick(0, 3) == 0 ? 2 : 1);
    if (c.n_min > c.n_cfg) c.n_min = c.n_cfg;
    c.period = period_t'(pick(0, 2) == 0 ? PERIOD_MIN : pick(PERIOD_MIN, PERIOD_MAX));
    c.est_k  = 5'(pick(0, 2) == 0 ? EST_K_MAX : pick(EST_K_MIN, EST_K_MAX));
    c.hyst   = 16'(pick(0, 400));
    c.dwell  = timer_t'(pick(500, 6000));
    // BANK_MAP plays no part in the balance loop, so its changes are opt-in (+bank_changes)
    if (bank_changes) c.bank_map = 16'($urandom);
    for (int n = 2; n <= NPH; n++) c.add_th[n-2] = 16'((n - 1) * pick(1500, 2100));
    case (pick(
        0, 3
    ))
      0: begin
        c.bal_kp = 16'(pick(0, 65535));
        c.bal_ki = 16'(pick(0, 65535));
      end
      1: begin
        c.bal_kp = 16'(pick(0, 2048));
        c.bal_ki = 16'(pick(0, 256));
      end
      default: begin
        c.bal_kp = 16'(pick(0, 8192));
        c.bal_ki = 16'(pick(0, 8192));
      end
    endcase
    case (pick(
        0, 5
    ))
      0:       c.bal_lim = 15'd0;
      1:       c.bal_lim = 15'h7FFF;
      2:       c.bal_lim = 15'(pick(0, 32767));
      default: c.bal_lim = 15'(pick(1, 2000));
    endcase
    return c;
  endfunction

  // Applied at the next master wrap, away from every strobe
  task automatic apply_cfg(input cfg_t c);
    cfg_next    = c;
    cfg_request = 1'b1;
    while (cfg_request) tick();
  endtask

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  task automatic reset_unit(input int length);
    rst_n = 1'b0;
    ticks(length);
    rst_n = 1'b1;
    mrm_ref_bal_reset();
    mrm_ref_est_reset();
    for (int p = 0; p < NPH; p++) begin
      trim_expect[p]    = 0;
      trunc_seen[p]     = 1'b0;
      left_switching[p] = 1'b0;
      was_switching[p]  = 1'b0;
      idle_cycles[p]    = IDLE_DELAY;
    end
    trim_due           = -1;
    trim_hold_bad      = 1'b0;
    est_expect         = 0;
    est_model          = 0;
    est_due            = -1;
    est_hold_bad       = 1'b0;
    itot_due           = -1;
    share_due          = -1;
    master_count       = 0;
    captured_switching = '0;
    resets++;
  endtask

  task automatic wait_all_on(input int limit);
    int n;
    bit all_on;
    n = 0;
    do begin
      tick();
      all_on = 1'b1;
      for (int p = 0; p < NPH; p++) all_on &= state_of(p) == PH_ON;
      n++;
    end while (!all_on && n < limit);
    check(all_on, "not every phase reached ON");
  endtask

  // ---------------------------------------------------------------------------
  // Processing times
  // ---------------------------------------------------------------------------
  // The estimate with nothing switching, so that no quotient follows
  task automatic measure_est_latency();
    int    first;
    itot_t previous;
    previous  = est;
    measuring = 1'b1;
    itot_hold = 5000;
    itot_due  = cycle + 1;
    tick();
    first = -1;
    for (int n = 0; n <= LATENCY_WINDOW && first < 0; n++) begin
      if (est !== previous) first = n;
      else tick();
    end
    check(first > 0, $sformatf("estimate did not change within %0d cycles", LATENCY_WINDOW));
    est_latency = first > 0 ? first : 1;
    check(est === itot_t'(est_pending), $sformatf(
          "o_est expected %0d seen %0d (%s)", est_pending, $signed(est), est_case));
    est_expect = est_pending;
    measuring  = 1'b0;
  endtask

  // Trims with every phase ON and distinct averages
  task automatic measure_trim_latency();
    int    first;
    int    last;
    trim_t previous [NPH];
    measuring = 1'b1;
    for (int p = 0; p < NPH; p++) avg[p] = ical_t'(1000 + 97 * p);
    ticks(4);
    for (int p = 0; p < NPH; p++) previous[p] = trim[p];
    share_hold = 1200;
    share_due  = cycle + 1;
    tick();
    first = -1;
    last  = -1;
    for (int n = 1; n <= LATENCY_WINDOW; n++) begin
      tick();
      for (int p = 0; p < NPH; p++) begin
        if (trim[p] !== previous[p]) begin
          if (first < 0) first = n;
          last = n;
        end
        previous[p] = trim[p];
      end
    end
    check(first > 0, $sformatf("trims did not change within %0d cycles", LATENCY_WINDOW));
    trim_latency = last > 0 ? last : 1;
    $display("processing time: trims %0d to %0d cycles, estimate %0d cycles", first, last,
             est_latency);
    for (int p = 0; p < NPH; p++) begin
      check(trim_of(p) == trim_pending[p], $sformatf(
            "o_trim[%0d] expected %0d seen %0d after update (%s)",
            p,
            trim_pending[p],
            trim_of(
                p
            ),
            trim_case
            ));
      trim_expect[p] = trim_pending[p];
    end
    measuring = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  task automatic run_updates(input int count);
    int target;
    target = updates + count;
    while (updates < target) tick();
    while (trim_due >= 0) tick();
  endtask

  task automatic random_segment(input int index);
    cfg_t c;
    c            = random_cfg();
    wild         = pick(0, 3) == 0;
    fast_gap_max = pick(0, 2) == 0 ? 0 : pick(500, 20000);
    trunc_rate   = pick(0, 2) == 0 ? 0 : pick(5, 300);

    // The first segments hold the corner settings
    case (index)
      0:       c.bal_lim = '0;
      1: begin
        c.bal_kp  = '1;
        c.bal_ki  = '1;
        c.bal_lim = '1;
        wild      = 1'b1;
      end
      2: begin
        fast_gap_max = 3000;
        trunc_rate   = 200;
      end
      3:       c.est_k = 5'(EST_K_MAX);
      default: ;
    endcase
    case (pick(
        0, 7
    ))
      0:       loop_state = LOOP_WAIT;
      1:       loop_state = LOOP_SS;
      2:       loop_state = LOOP_OFF;
      default: loop_state = LOOP_CLOSED;
    endcase
    apply_cfg(c);
    run_updates(pick(40, 140));
  endtask

  initial begin
    rst_n          = 1'b0;
    passed         = 0;
    failed         = 0;
    cycle          = 0;
    measuring      = 1'b0;
    trim_latency   = 1;
    est_latency    = 1;
    updates        = 0;
    est_updates    = 0;
    drift_updates  = 0;
    drift_sum_max  = 0;
    drift_trim_max = 0;
    resets         = 0;
    rail_stops     = 0;
    traffic        = 1'b0;
    wild           = 1'b0;
    drift          = 1'b0;
    drift_armed    = 1'b0;
    itot_drift     = 1'b0;
    share_drift    = 1'b0;
    trim_drift     = 1'b0;
    est_model      = 0;
    cfg_request    = 1'b0;
    fast_left      = 0;
    fast_gap_max   = 0;
    trunc_rate     = 0;
    share_prev     = 1'b0;
    last_share     = -1;
    load           = 6000;
    cfg            = base_cfg();
    period         = int'(cfg.period);
    usable         = cfg.populated;
    ready          = '0;
    rail_run       = 1'b1;
    force_low      = '0;
    truncated      = '0;
    output_skip    = '0;
    loop_state     = LOOP_WAIT;
    fast           = 1'b0;
    itot           = '0;
    share          = '0;
    avg            = '0;
    period_start   = '0;
    prearm         = '0;
    hold           = '0;
    itot_valid     = 1'b0;
    share_valid    = 1'b0;
    enable_prev    = '0;
    for (int p = 0; p < NPH; p++) begin
      offset[p]    = 0;
      wake_left[p] = 0;
      fall_left[p] = 0;
    end
    cov_integrate    = 0;
    cov_fast         = 0;
    cov_trunc        = 0;
    cov_ramp_in      = 0;
    cov_ramp_out     = 0;
    cov_idle         = 0;
    cov_err_sat      = 0;
    cov_lim          = 0;
    cov_lim_zero     = 0;
    cov_mean_two     = 0;
    cov_k16          = 0;
    cov_decay        = 0;
    cov_negative     = 0;
    cov_all_idle     = 0;
    cov_fast_before  = 0;
    cov_fast_after   = 0;
    cov_trunc_before = 0;
    cov_trunc_after  = 0;
    cov_auto         = 0;
    bank_changes     = $test$plusargs("bank_changes");
    if (!$value$plusargs("usable_drops=%d", usable_drops)) usable_drops = 1'b1;
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = -1;

    reset_unit(8);
    check(est === '0, "estimate not zero after reset");
    for (int p = 0; p < NPH; p++)
    check(trim[p] === '0, $sformatf("o_trim[%0d] not zero after reset", p));

    // Processing times
    measure_est_latency();
    cfg.bal_kp  = 16'd3000;
    cfg.bal_ki  = 16'd20000;
    cfg.bal_lim = 15'd4000;
    wait_all_on(20000);
    measure_trim_latency();

    // Random traffic in fixed and automatic mode
    for (int p = 0; p < NPH; p++) offset[p] = pick(-300, 300);
    traffic = 1'b1;
    for (int n = 0; n < SEGMENTS; n++) random_segment(n);

    // Reset in mid-traffic, at a random point of an update
    run_updates(pick(5, 20));
    ticks(pick(0, period));
    reset_unit(60);
    check(est === '0, "estimate not zero after reset in traffic");
    for (int p = 0; p < NPH; p++)
    check(trim[p] === '0, $sformatf("o_trim[%0d] not zero after reset in traffic", p));
    for (int n = 0; n < 6; n++) random_segment(n);

    // Rail stop and restart with every phase leaving the switching states
    apply_cfg(random_cfg());
    loop_state = LOOP_CLOSED;
    wild       = 1'b0;
    run_updates(60);
    rail_run = 1'b0;
    ticks(OFF_MIN_TICKS + 2000);
    rail_run = 1'b1;
    rail_stops++;
    run_updates(80);

    // Common-mode drift: eight phases at full weight, the quotient always rounds up
    begin
      cfg_t c;
      c            = base_cfg();
      c.bal_kp     = 16'(DRIFT_KP);
      c.bal_ki     = 16'(DRIFT_KI);
      c.bal_lim    = 15'(DRIFT_LIM);
      c.auto_mode  = 1'b0;
      loop_state   = LOOP_CLOSED;
      fast_gap_max = 0;
      trunc_rate   = 0;
      usable       = c.populated;
      apply_cfg(c);
      while (fast) tick();
      drift = 1'b1;
      reset_unit(60);
      wait_all_on(40000);
      run_updates(3);
      drift_armed = 1'b1;
      while (drift_updates < DRIFT_UPDATES) tick();
      drift_armed = 1'b0;
      drift       = 1'b0;
    end

    // Coverage of the cases above
    $display("updates %0d, estimates %0d, ON integrating %0d, fast %0d, truncated %0d", updates,
             est_updates, cov_integrate, cov_fast, cov_trunc);
    $display("RAMP_IN %0d, RAMP_OUT %0d, idle %0d, error saturated %0d, at limit %0d", cov_ramp_in,
             cov_ramp_out, cov_idle, cov_err_sat, cov_lim);
    $display("k=16 %0d, decays %0d, negative totals %0d, drift sum max %0d, trim max %0d", cov_k16,
             cov_decay, cov_negative, drift_sum_max, drift_trim_max);
    $display("automatic %0d, fast edges before %0d after %0d, truncations before %0d after %0d",
             cov_auto, cov_fast_before, cov_fast_after, cov_trunc_before, cov_trunc_after);
    check(cov_integrate > 0 && cov_fast > 0 && cov_trunc > 0, "coverage: ON phase cases");
    check(cov_ramp_in > 0 && cov_ramp_out > 0 && cov_idle > 0, "coverage: ramp and idle states");
    check(cov_err_sat > 0 && cov_lim > 0 && cov_lim_zero > 0, "coverage: saturation");
    check(cov_auto > 0 && cov_auto < updates && cov_mean_two > 0, "coverage: modes");
    check(cov_fast_before > 0 && cov_fast_after > 0 && cov_trunc_before > 0 && cov_trunc_after > 0,
          "coverage: strobe boundaries");
    check(cov_k16 > 0 && cov_decay > 0 && cov_negative > 0, "coverage: estimate");
    check(cov_all_idle > 0 && resets >= 2 && rail_stops > 0, "coverage: reset and rail stop");
    check(drift_updates == DRIFT_UPDATES, "drift case did not run to its end");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_phase_balance failed");
    $finish;
  end

endmodule
