// =============================================================================
// mrm_dpwm_checker.sv : DPWM slot, on-count and pulse checks inside mrm_top
// =============================================================================

module mrm_dpwm_checker
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
  import mrm_dpi_pkg::*;
  import mrm_tb_pkg::*;
(
    input logic                                     i_clk,
    input logic                                     i_rst_n,
    input cfg_t                                     i_cfg,
    input longint                                   i_cycle,
    input logic        [     NPH-1:0]               i_imon_valid,
    input imon_t       [     NPH-1:0]               i_imon_data,
    input pwm_e        [     NPH-1:0]               i_pwm,
    input logic        [     NPH-1:0]               i_phase_en,
    input logic        [     NPH-1:0]               i_ready_sync,
    input logic                                     i_duty_valid,
    input duty_t                                    i_duty,
    input loop_state_e                              i_loop_state,
    input logic                                     i_fast,
    input logic                                     i_ss_skip,
    input logic        [     NPH-1:0]               i_switching,
    input logic        [     NPH-1:0][PH_IDX_W-1:0] i_slot,
    input logic        [PH_CNT_W-1:0]               i_n_switching,
    input trim_t       [     NPH-1:0]               i_trim,
    input logic        [     NPH-1:0]               i_ramp,
    input logic        [     NPH-1:0]               i_ramp_in,
    input logic        [     NPH-1:0]               i_period_start,
    input logic                                     i_wrap,
    input logic        [     NPH-1:0]               i_truncate,
    input logic        [     NPH-1:0]               i_oc_hold,
    input logic        [     NPH-1:0]               i_drive_ok,
    input logic        [     NPH-1:0]               i_force_low,
    input logic                                     i_itot_valid,
    input itot_t                                    i_itot
);

  localparam int LAT_OC_MAX = 5;
  localparam int HIST = 18;

  // Rows of the period table (Block Specification, section 9.9)
  localparam int ROW_OUTPUT = 3;
  localparam int ROW_CARRIED = 6;
  localparam int ROW_COLLECT = 7;

  // Slot bias correction, Block Specification section 9.8
  localparam int BIAS_SHIFT = 12;
  localparam longint BIAS_ACC_LIM = longint'(1) << 22;
  localparam longint BIAS_CLIP = 128;

  // Statistics for the tests
  int unsigned offsets_checked = 0;
  int unsigned oncounts_checked = 0;
  int unsigned pulses_checked = 0;
  int unsigned periods_skipped = 0;
  int unsigned carried_pulses = 0;
  int unsigned carry_collects = 0;
  int unsigned output_rule_skips = 0;
  int unsigned oc_strobes = 0;
  int unsigned oc_checked = 0;

  function automatic bit in_reset();
    return i_rst_n !== 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // DPWM internals
  // ---------------------------------------------------------------------------
  int   dp_now           [NPH];
  int   on_now           [NPH];
  int   acc_now          [NPH];
  logic skip_now         [NPH];
  int   master_now;
  int   period_now;
  int   n_act_now;
  int   period_ahead_now;
  logic member_now       [NPH];
  int   slot_now         [NPH];
  logic output_skip_now  [NPH];

  assign master_now = int'(u_dpwm.master_cnt_r);
  assign period_now = int'(u_dpwm.period_r);
  assign n_act_now = int'(u_dpwm.n_act_r);
  assign period_ahead_now = int'(u_dpwm.period_ahead_r);

  for (genvar gp = 0; gp < NPH; gp++) begin : g_tap
    assign dp_now[gp] = int'(u_dpwm.g_chan[gp].u_chan.dp_r);
    assign on_now[gp] = int'(u_dpwm.g_chan[gp].u_chan.on_count_r);
    assign acc_now[gp] = int'(u_dpwm.g_chan[gp].u_chan.dither_acc_r);
    assign skip_now[gp] = u_dpwm.g_chan[gp].u_chan.skip_r;
    assign member_now[gp] = u_dpwm.switch_r[gp];
    assign output_skip_now[gp] = u_dpwm.o_output_skip[gp];
    assign slot_now[gp] = int'(u_dpwm.slot_r[gp]);
  end

  function automatic int slot_offset(input int j, input int period, input int n);
    if (n <= 0) return 0;
    return (2 * j * period + n) / (2 * n);
  endfunction

  // ---------------------------------------------------------------------------
  // Master period parameters, taken at the wrap
  // ---------------------------------------------------------------------------
  // The design may take these values in the wrap cycle or up to WRAP_LAG
  // cycles before it. The DPWM registers in the next cycle tell which set it
  // took. Set 0 is the wrap cycle itself.
  localparam int WRAP_LAG = 1;

  int             wrap_period_r;
  int             wrap_n_r;
  logic [NPH-1:0] wrap_switching_r;
  int             wrap_slot_r      [       NPH];
  bit             wrap_seen_r;
  bit             wrap_check_r;
  int             wrap_lag_max = 0;

  int             set_period       [WRAP_LAG+1];
  int             set_n            [WRAP_LAG+1];
  logic [NPH-1:0] set_switching    [WRAP_LAG+1];
  int             set_slot         [WRAP_LAG+1] [NPH];
  int             snap_period      [WRAP_LAG+1];
  int             snap_n           [WRAP_LAG+1];
  logic [NPH-1:0] snap_switching   [WRAP_LAG+1];
  int             snap_slot        [WRAP_LAG+1] [NPH];

  // History, entry k holds the value of k cycles ago
  int             hist_n_r         [1:WRAP_LAG];
  logic [NPH-1:0] hist_switching_r [1:WRAP_LAG];
  int             hist_slot_r      [1:WRAP_LAG] [NPH];

  always @(posedge i_clk) begin
    for (int k = WRAP_LAG; k > 1; k--) begin
      hist_n_r[k]         <= hist_n_r[k-1];
      hist_switching_r[k] <= hist_switching_r[k-1];
      for (int p = 0; p < NPH; p++) hist_slot_r[k][p] <= hist_slot_r[k-1][p];
    end
    hist_n_r[1]         <= int'(i_n_switching);
    hist_switching_r[1] <= i_switching;
    for (int p = 0; p < NPH; p++) hist_slot_r[1][p] <= int'(i_slot[p]);
  end

  // The period register is sampled 32 counts before the wrap, limited to its
  // range, and applied at the wrap
  localparam int PERIOD_SAMPLE_LEAD = 32;

  int period_sampled_r = 360;

  always @(posedge i_clk) begin
    if (in_reset()) begin
      period_sampled_r <= 360;
    end else if (master_now == period_now - PERIOD_SAMPLE_LEAD) begin
      period_sampled_r <= (int'(i_cfg.period) < 360) ? 360 :
          (int'(i_cfg.period) > 900) ? 900 : int'(i_cfg.period);
    end
  end

  always_comb begin
    set_period[0]    = period_sampled_r;
    set_n[0]         = int'(i_n_switching);
    set_switching[0] = i_switching;
    for (int p = 0; p < NPH; p++) set_slot[0][p] = int'(i_slot[p]);
    for (int k = 1; k <= WRAP_LAG; k++) begin
      set_period[k]    = period_sampled_r;
      set_n[k]         = hist_n_r[k];
      set_switching[k] = hist_switching_r[k];
      for (int p = 0; p < NPH; p++) set_slot[k][p] = hist_slot_r[k][p];
    end
  end

  function automatic bit offset_match(input int slot_index, input logic in_set, input int period,
                                      input int count);
    int offset;
    int delta;
    if (!in_set || period <= 0) return 0;
    offset = slot_offset(slot_index, period, count);
    delta  = (master_now - offset + period) % period;
    return delta == 0 || delta == 1;
  endfunction

  int             eff_period;
  int             eff_n;
  int             eff_offset [NPH];
  logic [NPH-1:0] offset_ok;

  // Around the wrap any set on trial is accepted
  always_comb begin
    eff_period = i_wrap ? set_period[0] : wrap_period_r;
    eff_n      = i_wrap ? set_n[0] : wrap_n_r;
    for (int p = 0; p < NPH; p++) begin
      eff_offset[p] = slot_offset(i_wrap ? set_slot[0][p] : wrap_slot_r[p], eff_period, eff_n);
      offset_ok[p]  = offset_match(wrap_slot_r[p], wrap_switching_r[p], wrap_period_r, wrap_n_r);
      for (int k = 0; k <= WRAP_LAG; k++) begin
        if (i_wrap && offset_match(set_slot[k][p], set_switching[k][p], set_period[k], set_n[k]))
          offset_ok[p] = 1'b1;
        if (wrap_check_r && offset_match(
                snap_slot[k][p], snap_switching[k][p], snap_period[k], snap_n[k]
            ))
          offset_ok[p] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pulse bookkeeping
  // ---------------------------------------------------------------------------
  pwm_e             prev_pwm_r   [NPH];
  int               high_len_r   [NPH];
  int               off_len_r    [NPH];
  logic   [NPH-1:0] seen_high_r;
  logic   [NPH-1:0] ready_prev_r;
  logic   [NPH-1:0] drive_prev_r;
  logic   [NPH-1:0] en_prev_r;
  longint           oc_due_r     [NPH];

  always @(posedge i_clk) begin
    for (int p = 0; p < NPH; p++) begin
      if (in_reset()) begin
        prev_pwm_r[p] <= PWM_TRI;
        high_len_r[p] <= 0;
        off_len_r[p]  <= 0;
        oc_due_r[p]   <= -1;
      end else begin
        prev_pwm_r[p] <= i_pwm[p];
        if (i_pwm[p] == PWM_HIGH) begin
          high_len_r[p] <= (prev_pwm_r[p] == PWM_HIGH) ? high_len_r[p] + 1 : 1;
          off_len_r[p]  <= 0;
        end else begin
          off_len_r[p] <= off_len_r[p] + 1;
        end
        if (i_imon_valid[p] && i_imon_data[p] >= i_cfg.oc_limit[p]) begin
          oc_due_r[p] <= i_cycle + LAT_OC_MAX;
          oc_strobes++;
        end
      end
    end
    if (in_reset()) begin
      seen_high_r  <= '0;
      ready_prev_r <= '0;
      drive_prev_r <= '0;
      en_prev_r    <= '0;
    end else begin
      for (int p = 0; p < NPH; p++) if (i_pwm[p] == PWM_HIGH) seen_high_r[p] <= 1'b1;
      ready_prev_r <= i_ready_sync;
      drive_prev_r <= i_drive_ok;
      en_prev_r    <= i_phase_en;
    end
  end

  // ---------------------------------------------------------------------------
  // Duty register, dp, on-count, dither and pulse width
  // ---------------------------------------------------------------------------
  int     duty_reg_r;
  int     duty_hist    [HIST];
  int     trim_hist    [ NPH] [HIST];
  int     dp_hist      [ NPH] [HIST];
  int     corr_hist    [ NPH] [HIST];
  longint bias_acc_r   [ NPH];
  int     chan_acc_r   [ NPH];
  longint last_start_r [ NPH];
  int     last_on_r    [ NPH];
  bit     last_real_r  [ NPH];
  int     pulse_on_r   [ NPH];
  longint pulse_start_r[ NPH];
  bit     pulse_wait_r [ NPH];
  bit     disturbed_r  [ NPH];
  bit     skipped_r    [ NPH];

  // Short-pulse carry, DCM flags and the period-table inputs of the cycle before
  int          carry_r      [NPH];
  bit          dcm_r        [NPH];
  bit          oc_hold_prev_r  [NPH];
  bit          ramp_in_prev_r  [NPH];
  bit          member_prev_r   [NPH];
  bit          launch_prev_r   [NPH];
  bit          ss_skip_prev_r;
  bit          skip_mode_prev_r;
  bit          skip_mode_prev2_r;
  loop_state_e loop_prev_r;

  // Ramp steps (Block Specification, section 8.6). The steps of a
  // total-current update hold from three cycles after its strobe, and the A
  // that a channel takes in cycle t is formed from the inputs of t - 2.
  localparam int STEP_HOLD_LAG = 3;
  localparam int STEP_FORM_LAG = 2;
  // A start of phase p takes the inputs of the latest cycle, 4 to 11 cycles
  // before it, in which the turn counter names p. The channel shows the Dp of
  // that cycle only at the start, so a step is paired with any dp of the
  // history and taken from that range, widened by STEP_ALIGN for the lag of
  // the step's own formation.
  localparam int STEP_AGE_MIN = 4;
  localparam int STEP_AGE_MAX = 11;
  localparam int STEP_ALIGN = 2;
  int     r_out_r;
  int     r_in_r;
  int     r_out_next_r;
  int     r_in_next_r;
  longint r_due_r;
  int     step_form_r [NPH] [STEP_FORM_LAG];
  int     step_hist   [NPH] [HIST];

  // Step of every phase from the inputs of this cycle. A phase takes its own
  // step in the switching set of the phase manager, and the counts behind the
  // step of the ON phases take only phases in the set of the master period.
  function automatic void ramp_steps_now(output int step[NPH]);
    int n_in;
    int n_out;
    int n_on;
    int on_step;
    n_in  = 0;
    n_out = 0;
    n_on  = 0;
    for (int p = 0; p < NPH; p++) begin
      if (!member_now[p] || !i_switching[p]) continue;
      if (i_ramp_in[p]) n_in++;
      else if (i_ramp[p]) n_out++;
      else n_on++;
    end
    on_step = mrm_ref_ramp_on(n_out, r_out_r, n_in, r_in_r, n_on);
    for (int p = 0; p < NPH; p++) begin
      if (!i_switching[p]) step[p] = 0;
      else if (i_ramp_in[p]) step[p] = r_in_r;
      else if (i_ramp[p]) step[p] = -r_out_r;
      else step[p] = on_step;
    end
  endfunction

  // First-start flag: a phase in RAMP_IN that has not started a period since
  // it was last outside the switching set of the master period
  bit fresh_r     [NPH];
  bit first_hist  [NPH] [HIST];

  function automatic bit skip_mode_now();
    return i_cfg.skip_en || (i_loop_state inside {LOOP_WAIT, LOOP_SS, LOOP_SS_CLOSED});
  endfunction

  // The carry is cleared after the cycle in which diode emulation is released,
  // a cycle with the loop OFF or the phase outside the switching set
  function automatic bit carry_clear_prev(input int p);
    return (!skip_mode_prev_r && skip_mode_prev2_r) || loop_prev_r == LOOP_OFF ||
        !member_prev_r[p];
  endfunction

  // The flag taken at a period start, which the clear of a phase that was not
  // switching in the cycle before overrides
  function automatic bit dcm_taken(input int p);
    return member_prev_r[p] && prev_pwm_r[p] == PWM_TRI;
  endfunction

  function automatic int member_mask(input bit prev);
    int mask;
    mask = 0;
    for (int q = 0; q < NPH; q++) if (prev ? member_prev_r[q] : member_now[q]) mask |= 1 << q;
    return mask;
  endfunction

  function automatic int clamp_dp(input int value);
    return (value < 0) ? 0 : (value > 65535) ? 65535 : value;
  endfunction

  // Floor of a quotient by a power of two, for either sign
  function automatic longint floor_shift(input longint value, input int shift);
    return (value >= 0) ? (value >> shift) : -((-value + (longint'(1) << shift) - 1) >> shift);
  endfunction

  function automatic longint clip_error(input longint value);
    return (value > BIAS_CLIP) ? BIAS_CLIP : (value < -BIAS_CLIP) ? -BIAS_CLIP : value;
  endfunction

  function automatic int bias_corr(input longint acc);
    return -int'(floor_shift(acc + (longint'(1) << (BIAS_SHIFT - 1)), BIAS_SHIFT));
  endfunction

  // Mean by the reciprocal table of the balance loop, zero for no values
  function automatic longint rcp_mean(input longint total, input int n);
    return (n >= 1) ? floor_shift(total * longint'((65536 + n / 2) / n) + 32768, 16) : 0;
  endfunction

  // Slot bias registers of this cycle
  longint bias_total_r;
  longint bias_mean_r;
  bit     track_r       [NPH];
  bit     moved_r       [NPH];
  bit     wrap_change_r;
  int     err_r         [NPH];
  bit     err_on_r      [NPH];
  int     err_late_r    [NPH];
  bit     err_late_on_r [NPH];
  int     err_mean_r;

  task automatic bias_reset();
    bias_total_r  = 0;
    bias_mean_r   = 0;
    wrap_change_r = 0;
    err_mean_r    = 0;
    for (int p = 0; p < NPH; p++) begin
      bias_acc_r[p]    = 0;
      track_r[p]       = 0;
      moved_r[p]       = 0;
      err_r[p]         = 0;
      err_on_r[p]      = 0;
      err_late_r[p]    = 0;
      err_late_on_r[p] = 0;
    end
  endtask

  function automatic bit bias_pending();
    return (period_ahead_now != period_now) || (int'(i_n_switching) != n_act_now);
  endfunction

  // Correction that an on-count computed in this cycle carries
  function automatic int bias_corr_now(input int p);
    if ((i_loop_state != LOOP_CLOSED) || !member_now[p] || bias_pending() || wrap_change_r)
      return 0;
    return bias_corr(bias_acc_r[slot_now[p]]);
  endfunction

  // Registers of the next cycle from the values of this cycle
  task automatic bias_step();
    bit     closed;
    bit     pending;
    bit     last;
    bit     hit;
    bit     stop;
    bit     on_now;
    longint total;
    int     count;
    longint sum;
    longint next_acc[NPH];
    closed  = (i_loop_state == LOOP_CLOSED);
    pending = bias_pending();
    last    = (master_now == period_now - 1);

    for (int j = 0; j < NPH; j++) begin
      sum = bias_acc_r[j];
      for (int p = 0; p < NPH; p++)
      if (err_late_on_r[p] && member_now[p] && (slot_now[p] == j))
        sum += err_late_r[p] - err_mean_r;
      if ((master_now == 4) && (j < n_act_now)) sum -= bias_mean_r;
      if (sum > BIAS_ACC_LIM - 1) sum = BIAS_ACC_LIM - 1;
      if (sum < -BIAS_ACC_LIM) sum = -BIAS_ACC_LIM;
      if (!closed || wrap_change_r || (j >= n_act_now)) sum = 0;
      next_acc[j] = sum;
    end
    if (master_now == 3) bias_mean_r = rcp_mean(bias_total_r, n_act_now);
    if (master_now == 2) begin
      bias_total_r = 0;
      for (int j = 0; j < n_act_now; j++) bias_total_r += bias_acc_r[j];
    end

    total = 0;
    count = 0;
    for (int p = 0; p < NPH; p++) begin
      if (err_on_r[p]) begin
        total += err_r[p];
        count++;
      end
    end
    err_mean_r = int'(rcp_mean(total, count));
    for (int p = 0; p < NPH; p++) begin
      err_late_r[p]    = err_r[p];
      err_late_on_r[p] = err_on_r[p];
    end

    for (int p = 0; p < NPH; p++) begin
      hit = member_now[p] && (n_act_now > 0) &&
          (master_now == slot_offset(slot_now[p], period_now, n_act_now));
      stop = !closed || i_fast || !member_now[p] || pending || moved_r[p] ||
          (hit && !i_period_start[p]);
      on_now = track_r[p] && !stop && !i_ramp[p] && (dp_now[p] != 0) && (dp_now[p] != 65535);
      track_r[p] = !stop && (track_r[p] || i_period_start[p]);
      err_r[p] = int'(clip_error(longint'(dp_now[p]) - longint'(duty_reg_r) - longint'(i_trim[p])));
      err_on_r[p] = on_now;
    end
    for (int p = 0; p < NPH; p++) begin
      moved_r[p] = last && (pending || (i_switching[p] != member_now[p]) ||
                            (int'(i_slot[p]) != slot_now[p]));
    end
    wrap_change_r = last && pending;
    for (int j = 0; j < NPH; j++) bias_acc_r[j] = next_acc[j];
  endtask

  always @(posedge i_clk) begin : dpwm_model
    longint c;
    int on;
    int acc_out;
    int skipped;
    int model_offset;
    bit found;
    bit disturb;
    bit dup;
    int tried_dp[$];
    int tried_step[$];
    bit tried_first[$];
    bit forced;
    int periods[WRAP_LAG+2];
    bit hold_opt[2];
    bit open_opt[2];
    bit rule_opt[2];
    int dcm_mask;
    int carry_out;
    int row;

    c = i_cycle;
    if (in_reset()) begin
      duty_reg_r  = 0;
      wrap_seen_r = 0;
      bias_reset();
      wrap_check_r = 0;
      for (int k = 0; k < HIST; k++) begin
        duty_hist[k] = 0;
      end
      for (int p = 0; p < NPH; p++) begin
        for (int k = 0; k < HIST; k++) begin
          trim_hist[p][k] = 0;
          dp_hist[p][k]   = 0;
          corr_hist[p][k] = 0;
        end
        chan_acc_r[p]    = 0;
        last_start_r[p]  = -1;
        last_real_r[p]   = 0;
        pulse_wait_r[p]  = 0;
        disturbed_r[p]   = 0;
        skipped_r[p]     = 0;
        carry_r[p]        = 0;
        dcm_r[p]          = 0;
        oc_hold_prev_r[p] = 0;
        ramp_in_prev_r[p] = 0;
        member_prev_r[p]  = 0;
        launch_prev_r[p]  = 0;
      end
      ss_skip_prev_r    = 0;
      skip_mode_prev_r  = 0;
      skip_mode_prev2_r = 0;
      loop_prev_r       = LOOP_OFF;
      r_out_r           = 0;
      r_in_r            = 0;
      r_due_r           = -1;
      for (int p = 0; p < NPH; p++) begin
        for (int k = 0; k < STEP_FORM_LAG; k++) step_form_r[p][k] = 0;
        for (int k = 0; k < HIST; k++) begin
          step_hist[p][k]  = 0;
          first_hist[p][k] = 0;
        end
        fresh_r[p] = 1;
      end
    end else begin
      // Histories, newest first
      for (int k = HIST - 1; k > 0; k--) begin
        duty_hist[k] = duty_hist[k-1];
        for (int p = 0; p < NPH; p++) begin
          trim_hist[p][k] = trim_hist[p][k-1];
          corr_hist[p][k] = corr_hist[p][k-1];
        end
      end
      duty_hist[0] = duty_reg_r;

      // Ramp steps: hold the steps due now, take a new update, then form A
      if (r_due_r >= 0 && c >= r_due_r) begin
        r_out_r = r_out_next_r;
        r_in_r  = r_in_next_r;
        r_due_r = -1;
      end
      if (i_itot_valid) begin
        mrm_ref_ramp_steps(int'(i_itot), int'(i_n_switching), r_out_next_r, r_in_next_r);
        r_due_r = c + STEP_HOLD_LAG;
      end
      begin
        int step_now[NPH];
        ramp_steps_now(step_now);
        for (int p = 0; p < NPH; p++) begin
          for (int k = HIST - 1; k > 0; k--) begin
            step_hist[p][k]  = step_hist[p][k-1];
            first_hist[p][k] = first_hist[p][k-1];
          end
          step_hist[p][0]  = step_form_r[p][STEP_FORM_LAG-1];
          first_hist[p][0] = i_ramp_in[p] && fresh_r[p];
          for (int k = STEP_FORM_LAG - 1; k > 0; k--) step_form_r[p][k] = step_form_r[p][k-1];
          step_form_r[p][0] = step_now[p];
        end
      end
      for (int p = 0; p < NPH; p++) begin
        trim_hist[p][0] = int'(i_trim[p]);
        corr_hist[p][0] = bias_corr_now(p);
      end
      for (int j = 0; j < NPH; j++) begin
        if (longint'(u_dpwm.bias_acc_r[j]) == bias_acc_r[j]) pass_n(1);
        else
          check(0, $sformatf(
                "slot %0d bias integrator %0d, model %0d", j, u_dpwm.bias_acc_r[j], bias_acc_r[j]));
      end
      bias_step();
      // The duty copy follows D, which the compensator clears in OFF
      if (i_loop_state == LOOP_OFF) duty_reg_r = 0;
      else if (i_duty_valid) duty_reg_r = int'(i_duty);

      // Period register and count latched at the wrap
      if (wrap_check_r) begin
        found = 0;
        for (int k = 0; k <= WRAP_LAG && !found; k++) begin
          if (period_now == snap_period[k] && n_act_now == snap_n[k]) begin
            found            = 1;
            wrap_period_r    = snap_period[k];
            wrap_n_r         = snap_n[k];
            wrap_switching_r = snap_switching[k];
            for (int p = 0; p < NPH; p++) wrap_slot_r[p] = snap_slot[k][p];
            if (k > wrap_lag_max) wrap_lag_max = k;
          end
        end
        check(found, $sformatf(
              "DPWM period %0d count %0d, PERIOD and count at the wrap %0d/%0d, %0d cycles before %0d/%0d",
              period_now,
              n_act_now,
              snap_period[0],
              snap_n[0],
              WRAP_LAG,
              snap_period[WRAP_LAG],
              snap_n[WRAP_LAG]
              ));
        for (int p = 0; p < NPH; p++) begin
          if (wrap_switching_r[p]) begin
            model_offset = mrm_ref_slot_offset(wrap_slot_r[p], wrap_period_r, wrap_n_r);
            check(model_offset == slot_offset(wrap_slot_r[p], wrap_period_r, wrap_n_r), $sformatf(
                  "slot %0d offset %0d, model %0d (P %0d N %0d)",
                  wrap_slot_r[p],
                  slot_offset(
                      wrap_slot_r[p], wrap_period_r, wrap_n_r
                  ),
                  model_offset,
                  wrap_period_r,
                  wrap_n_r
                  ));
          end else begin
            chan_acc_r[p] = 0;
          end
        end
        wrap_check_r = 0;
      end
      if (i_wrap) begin
        check(master_now == 0, "o_wrap with a non-zero master count");
        for (int k = 0; k <= WRAP_LAG; k++) begin
          snap_period[k]    = set_period[k];
          snap_n[k]         = set_n[k];
          snap_switching[k] = set_switching[k];
          for (int p = 0; p < NPH; p++) snap_slot[k][p] = set_slot[k][p];
        end
        wrap_period_r    = set_period[0];
        wrap_n_r         = set_n[0];
        wrap_switching_r = set_switching[0];
        for (int p = 0; p < NPH; p++) wrap_slot_r[p] = set_slot[0][p];
        wrap_seen_r  = 1;
        wrap_check_r = 1;
      end

      for (int p = 0; p < NPH; p++) begin
        disturb = i_fast || i_truncate[p] || i_oc_hold[p] || i_force_low[p] || !i_drive_ok[p] ||
                  (i_loop_state == LOOP_SS && i_ss_skip) || !i_phase_en[p];
        if (disturb) disturbed_r[p] = 1;

        // dp from a recent duty, bias correction and trim
        if (dp_now[p] != dp_hist[p][0]) begin
          found = 0;
          for (int i = 0; i < HIST && !found; i++)
          for (int j = 0; j < HIST && !found; j++)
          if (clamp_dp(duty_hist[i] + corr_hist[p][i] + trim_hist[p][j]) == dp_now[p]) found = 1;
          check(found, $sformatf(
                "phase %0d dp %0d matches no duty, correction and trim of the last %0d cycles",
                p,
                dp_now[p],
                HIST
                ));
        end
        for (int k = HIST - 1; k > 0; k--) dp_hist[p][k] = dp_hist[p][k-1];
        dp_hist[p][0] = dp_now[p];

        // Period start: the channel registers show the new period in the same cycle
        if (i_period_start[p]) begin
          if (wrap_seen_r) begin
            offsets_checked++;
            if (last_real_r[p] && last_start_r[p] >= 0)
              check(c - last_start_r[p] >= longint'(last_on_r[p] + int'(i_cfg.min_off)), $sformatf(
                    "phase %0d period start %0d counts after the last, on %0d",
                    p,
                    c - last_start_r[p],
                    last_on_r[p]
                    ));
          end
          // Period-table inputs from the cycle before the start, or from the
          // start cycle itself where a register stage moves them by one
          hold_opt[0] = oc_hold_prev_r[p];
          hold_opt[1] = i_oc_hold[p];
          open_opt[0] = loop_prev_r == LOOP_SS && ss_skip_prev_r;
          open_opt[1] = i_loop_state == LOOP_SS && i_ss_skip;
          dcm_mask    = 0;
          for (int q = 0; q < NPH; q++)
          if (q == p ? dcm_taken(p) : dcm_r[q]) dcm_mask |= 1 << q;
          rule_opt[0] = mrm_ref_output_rule(int'(skip_mode_prev_r), int'(loop_prev_r),
                                            int'(ss_skip_prev_r), int'(ramp_in_prev_r[p]),
                                            member_mask(1), dcm_mask) != 0;
          rule_opt[1] = mrm_ref_output_rule(int'(skip_mode_now()), int'(i_loop_state),
                                            int'(i_ss_skip), int'(i_ramp_in[p]), member_mask(0),
                                            dcm_mask) != 0;
          forced      = hold_opt[0] || hold_opt[1] || open_opt[0] || open_opt[1] ||
              rule_opt[0] || rule_opt[1];
          found       = 0;
          on          = 0;
          skipped     = 0;
          carry_out   = carry_r[p];
          row         = 0;

          // Candidates over the dp, ramp step and period of the last HIST cycles.
          // The rows are the same with diode emulation on or off.
          periods[0] = period_now;
          for (int k = 0; k <= WRAP_LAG; k++)
          periods[k+1] = i_wrap ? set_period[k] : wrap_check_r ? snap_period[k] : period_now;
          tried_dp.delete();
          tried_step.delete();
          tried_first.delete();
          for (int k = 0; k < HIST && !found; k++) begin
            for (int a = STEP_AGE_MIN - STEP_ALIGN; a <= STEP_AGE_MAX + STEP_ALIGN && !found; a++) begin
              if (a < 0 || a >= HIST) continue;
              dup = 0;
              foreach (tried_dp[m])
              if (tried_dp[m] == dp_hist[p][k] && tried_step[m] == step_hist[p][a] &&
                  tried_first[m] == first_hist[p][a])
                dup = 1;
              if (dup) continue;
              tried_dp.push_back(dp_hist[p][k]);
              tried_step.push_back(step_hist[p][a]);
              tried_first.push_back(first_hist[p][a]);
              for (int q = 0; q < WRAP_LAG + 2 && !found; q++) begin
                if (q > 0 && periods[q] == periods[0]) continue;
                for (int v = 0; v < 8 && !found; v++) begin
                  on = mrm_ref_pulse(
                    dp_hist[p][k],
                    periods[q],
                    int'(first_hist[p][a]),
                    step_hist[p][a],
                    chan_acc_r[p],
                    carry_r[p],
                    int'(i_cfg.min_on),
                    int'(i_cfg.min_off),
                    int'(hold_opt[v%2]),
                    int'(open_opt[(v/2)%2]),
                    int'(rule_opt[v/4]),
                    acc_out,
                    carry_out,
                    skipped,
                    row
                  );
                  found = acc_now[p] == acc_out && int'(skip_now[p]) == skipped &&
                      (skipped != 0 || on_now[p] == on) &&
                      output_skip_now[p] == (row == ROW_OUTPUT);
                end
              end
            end
          end
          check(found, $sformatf(
                "phase %0d period start: on %0d acc %0d skip %0b output skip %0b, model on %0d acc %0d skip %0d row %0d (dp %0d step %0d acc in %0d carry %0d P %0d hold %0b%0b open %0b%0b rule %0b%0b, DCM 0x%0h, set 0x%0h/0x%0h, RAMP_IN %0b%0b, loop %0d/%0d, ss_skip %0b%0b)",
                p,
                on_now[p],
                acc_now[p],
                skip_now[p],
                output_skip_now[p],
                on,
                acc_out,
                skipped,
                row,
                dp_hist[p][0],
                step_hist[p][0],
                chan_acc_r[p],
                carry_r[p],
                period_now,
                hold_opt[0],
                hold_opt[1],
                open_opt[0],
                open_opt[1],
                rule_opt[0],
                rule_opt[1],
                dcm_mask,
                member_mask(1),
                member_mask(0),
                ramp_in_prev_r[p],
                i_ramp_in[p],
                loop_prev_r,
                i_loop_state,
                ss_skip_prev_r,
                i_ss_skip
                ));
          if (!found) begin
            string steps;
            steps = "";
            for (int k = 0; k < HIST; k++)
            steps = {steps, $sformatf(" %0d/%0d/%0d", dp_hist[p][k], step_hist[p][k], first_hist[p][k])};
            note($sformatf("phase %0d dp/step/first over the last %0d cycles, newest first:%s", p,
                           HIST, steps));
          end
          if (found) begin
            carry_r[p] = carry_out;
            if (row == ROW_CARRIED) carried_pulses++;
            if (row == ROW_COLLECT) carry_collects++;
            if (row == ROW_OUTPUT) output_rule_skips++;
          end
          oncounts_checked++;
          chan_acc_r[p] = acc_now[p];
          skipped_r[p]  = skip_now[p];
          if (skipped_r[p]) periods_skipped++;
          last_on_r[p]     = on_now[p];
          last_real_r[p]   = !skipped_r[p];
          pulse_on_r[p]    = on_now[p];
          pulse_start_r[p] = c;
          pulse_wait_r[p]  = !skipped_r[p];
          last_start_r[p]  = c;
          // The channel already acts on the fast path, a forced low or a withdrawn
          // drive in the cycle before the start is seen, because that cycle launches
          // the period. A fast-path pulse taken there uses up the period at MIN_ON.
          disturbed_r[p]   = disturb || launch_prev_r[p] ||
              (found ? row == 1 || row == 2 : forced);
        end

        // Pulse width against the on-count, HIGH from the period start or one cycle later
        if (pulse_wait_r[p] && !disturbed_r[p]) begin
          if (i_pwm[p] == PWM_HIGH && prev_pwm_r[p] != PWM_HIGH && c > pulse_start_r[p] + 1) begin
            check(
                0, $sformatf(
                "phase %0d pulse starts %0d cycles after its period start", p, c - pulse_start_r[p]
                ));
            pulse_wait_r[p] = 0;
          end else if (i_pwm[p] != PWM_HIGH && prev_pwm_r[p] == PWM_HIGH &&
                       c > pulse_start_r[p]) begin
            check(high_len_r[p] == pulse_on_r[p], $sformatf(
                  "phase %0d pulse of %0d counts, on-count %0d", p, high_len_r[p], pulse_on_r[p]));
            pulses_checked++;
            pulse_wait_r[p] = 0;
          end else if (i_pwm[p] != PWM_HIGH && prev_pwm_r[p] != PWM_HIGH &&
                       c > pulse_start_r[p]) begin
            check(0, $sformatf(
                  "phase %0d no pulse after its period start (on %0d)", p, pulse_on_r[p]));
            pulse_wait_r[p] = 0;
          end
        end
        if (skipped_r[p] && !disturbed_r[p] && i_pwm[p] == PWM_HIGH) begin
          check(0, $sformatf("phase %0d HIGH in a skipped period", p));
          skipped_r[p] = 0;
        end
        if (output_skip_now[p] && !i_period_start[p])
          check(0, $sformatf("phase %0d output-rule skip outside a period start", p));
      end

      // Carry clear, DCM flags and the inputs of this cycle for the next one
      for (int p = 0; p < NPH; p++) begin
        if (carry_clear_prev(p)) carry_r[p] = 0;
        if (!member_now[p]) fresh_r[p] = 1;
        else if (i_period_start[p]) fresh_r[p] = 0;
        if (!member_now[p]) dcm_r[p] = 0;
        else if (i_period_start[p]) dcm_r[p] = dcm_taken(p);
        oc_hold_prev_r[p] = i_oc_hold[p];
        ramp_in_prev_r[p] = i_ramp_in[p];
        member_prev_r[p]  = member_now[p];
        launch_prev_r[p]  = i_fast || i_force_low[p] || !i_drive_ok[p];
      end
      ss_skip_prev_r    = i_ss_skip;
      skip_mode_prev2_r = skip_mode_prev_r;
      skip_mode_prev_r  = skip_mode_now();
      loop_prev_r       = i_loop_state;
    end
  end

  // ---------------------------------------------------------------------------
  // Per-phase invariants
  // ---------------------------------------------------------------------------
  for (genvar gp = 0; gp < NPH; gp++) begin : g_phase
    logic ended_high;
    logic rose_high;
    logic left_tri;
    logic withdrawn;
    logic oc_now;
    logic start_now;

    assign ended_high = prev_pwm_r[gp] == PWM_HIGH && i_pwm[gp] != PWM_HIGH;
    assign rose_high  = prev_pwm_r[gp] != PWM_HIGH && i_pwm[gp] == PWM_HIGH && seen_high_r[gp];
    assign left_tri   = prev_pwm_r[gp] == PWM_TRI && i_pwm[gp] != PWM_TRI;
    assign withdrawn  = !drive_prev_r[gp] || !i_drive_ok[gp] || !en_prev_r[gp];
    assign oc_now     = oc_due_r[gp] == i_cycle && i_truncate[gp];
    assign start_now  = i_period_start[gp] && wrap_seen_r;

    always @(posedge i_clk) begin
      if (!in_reset()) begin
        if (ended_high && (high_len_r[gp] >= int'(i_cfg.min_on) || withdrawn)) pass_n(1);
        if (rose_high && off_len_r[gp] >= int'(i_cfg.min_off)) pass_n(1);
        if (left_tri && ready_prev_r[gp]) pass_n(1);
        if (oc_now) oc_checked++;
        if (oc_now && (i_pwm[gp] != PWM_HIGH || high_len_r[gp] < int'(i_cfg.min_on))) pass_n(1);
        if (start_now && offset_ok[gp]) pass_n(1);
      end
    end

`ifndef SYNTHESIS
    a_min_on :
    assert property (@(posedge i_clk) disable iff (in_reset())
        ended_high |-> high_len_r[gp] >= int'(i_cfg.min_on) || withdrawn)
    else
      check(0, $sformatf(
            "phase %0d HIGH for %0d counts, MIN_ON %0d", gp, high_len_r[gp], i_cfg.min_on));

    a_min_off :
    assert property (@(posedge i_clk) disable iff (in_reset())
        rose_high |-> off_len_r[gp] >= int'(i_cfg.min_off))
    else
      check(0, $sformatf(
            "phase %0d HIGH again after %0d counts, MIN_OFF %0d", gp, off_len_r[gp], i_cfg.min_off
            ));

    a_tri_exit :
    assert property (@(posedge i_clk) disable iff (in_reset()) left_tri |-> ready_prev_r[gp])
    else check(0, $sformatf("phase %0d left TRI without synchronized ready", gp));

    // A pulse that started after the strobe may still be inside its MIN_ON
    a_oc_latency :
    assert property (@(posedge i_clk) disable iff (in_reset())
        oc_now |-> i_pwm[gp] != PWM_HIGH || high_len_r[gp] < int'(i_cfg.min_on))
    else
      check(0, $sformatf(
            "phase %0d still HIGH %0d cycles after an overcurrent strobe", gp, LAT_OC_MAX));

    a_slot_offset :
    assert property (@(posedge i_clk) disable iff (in_reset()) start_now |-> offset_ok[gp])
    else
      check(0, $sformatf(
            "phase %0d period start at count %0d, slot offset %0d (P %0d N %0d)",
            gp,
            master_now,
            eff_offset[gp],
            eff_period,
            eff_n
            ));
`endif
  end

endmodule
