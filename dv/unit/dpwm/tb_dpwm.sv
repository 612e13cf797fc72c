// =============================================================================
// tb_dpwm.sv : self-checking unit testbench of the DPWM
// =============================================================================

module tb_dpwm;

  import mrm_pkg::*;
  import mrm_reg_pkg::*;

  // The period register is sampled this many counts before the wrap
  localparam int PERIOD_LEAD = 32;
  localparam int DUTY_AGE = 16;
  localparam int HIST = 32;
  localparam int LONG_AGO = 1 << 20;
  localparam int REPORT_MAX = 10;

  // Slot bias correction, Block Specification section 9.8
  localparam int BIAS_SHIFT = 12;
  localparam longint BIAS_ACC_LIM = longint'(1) << 22;
  localparam longint BIAS_CLIP = 128;
  localparam int BIAS_TOL = 3;
  localparam int BIAS_LOST_MAX = 64;
  localparam int BIAS_LOST_STEP = 200;

  // ---------------------------------------------------------------------------
  // Checks and coverage items
  // ---------------------------------------------------------------------------
  typedef enum int {
    E_COUNT,
    E_WRAP,
    E_LATCH,
    E_PWM,
    E_START,
    E_TRUNC_PULSE,
    E_ON_COUNT,
    E_SKIP,
    E_DITHER,
    E_DP_AGE,
    E_ENCODING,
    E_MIN_ON,
    E_MIN_OFF,
    E_NO_DRIVE,
    E_OFFSET,
    E_SPACING,
    E_PULSE_LEN,
    E_TRUNC_LATENCY,
    E_OC_REHIGH,
    E_SKIP_LOW,
    E_EARLY_TRI,
    E_FAST_RISE,
    E_BIAS,
    E_CARRY,
    E_OUTPUT_SKIP,
    E_CHARGE,
    E_RAMP,
    E_FORCED_TRI,
    E_N
  } check_e;

  typedef enum int {
    C_START,
    C_CARRY,
    C_N_CHANGE,
    C_P_CHANGE,
    C_SPAN_CHANGE,
    C_WAIT,
    C_FORCED_CARRY,
    C_CAP,
    C_CLAMP_LOW,
    C_CLAMP_HIGH,
    C_SKIP_SHORT,
    C_SKIP_SS,
    C_SKIP_OC,
    C_TRUNC,
    C_ZC_TRI,
    C_SKIP_TRI,
    C_FAST_RISE,
    C_FAST_BLOCKED,
    C_FAST_END,
    C_WITHDRAWN,
    C_FORCE_LOW,
    C_BIAS,
    C_BIAS_RUN,
    C_BIAS_WAIT,
    C_CARRY_ADD,
    C_CARRY_FIRE,
    C_CARRY_CLEAR_RELEASE,
    C_CARRY_CLEAR_OFF,
    C_CARRY_CLEAR_MEMBER,
    C_RULE_SKIP,
    C_RULE_OVER_CARRY,
    C_RULE_OVER_PULSE,
    C_RULE_BLOCKED_CCM,
    C_RULE_RAMP_IN,
    C_OPEN_HOLDS_CARRY,
    C_FORCED_SKIP_LOW,
    C_RAMP_IN_STEP,
    C_RAMP_OUT_STEP,
    C_RAMP_ON_STEP,
    C_RAMP_NO_ON,
    C_RAMP_SAT,
    C_RAMP_CUT,
    C_RAMP_AMBIGUOUS,
    C_RAMP_HALF,
    C_N
  } cover_e;

  string check_name[E_N] = '{
      "master count",
      "wrap",
      "period latch",
      "pwm output",
      "period start",
      "truncated pulse",
      "on-count",
      "skip flag",
      "dither accumulator",
      "duty age",
      "encoding",
      "min on",
      "min off",
      "drive allowed",
      "slot offset",
      "start spacing",
      "pulse length",
      "truncation latency",
      "high after overcurrent",
      "skip-mode low",
      "early tri",
      "fast rise",
      "slot bias",
      "short-pulse carry",
      "output-rule skip",
      "charge sweep",
      "ramp step",
      "skipped period tri in forced conduction"
  };

  string cover_name[C_N] = '{
      "starts",
      "dither carries",
      "N changes",
      "P changes",
      "pulses across a change",
      "spacing waits",
      "carried in forced conduction",
      "capped at P-MIN_OFF",
      "Dp clamped low",
      "Dp clamped high",
      "short skips",
      "soft-start skips",
      "overcurrent skips",
      "truncations",
      "tri after zero cross",
      "tri skipped periods",
      "fast rises",
      "fast blocked after truncation",
      "fast ends",
      "withdrawn pulses",
      "forced low",
      "bias corrections",
      "bias integrations",
      "bias waits for a start",
      "carry collects",
      "carry fires MIN_ON",
      "carry cleared at released",
      "carry cleared with the loop off",
      "carry cleared outside the set",
      "output-rule skips",
      "output rule over a due carry",
      "output rule over a full pulse",
      "output rule off in conduction",
      "output rule exempt in RAMP_IN",
      "open-ramp skip holds the carry",
      "skipped periods low in forced conduction",
      "RAMP_IN steps",
      "RAMP_OUT steps",
      "ON steps against a ramp",
      "ramps with no phase ON",
      "ramp steps at their limit",
      "products cut at zero",
      "starts with two ramp candidates",
      "halved first starts"
  };

  int err_count[E_N];
  int cover_count[C_N];
  int passed;
  int failed;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic clk;
  logic running;
  logic rst_n;
  cfg_t cfg;
  logic duty_valid;
  duty_t duty;
  loop_state_e loop_state;
  logic fast;
  logic ss_skip;
  logic [NPH-1:0] switching;
  logic [NPH-1:0][PH_IDX_W-1:0] slot;
  logic [PH_CNT_W-1:0] n_switching;
  trim_t [NPH-1:0] trim;
  logic [NPH-1:0] ramp;
  logic [NPH-1:0] ramp_in;
  logic itot_valid;
  itot_t itot;
  logic [NPH-1:0] drive_ok;
  logic [NPH-1:0] truncate;
  logic [NPH-1:0] oc_hold;
  logic [NPH-1:0] force_low;
  logic [NPH-1:0] zc;
  pwm_e [NPH-1:0] pwm;
  logic [NPH-1:0] period_start;
  logic [NPH-1:0] truncated;
  logic [NPH-1:0] output_skip;
  logic wrap;

  // The clock stops after the summary, so that it is the last line printed
  initial begin
    clk = 1'b0;
    running = 1'b1;
    while (running) #5 clk = ~clk;
  end

  mrm_dpwm dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg         (cfg),
      .i_duty_valid  (duty_valid),
      .i_duty        (duty),
      .i_loop_state  (loop_state),
      .i_fast        (fast),
      .i_ss_skip     (ss_skip),
      .i_switching   (switching),
      .i_slot        (slot),
      .i_n_switching (n_switching),
      .i_trim        (trim),
      .i_ramp        (ramp),
      .i_ramp_in     (ramp_in),
      .i_itot_valid  (itot_valid),
      .i_itot        (itot),
      .i_drive_ok    (drive_ok),
      .i_truncate    (truncate),
      .i_oc_hold     (oc_hold),
      .i_force_low   (force_low),
      .i_zc          (zc),
      .o_pwm         (pwm),
      .o_period_start(period_start),
      .o_truncated   (truncated),
      .o_output_skip (output_skip),
      .o_wrap        (wrap)
  );

  // Internal registers of each channel
  duty_t                tap_dp   [NPH];
  period_t              tap_on   [NPH];
  duty_t                tap_acc  [NPH];
  logic                 tap_skip [NPH];
  logic    [MINT_W-1:0] tap_carry[NPH];

  for (genvar p = 0; p < NPH; p++) begin : g_tap
    assign tap_dp[p]    = dut.g_chan[p].u_chan.dp_r;
    assign tap_on[p]    = dut.g_chan[p].u_chan.on_count_r;
    assign tap_acc[p]   = dut.g_chan[p].u_chan.dither_acc_r;
    assign tap_skip[p]  = dut.g_chan[p].u_chan.skip_r;
    assign tap_carry[p] = dut.g_chan[p].u_chan.short_carry_r;
  end

  // ---------------------------------------------------------------------------
  // Reporting
  // ---------------------------------------------------------------------------
  int cyc;

  function automatic void fail(check_e c, int p, string msg);
    if (err_count[c] < REPORT_MAX) begin
      $display("ERROR cycle %0d phase %0d %s: %s", cyc, p, check_name[c], msg);
    end
    err_count[c]++;
  endfunction

  function automatic int min_int(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int max_int(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // Slot offset round(j P / N), halves up, by plain division
  function automatic int offset_ref(int j, int per, int n);
    return (2 * j * per + n) / (2 * n);
  endfunction

  function automatic int clamp_dp(int d, int t);
    return min_int(max_int(d + t, 0), 65535);
  endfunction

  function automatic int clamp_period(int v);
    return min_int(max_int(v, PERIOD_MIN), PERIOD_MAX);
  endfunction

  // Floor of a quotient by a power of two, for either sign
  function automatic longint floor_shift(longint value, int shift);
    return (value >= 0) ? (value >> shift) : -((-value + (longint'(1) << shift) - 1) >> shift);
  endfunction

  function automatic longint clip_error(longint value);
    return (value > BIAS_CLIP) ? BIAS_CLIP : (value < -BIAS_CLIP) ? -BIAS_CLIP : value;
  endfunction

  function automatic int bias_corr(longint acc);
    return -int'(floor_shift(acc + (longint'(1) << (BIAS_SHIFT - 1)), BIAS_SHIFT));
  endfunction

  // Mean by the reciprocal table of the balance loop, zero for no values
  function automatic longint rcp_mean(longint total, int n);
    return (n >= 1) ? floor_shift(total * longint'((65536 + n / 2) / n) + 32768, 16) : 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Inputs of the previous cycle, as the design sampled them
  // ---------------------------------------------------------------------------
  logic                                     q_rst_n;
  cfg_t                                     q_cfg;
  logic                                     q_duty_valid;
  duty_t                                    q_duty;
  logic                                     q_fast;
  logic                                     q_ss_skip;
  logic                                     q_skip_mode;
  logic                                     qq_skip_mode;
  loop_state_e                              q_loop_state;
  logic        [     NPH-1:0]               q_ramp;
  logic        [     NPH-1:0]               q_ramp_in;
  logic                                     q_itot_valid;
  itot_t                                    q_itot;
  logic        [     NPH-1:0]               q_switching;
  logic        [     NPH-1:0][PH_IDX_W-1:0] q_slot;
  logic        [PH_CNT_W-1:0]               q_n_switching;
  logic        [     NPH-1:0]               q_drive_ok;
  logic        [     NPH-1:0]               q_truncate;
  logic        [     NPH-1:0]               q_oc_hold;
  logic        [     NPH-1:0]               q_force_low;
  logic        [     NPH-1:0]               q_zc;

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  int                                       m_cnt;
  int                                       m_per;
  int                                       m_per_next;
  int                                       m_n;
  logic        [     NPH-1:0]               m_member;
  int                                       m_slot        [ NPH];
  int                                       m_dreg;
  int                                       cand          [HIST] [NPH];
  longint                                   cand_adj      [HIST] [NPH];
  bit                                       cand_half     [HIST] [NPH];
  logic                                     m_fresh       [ NPH];
  logic                                     ps_prev       [ NPH];

  pwm_e                                     m_out         [ NPH];
  int                                       m_hrun        [ NPH];
  int                                       m_lrun        [ NPH];
  int                                       m_start_at    [ NPH];
  int                                       m_on          [ NPH];
  logic                                     m_over        [ NPH];
  logic                                     m_oc          [ NPH];
  logic                                     m_zcw         [ NPH];
  logic                                     m_active      [ NPH];
  int                                       m_acc         [ NPH];
  int                                       m_carry       [ NPH];
  int                                       m_carry_pre   [ NPH];
  int                                       m_raw         [ NPH];
  logic                                     m_dcm         [ NPH];
  logic                                     m_dcm_now     [ NPH];
  logic                                     m_member_now  [ NPH];

  // Observed waveform
  pwm_e                                     o_prev        [ NPH];
  int                                       o_hrun        [ NPH];
  int                                       o_lrun        [ NPH];
  int                                       o_start_at    [ NPH];
  int                                       o_on          [ NPH];
  logic                                     o_oc_block    [ NPH];
  logic                                     o_zc_seen     [ NPH];
  logic                                     o_forced      [ NPH];
  logic                                     o_pulse       [ NPH];
  logic                                     o_clean       [ NPH];
  logic                                     o_span        [ NPH];
  int                                       o_end_at      [ NPH];
  logic                                     o_skipped     [ NPH];

  task automatic model_reset();
    m_cnt      = 0;
    m_per      = int'(RST_PERIOD);
    m_per_next = int'(RST_PERIOD);
    m_n        = 0;
    m_member   = '0;
    m_dreg     = 0;
    for (int p = 0; p < NPH; p++) begin
      m_slot[p]     = 0;
      m_out[p]      = PWM_TRI;
      m_hrun[p]     = 0;
      m_lrun[p]     = LONG_AGO;
      m_start_at[p] = -LONG_AGO;
      m_on[p]       = 0;
      m_over[p]     = 1'b1;
      m_oc[p]       = 1'b0;
      m_zcw[p]      = 1'b0;
      m_active[p]   = 1'b0;
      m_acc[p]      = 0;
      m_carry[p]    = 0;
      m_dcm[p]      = 1'b0;
      o_prev[p]     = PWM_TRI;
      o_hrun[p]     = 0;
      o_lrun[p]     = LONG_AGO;
      o_start_at[p] = -LONG_AGO;
      o_on[p]       = 0;
      o_oc_block[p] = 1'b0;
      o_zc_seen[p]  = 1'b0;
      o_forced[p]   = 1'b0;
      o_pulse[p]    = 1'b0;
      o_clean[p]    = 1'b0;
      o_span[p]     = 1'b0;
      o_end_at[p]   = 0;
      o_skipped[p]  = 1'b0;
      m_fresh[p]    = 1'b1;
      ps_prev[p]    = 1'b0;
      for (int h = 0; h < HIST; h++) begin
        cand[h][p]      = 0;
        cand_adj[h][p]  = 0;
        cand_half[h][p] = 0;
      end
    end
  endtask

  // Master counter, period sampling and the latch at the wrap
  task automatic step_master(output logic member_prev[NPH]);
    int per_prev;
    int n_prev;
    for (int p = 0; p < NPH; p++) member_prev[p] = m_member[p];
    per_prev = m_per;
    n_prev   = m_n;
    if (m_cnt == m_per - PERIOD_LEAD) m_per_next = clamp_period(int'(q_cfg.period));
    if (m_cnt == m_per - 1) begin
      m_cnt    = 0;
      m_per    = m_per_next;
      m_member = q_switching;
      m_n      = int'(q_n_switching);
      for (int p = 0; p < NPH; p++) m_slot[p] = int'(q_slot[p]);
      if (m_n != n_prev) cover_count[C_N_CHANGE]++;
      if (m_per != per_prev) cover_count[C_P_CHANGE]++;
      if ((m_n != n_prev) || (m_per != per_prev)) begin
        for (int p = 0; p < NPH; p++) if (o_pulse[p]) o_span[p] = 1'b1;
      end
    end else begin
      m_cnt++;
    end
    if (dut.master_cnt_r != period_t'(m_cnt))
      fail(E_COUNT, 0, $sformatf("dut %0d, expected %0d", dut.master_cnt_r, m_cnt));
    if (wrap != (m_cnt == 0)) fail(E_WRAP, 0, $sformatf("wrap %0b at count %0d", wrap, m_cnt));
    if ((dut.period_r != period_t'(m_per)) || (dut.n_act_r != PH_CNT_W'(m_n))) begin
      fail(E_LATCH, 0, $sformatf(
           "P %0d N %0d, expected P %0d N %0d", dut.period_r, dut.n_act_r, m_per, m_n));
    end
  endtask

  // Output rule for a start of phase p, from the flags held at the decision
  function automatic bit rule_armed_ref(int p);
    bit others;
    others = 1'b1;
    for (int q = 0; q < NPH; q++) begin
      if ((q != p) && m_member_now[q] && !m_dcm_now[q]) others = 1'b0;
    end
    if (q_ss_skip && q_skip_mode && (q_loop_state inside {LOOP_SS_CLOSED, LOOP_CLOSED})) begin
      if (!others) cover_count[C_RULE_BLOCKED_CCM]++;
      else if (q_ramp_in[p]) cover_count[C_RULE_RAMP_IN]++;
    end
    return q_ss_skip && q_skip_mode && (q_loop_state inside {LOOP_SS_CLOSED, LOOP_CLOSED}) &&
        !q_ramp_in[p] && others;
  endfunction

  // On-count of a period start for one candidate ramp step, no side effects
  task automatic start_outcome(int p, int dp, longint adj, bit half, bit rule, output int on_exp,
                               output logic skip_exp, output int carry_next, output int acc_next,
                               output int on_raw, output bit cut);
    longint prod;
    int     base;
    int     frac;
    int     sum;
    int     on_lim;
    int     min_on;
    bit     short_on;
    bit     open_skip;
    prod       = ((longint'(dp) * m_per) >> half) + adj;
    cut        = prod < 0;
    if (cut) prod = 0;
    base       = int'(prod >> 16);
    frac       = int'(prod & 64'hFFFF);
    sum        = m_acc[p] + frac;
    acc_next   = sum & 32'hFFFF;
    on_raw     = base + (sum >> 16);
    min_on     = int'(q_cfg.min_on);
    short_on   = on_raw < min_on;
    on_lim     = min_int(on_raw, m_per - int'(q_cfg.min_off));
    open_skip  = q_ss_skip && (q_loop_state == LOOP_SS);
    carry_next = m_carry[p];

    // Skip reasons in order, then the short-pulse carry in every mode
    if (q_oc_hold[p] || open_skip) begin
      skip_exp = 1'b1;
    end else if (rule && (m_out[p] == PWM_TRI)) begin
      skip_exp   = 1'b1;
      carry_next = 0;
    end else if (short_on && (m_carry[p] + on_raw >= min_on)) begin
      skip_exp   = 1'b0;
      on_lim     = min_on;
      carry_next = m_carry[p] + on_raw - min_on;
    end else if (short_on) begin
      skip_exp   = 1'b1;
      carry_next = m_carry[p] + on_raw;
    end else begin
      skip_exp = 1'b0;
    end
    on_exp = skip_exp ? 0 : on_lim;
  endtask

  // On-count of a period start, from the Dp the design used and the ramp step
  // taken with it
  task automatic start_period(int p, output int on_exp, output logic skip_exp,
                              output logic rule_exp);
    int     dp;
    int     min_on;
    int     carry_next;
    int     acc_next;
    int     on_raw;
    int     pick;
    int     found;
    bit     cut;
    bit     rule;
    bit     open_skip;
    bit     short_on;
    longint adj_list[$];
    bit     half_list[$];
    int     on_try;
    logic   skip_try;
    int     carry_try;
    int     acc_try;
    int     raw_try;
    bit     cut_try;

    dp = int'(tap_dp[p]);
    for (int a = 1; a <= DUTY_AGE; a++) begin
      if (cand[(cyc-a)%HIST][p] == dp) begin
        longint adj;
        bit     half;
        bit     known;
        adj   = cand_adj[(cyc-a)%HIST][p];
        half  = cand_half[(cyc-a)%HIST][p];
        known = 1'b0;
        foreach (adj_list[i]) if ((adj_list[i] == adj) && (half_list[i] == half)) known = 1'b1;
        if (!known) begin
          adj_list.push_back(adj);
          half_list.push_back(half);
        end
      end
    end
    if (adj_list.size() == 0) begin
      fail(E_DP_AGE, p, $sformatf("Dp %0d not among the last %0d duty and trim sums", dp, DUTY_AGE
           ));
      adj_list.push_back(0);
      half_list.push_back(0);
    end
    if (adj_list.size() > 1) cover_count[C_RAMP_AMBIGUOUS]++;
    if (dp == 0) cover_count[C_CLAMP_LOW]++;
    if (dp == 65535) cover_count[C_CLAMP_HIGH]++;

    // The first candidate whose on-count, skip and dither the design shows. The
    // carry is left out here, because a clear in the same cycle wins over it.
    rule  = rule_armed_ref(p);
    found = 0;
    pick  = 0;
    foreach (adj_list[i]) begin
      start_outcome(p, dp, adj_list[i], half_list[i], rule, on_try, skip_try, carry_try, acc_try,
                    raw_try, cut_try);
      if (!found && (tap_on[p] == period_t'(on_try)) && (tap_skip[p] == skip_try) &&
          (tap_acc[p] == duty_t'(acc_try))) begin
        found = 1;
        pick  = i;
      end
    end
    start_outcome(p, dp, adj_list[pick], half_list[pick], rule, on_exp, skip_exp, carry_next,
                  acc_next, on_raw, cut);
    if (half_list[pick]) cover_count[C_RAMP_HALF]++;

    min_on    = int'(q_cfg.min_on);
    short_on  = on_raw < min_on;
    open_skip = q_ss_skip && (q_loop_state == LOOP_SS);
    rule_exp  = !(q_oc_hold[p] || open_skip) && rule && (m_out[p] == PWM_TRI);

    // Coverage of the chosen outcome
    if ((q_oc_hold[p] || open_skip) && open_skip && !q_oc_hold[p] && (m_carry[p] != 0))
      cover_count[C_OPEN_HOLDS_CARRY]++;
    if (rule_exp) begin
      cover_count[C_RULE_SKIP]++;
      if (short_on && (m_carry[p] + on_raw >= min_on)) cover_count[C_RULE_OVER_CARRY]++;
      if (!short_on) cover_count[C_RULE_OVER_PULSE]++;
    end else if (!(q_oc_hold[p] || open_skip) && short_on) begin
      if (!skip_exp) begin
        cover_count[C_CARRY_FIRE]++;
        if (!q_skip_mode) cover_count[C_FORCED_CARRY]++;
      end else begin
        if (on_raw != 0) cover_count[C_CARRY_ADD]++;
        cover_count[C_SKIP_SHORT]++;
      end
    end
    if (acc_next < m_acc[p]) cover_count[C_CARRY]++;
    if (!skip_exp && (on_exp < on_raw) && !short_on) cover_count[C_CAP]++;
    if (q_ss_skip && (q_loop_state == LOOP_SS)) cover_count[C_SKIP_SS]++;
    if (q_oc_hold[p]) cover_count[C_SKIP_OC]++;
    if (cut) cover_count[C_RAMP_CUT]++;

    m_acc[p]   = acc_next;
    m_carry[p] = carry_next;
    m_raw[p]   = on_raw;

    if (tap_on[p] != period_t'(on_exp))
      fail(E_ON_COUNT, p, $sformatf(
           "dut %0d, expected %0d (Dp %0d P %0d A %0d)", tap_on[p], on_exp, dp, m_per,
           adj_list[pick]));
    if (tap_skip[p] != skip_exp)
      fail(E_SKIP, p, $sformatf("dut %0b, expected %0b", tap_skip[p], skip_exp));
    if (tap_acc[p] != duty_t'(m_acc[p]))
      fail(E_DITHER, p, $sformatf("dut %0d, expected %0d", tap_acc[p], m_acc[p]));
  endtask

  // ---------------------------------------------------------------------------
  // Cycle-accurate reference of one phase
  // ---------------------------------------------------------------------------
  task automatic step_phase(int p, logic member_prev);
    logic start;
    logic hit;
    int   on_exp;
    logic skip_exp;
    logic rule_exp;
    logic was_high;
    logic normal;
    logic fast_ok;
    logic cut;
    logic want;
    logic active_next;
    logic zc_wait_next;
    logic trunc_event;
    logic trunc_exp;
    pwm_e off_level;
    pwm_e out;
    int   min_on;
    int   min_off;
    bit   released;

    min_on = int'(q_cfg.min_on);
    min_off = int'(q_cfg.min_off);
    was_high = (m_out[p] == PWM_HIGH);

    // Period start
    hit = m_member[p] && (m_n > 0) && (m_cnt == offset_ref(m_slot[p], m_per, m_n));
    start = hit && q_drive_ok[p] && !was_high && (m_lrun[p] >= min_off) &&
            ((cyc - m_start_at[p]) >= m_on[p] + min_off);
    if (hit && q_drive_ok[p] && !start) cover_count[C_WAIT]++;

    zc_wait_next   = was_high || (m_zcw[p] && !q_zc[p]);
    trunc_exp      = 1'b0;
    rule_exp       = 1'b0;
    m_carry_pre[p] = m_carry[p];
    if (start) begin
      start_period(p, on_exp, skip_exp, rule_exp);
      m_dcm[p]      = (m_out[p] == PWM_TRI);
      trunc_exp     = q_oc_hold[p];
      m_start_at[p] = cyc;
      m_on[p]       = on_exp;
      m_over[p]     = 1'b0;
      m_oc[p]       = q_oc_hold[p];
      zc_wait_next  = 1'b0;
      cover_count[C_START]++;
    end else if (!member_prev) begin
      m_acc[p] = 0;
    end
    active_next = q_drive_ok[p] && (m_active[p] || start || was_high);

    // Carry and conduction flag clears win over a start
    released = !q_skip_mode && qq_skip_mode;
    if (m_carry[p] != 0) begin
      if (released) cover_count[C_CARRY_CLEAR_RELEASE]++;
      else if (q_loop_state == LOOP_OFF) cover_count[C_CARRY_CLEAR_OFF]++;
      else if (!member_prev) cover_count[C_CARRY_CLEAR_MEMBER]++;
    end
    if (released || (q_loop_state == LOOP_OFF) || !member_prev) m_carry[p] = 0;
    if (!member_prev) m_dcm[p] = 1'b0;

    // Output, highest priority first
    normal      = !m_over[p] && ((cyc - m_start_at[p]) < m_on[p]);
    fast_ok     = q_fast && member_prev && !q_oc_hold[p] && !q_truncate[p] && !m_oc[p];
    cut         = was_high && q_truncate[p];
    want        = !cut && (fast_ok || normal);
    trunc_event = cut && (m_hrun[p] >= min_on);

    if (!active_next) off_level = PWM_TRI;
    else if (was_high || (m_lrun[p] < min_off)) off_level = PWM_LOW;
    else if (!member_prev) off_level = PWM_TRI;
    else if (q_skip_mode && !zc_wait_next) off_level = PWM_TRI;
    else off_level = PWM_LOW;

    if (q_force_low[p]) begin
      out       = (was_high && (m_hrun[p] < min_on)) ? PWM_HIGH : PWM_LOW;
      m_over[p] = 1'b1;
    end else if (!q_drive_ok[p]) begin
      out       = PWM_TRI;
      m_over[p] = 1'b1;
    end else if (was_high) begin
      out = (want || (m_hrun[p] < min_on)) ? PWM_HIGH : off_level;
    end else begin
      out = (want && (m_lrun[p] >= min_off)) ? PWM_HIGH : off_level;
    end
    if (!q_force_low[p] && q_drive_ok[p] && fast_ok && (out == PWM_HIGH)) m_over[p] = 1'b1;
    if (trunc_event) begin
      if (!m_oc[p]) trunc_exp = 1'b1;
      m_over[p] = 1'b1;
      m_oc[p]   = 1'b1;
    end

    // Compare
    if (pwm[p] != out)
      fail(E_PWM, p, $sformatf("dut %0d, expected %0d (count %0d)", pwm[p], out, m_cnt));
    if (period_start[p] != start)
      fail(E_START, p, $sformatf("dut %0b, expected %0b (count %0d)", period_start[p], start, m_cnt
           ));
    if (truncated[p] != trunc_exp)
      fail(E_TRUNC_PULSE, p, $sformatf("dut %0b, expected %0b", truncated[p], trunc_exp));
    if (output_skip[p] != (start && rule_exp))
      fail(E_OUTPUT_SKIP, p, $sformatf("dut %0b, expected %0b", output_skip[p], start && rule_exp));
    if (int'(tap_carry[p]) != m_carry[p])
      fail(E_CARRY, p, $sformatf("dut %0d, expected %0d", tap_carry[p], m_carry[p]));

    // Advance
    if (out == PWM_HIGH) begin
      m_hrun[p] = was_high ? m_hrun[p] + 1 : 1;
      m_lrun[p] = 0;
    end else begin
      m_hrun[p] = 0;
      m_lrun[p] = was_high ? 1 : min_int(m_lrun[p] + 1, LONG_AGO);
    end
    m_out[p]    = out;
    m_zcw[p]    = zc_wait_next;
    m_active[p] = active_next;
  endtask

  // ---------------------------------------------------------------------------
  // Rules checked on the observed outputs alone
  // ---------------------------------------------------------------------------
  task automatic check_waveform(int p, logic member_prev);
    pwm_e now;
    logic rise;
    logic fall;
    logic withdrawn;
    int   min_on;
    int   min_off;

    now       = pwm[p];
    min_on    = int'(q_cfg.min_on);
    min_off   = int'(q_cfg.min_off);
    rise      = (now == PWM_HIGH) && (o_prev[p] != PWM_HIGH);
    fall      = (now != PWM_HIGH) && (o_prev[p] == PWM_HIGH);
    withdrawn = !q_drive_ok[p] && !q_force_low[p];

    if (!(now inside {PWM_TRI, PWM_LOW, PWM_HIGH})) fail(E_ENCODING, p, $sformatf("code %0d", now));
    if (fall && (o_hrun[p] < min_on) && !withdrawn)
      fail(E_MIN_ON, p, $sformatf("pulse of %0d counts", o_hrun[p]));
    if (fall && withdrawn) cover_count[C_WITHDRAWN]++;
    if (rise && (o_lrun[p] < min_off))
      fail(E_MIN_OFF, p, $sformatf("off for %0d counts", o_lrun[p]));
    if ((now != PWM_TRI) && !q_drive_ok[p] && !q_force_low[p])
      fail(E_NO_DRIVE, p, "driven without drive allowed");
    if (rise && (!q_drive_ok[p] || q_force_low[p]))
      fail(E_NO_DRIVE, p, "rise without drive allowed");
    if (q_force_low[p] && (now == PWM_LOW)) cover_count[C_FORCE_LOW]++;

    // Truncation ends a pulse one cycle after the request
    if ((o_prev[p] == PWM_HIGH) && q_truncate[p] && (o_hrun[p] >= min_on) && !withdrawn) begin
      if (now == PWM_HIGH) fail(E_TRUNC_LATENCY, p, "pulse still high");
      cover_count[C_TRUNC]++;
    end

    // Period start position and spacing
    if (period_start[p]) begin
      if (!m_member[p] || (m_n == 0) || (m_cnt != offset_ref(m_slot[p], m_per, m_n))) begin
        fail(E_OFFSET, p, $sformatf(
             "start at count %0d, slot %0d of %0d, P %0d", m_cnt, m_slot[p], m_n, m_per));
      end
      if ((cyc - o_start_at[p]) < o_on[p] + min_off) begin
        fail(E_SPACING, p, $sformatf(
             "%0d counts after a start with on-count %0d", cyc - o_start_at[p], o_on[p]));
      end
    end

    // No high again in a period that was truncated or skipped for overcurrent
    if (rise && o_oc_block[p] && !period_start[p])
      fail(E_OC_REHIGH, p, "driven high after overcurrent");
    if (o_oc_block[p] && q_fast && (now != PWM_HIGH) && q_drive_ok[p] && member_prev)
      cover_count[C_FAST_BLOCKED]++;

    // Normal pulses run exactly their on-count unless something intervened
    if (o_pulse[p]) begin
      if (q_truncate[p] || q_force_low[p] || !q_drive_ok[p] || q_fast) o_clean[p] = 1'b0;
      if (cyc < o_end_at[p]) begin
        if (o_clean[p] && (now != PWM_HIGH))
          fail(E_PULSE_LEN, p, $sformatf("pulse ended %0d counts early", o_end_at[p] - cyc));
      end else begin
        if (o_clean[p] && (now == PWM_HIGH)) fail(E_PULSE_LEN, p, "pulse longer than its on-count");
        if (o_clean[p] && o_span[p]) cover_count[C_SPAN_CHANGE]++;
        o_pulse[p] = 1'b0;
      end
    end

    // Skip mode: low for MIN_OFF after a pulse, then low until a zero cross
    if (q_zc[p] && (o_prev[p] != PWM_HIGH)) o_zc_seen[p] = 1'b1;
    if (q_force_low[p] || !q_drive_ok[p]) o_forced[p] = 1'b1;
    if (q_skip_mode && q_drive_ok[p] && !q_force_low[p] && (o_prev[p] == PWM_LOW) && (now == PWM_TRI)) begin
      if ((o_lrun[p] < min_off) && !o_forced[p])
        fail(E_SKIP_LOW, p, $sformatf("tri %0d counts after a pulse", o_lrun[p]));
      if (!o_zc_seen[p] && !o_forced[p] && !period_start[p] && member_prev)
        fail(E_EARLY_TRI, p, "tri before a zero cross");
      if (o_zc_seen[p]) cover_count[C_ZC_TRI]++;
      if (period_start[p]) cover_count[C_SKIP_TRI]++;
    end

    // Fast path drives an eligible phase high once MIN_OFF has passed
    if (q_fast && member_prev && q_drive_ok[p] && !q_force_low[p] && !q_oc_hold[p] && !q_truncate[p] &&
        !o_oc_block[p] && (o_prev[p] != PWM_HIGH) && (o_lrun[p] >= min_off)) begin
      if (now != PWM_HIGH) fail(E_FAST_RISE, p, "not driven high by the fast path");
      else cover_count[C_FAST_RISE]++;
    end
    if (fall && !q_fast && !q_truncate[p] && !withdrawn && !q_force_low[p] && !o_pulse[p] &&
        ((cyc - o_start_at[p]) != o_on[p])) begin
      cover_count[C_FAST_END]++;
    end

    // A skipped period in forced conduction keeps the low side on
    if (!q_drive_ok[p] || !member_prev) o_skipped[p] = 1'b0;
    if (o_skipped[p] && !q_skip_mode && !period_start[p]) begin
      if (now == PWM_TRI) fail(E_FORCED_TRI, p, "skipped period tri in forced conduction");
      if (now == PWM_LOW) cover_count[C_FORCED_SKIP_LOW]++;
    end

    // Observed history
    if ((o_prev[p] == PWM_HIGH) && q_truncate[p] && (o_hrun[p] >= min_on)) o_oc_block[p] = 1'b1;
    if (now == PWM_HIGH) begin
      o_zc_seen[p] = 1'b0;
      o_forced[p]  = 1'b0;
    end
    if (period_start[p]) begin
      o_start_at[p] = cyc;
      o_on[p]       = m_on[p];
      o_oc_block[p] = q_oc_hold[p];
      o_zc_seen[p]  = 1'b1;
      o_forced[p]   = 1'b0;
      o_pulse[p]    = (m_on[p] > 0);
      o_skipped[p]  = (m_on[p] == 0) && q_drive_ok[p];
      o_clean[p]    = !(q_truncate[p] || q_force_low[p] || q_fast);
      o_span[p]     = 1'b0;
      o_end_at[p]   = cyc + m_on[p];
    end
    if (now == PWM_HIGH) begin
      o_hrun[p] = rise ? 1 : o_hrun[p] + 1;
      o_lrun[p] = 0;
    end else begin
      o_hrun[p] = 0;
      o_lrun[p] = fall ? 1 : min_int(o_lrun[p] + 1, LONG_AGO);
    end
    o_prev[p] = now;
  endtask

  // ---------------------------------------------------------------------------
  // Slot bias model, registers of the present cycle
  // ---------------------------------------------------------------------------
  longint m_bias        [NPH];
  longint m_bias_total;
  longint m_bias_mean;
  logic   m_track       [NPH];
  logic   m_moved       [NPH];
  logic   m_wrap_change;
  int     m_err         [NPH];
  logic   m_err_on      [NPH];
  int     m_err_late    [NPH];
  logic   m_err_late_on [NPH];
  int     m_err_mean;

  task automatic bias_reset();
    m_bias_total  = 0;
    m_bias_mean   = 0;
    m_wrap_change = 1'b0;
    m_err_mean    = 0;
    for (int p = 0; p < NPH; p++) begin
      m_bias[p]        = 0;
      m_track[p]       = 1'b0;
      m_moved[p]       = 1'b0;
      m_err[p]         = 0;
      m_err_on[p]      = 1'b0;
      m_err_late[p]    = 0;
      m_err_late_on[p] = 1'b0;
    end
  endtask

  function automatic bit bias_pending();
    return (m_per_next != m_per) || (int'(n_switching) != m_n);
  endfunction

  // Correction that an on-count computed in this cycle carries
  function automatic int bias_corr_now(int p);
    if ((loop_state != LOOP_CLOSED) || !m_member[p] || bias_pending() || m_wrap_change) return 0;
    return bias_corr(m_bias[m_slot[p]]);
  endfunction

  // Registers of the next cycle from this cycle's values
  task automatic bias_step();
    bit     closed;
    bit     pending;
    bit     last;
    bit     hit;
    bit     stop;
    bit     on_now   [NPH];
    int     dh;
    longint error;
    longint total;
    int     count;
    longint sum;
    longint next_bias[NPH];
    closed  = (loop_state == LOOP_CLOSED);
    pending = bias_pending();
    last    = (m_cnt == m_per - 1);

    // Integrate into the slots and clear
    for (int j = 0; j < NPH; j++) begin
      sum = m_bias[j];
      for (int p = 0; p < NPH; p++)
      if (m_err_late_on[p] && m_member[p] && (m_slot[p] == j)) sum += m_err_late[p] - m_err_mean;
      if ((m_cnt == 4) && (j < m_n)) sum -= m_bias_mean;
      sum = (sum > BIAS_ACC_LIM - 1) ? BIAS_ACC_LIM - 1 : (sum < -BIAS_ACC_LIM) ? -BIAS_ACC_LIM : sum;
      if (!closed || m_wrap_change || (j >= m_n)) sum = 0;
      next_bias[j] = sum;
    end
    if (m_cnt == 3) m_bias_mean = rcp_mean(m_bias_total, m_n);
    if (m_cnt == 2) begin
      m_bias_total = 0;
      for (int j = 0; j < m_n; j++) m_bias_total += m_bias[j];
    end

    // Mean error of the phases that integrated a cycle ago
    total = 0;
    count = 0;
    for (int p = 0; p < NPH; p++) begin
      if (m_err_on[p]) begin
        total += m_err[p];
        count++;
      end
    end
    m_err_mean = int'(rcp_mean(total, count));
    for (int p = 0; p < NPH; p++) begin
      m_err_late[p]    = m_err[p];
      m_err_late_on[p] = m_err_on[p];
    end

    // Tracking and the errors of this cycle
    for (int p = 0; p < NPH; p++) begin
      hit = m_member[p] && (m_n > 0) && (m_cnt == offset_ref(m_slot[p], m_per, m_n));
      stop = !closed || fast || !m_member[p] || pending || m_moved[p] || (hit && !period_start[p]);
      dh = int'(tap_dp[p]);
      on_now[p] = m_track[p] && !stop && !ramp[p] && (dh != 0) && (dh != 65535);
      m_track[p] = !stop && (m_track[p] || period_start[p]);
      error = longint'(dh) - longint'(m_dreg) - longint'(trim[p]);
      m_err[p] = int'(clip_error(error));
      m_err_on[p] = on_now[p];
      if (on_now[p]) cover_count[C_BIAS_RUN]++;
      if (m_member[p] && closed && !stop && !m_track[p]) cover_count[C_BIAS_WAIT]++;
    end
    for (int p = 0; p < NPH; p++) begin
      m_moved[p] = last && (pending || (switching[p] != m_member[p]) || (int'(slot[p]) != m_slot[p]));
    end
    m_wrap_change = last && pending;
    for (int j = 0; j < NPH; j++) m_bias[j] = next_bias[j];
  endtask

  // ---------------------------------------------------------------------------
  // Ramp steps, Block Specification section 8.6
  // ---------------------------------------------------------------------------
  localparam longint RAMP_STEP_MAX = (longint'(1) << 22) - 1;
  localparam longint RAMP_SUM_TOL = 1024;

  typedef enum int {
    RAMP_NONE,
    RAMP_IN_CLASS,
    RAMP_OUT_CLASS,
    RAMP_ON_CLASS
  } ramp_class_e;

  // Reciprocals of the balance loop, listed as the specification gives them
  longint      rcp_table     [9] = '{0, 65536, 32768, 21845, 16384, 13107, 10923, 9362, 8192};

  longint      r_out;
  longint      r_in;
  logic        r_pend_valid  [2];
  longint      r_pend_out    [2];
  longint      r_pend_in     [2];
  ramp_class_e r_class       [NPH];
  logic        r_member      [NPH];
  longint      r_class_out;
  longint      r_class_in;
  longint      r_diff;
  int          r_count_on;
  longint      r_adj         [NPH];

  task automatic ramp_reset();
    r_out       = 0;
    r_in        = 0;
    r_class_out = 0;
    r_class_in  = 0;
    r_diff      = 0;
    r_count_on  = 0;
    for (int i = 0; i < 2; i++) begin
      r_pend_valid[i] = 1'b0;
      r_pend_out[i]   = 0;
      r_pend_in[i]    = 0;
    end
    for (int p = 0; p < NPH; p++) begin
      r_class[p]  = RAMP_NONE;
      r_member[p] = 1'b0;
      r_adj[p]    = 0;
    end
  endtask

  function automatic longint min_long(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  // One cycle: the step the DPWM takes next comes from the classes of the
  // cycle before, then the classes of this cycle, then the new steps
  task automatic ramp_step(logic member_prev[NPH]);
    longint share;
    longint itot_pos;
    int     n_in;
    int     n_out;
    int     n_on;
    longint c_on;
    longint total;

    // A of the classes taken a cycle ago
    c_on = 0;
    if (r_count_on != 0) c_on = floor_shift(r_diff * rcp_table[r_count_on] + 32768, 16);
    for (int p = 0; p < NPH; p++) begin
      case (r_class[p])
        RAMP_IN_CLASS:  r_adj[p] = r_class_in;
        RAMP_OUT_CLASS: r_adj[p] = -r_class_out;
        RAMP_ON_CLASS:  r_adj[p] = c_on;
        default:        r_adj[p] = 0;
      endcase
    end

    // The steps of the member phases of one cycle sum to about zero when a
    // phase is ON
    total = 0;
    for (int p = 0; p < NPH; p++) if (r_member[p]) total += r_adj[p];
    if ((r_count_on != 0) && ((total > RAMP_SUM_TOL) || (total < -RAMP_SUM_TOL)))
      fail(E_RAMP, 0, $sformatf("steps of one cycle sum to %0d", total));
    if ((r_count_on != 0) && (r_diff != 0)) cover_count[C_RAMP_ON_STEP]++;
    if ((r_count_on == 0) && (r_diff != 0)) cover_count[C_RAMP_NO_ON]++;

    // Classes of this cycle, with the steps in use now
    n_in  = 0;
    n_out = 0;
    n_on  = 0;
    for (int p = 0; p < NPH; p++) begin
      r_class[p] = RAMP_NONE;
      if (q_switching[p]) begin
        if (q_ramp_in[p]) r_class[p] = RAMP_IN_CLASS;
        else if (q_ramp[p]) r_class[p] = RAMP_OUT_CLASS;
        else r_class[p] = RAMP_ON_CLASS;
      end
      if (member_prev[p]) begin
        case (r_class[p])
          RAMP_IN_CLASS: n_in++;
          RAMP_OUT_CLASS: n_out++;
          RAMP_ON_CLASS: n_on++;
          default: ;
        endcase
      end
    end
    if ((n_in != 0) && (r_in != 0)) cover_count[C_RAMP_IN_STEP]++;
    if ((n_out != 0) && (r_out != 0)) cover_count[C_RAMP_OUT_STEP]++;
    for (int p = 0; p < NPH; p++) r_member[p] = member_prev[p];
    r_class_in  = r_in;
    r_class_out = r_out;
    r_diff      = longint'(n_out) * r_out - longint'(n_in) * r_in;
    r_count_on  = n_on;

    // Steps of a total-current update, in use three cycles after its strobe
    if (r_pend_valid[1]) begin
      r_out = r_pend_out[1];
      r_in  = r_pend_in[1];
    end
    r_pend_valid[1] = r_pend_valid[0];
    r_pend_out[1]   = r_pend_out[0];
    r_pend_in[1]    = r_pend_in[0];
    itot_pos = (q_itot < 0) ? 0 : longint'(q_itot);
    share = (q_n_switching == 0) ? 0 :
        ((itot_pos * rcp_table[q_n_switching] + 32768) >> 16);
    r_pend_valid[0] = q_itot_valid;
    r_pend_out[0]   = min_long(384 * share, RAMP_STEP_MAX);
    r_pend_in[0]    = min_long((3511 * share + 4) >> 3, RAMP_STEP_MAX);
    if (q_itot_valid && ((384 * share > RAMP_STEP_MAX) || (((3511 * share + 4) >> 3) > RAMP_STEP_MAX)))
      cover_count[C_RAMP_SAT]++;
  endtask

  // The design's steps against the model
  task automatic ramp_compare();
    if ((longint'(dut.step_out_r) != r_out) || (longint'(dut.step_in_r) != r_in))
      fail(E_RAMP, 0, $sformatf(
           "steps out %0d in %0d, expected %0d %0d", dut.step_out_r, dut.step_in_r, r_out, r_in));
    for (int p = 0; p < NPH; p++) begin
      if (longint'(dut.ramp_adj_r[p]) != r_adj[p])
        fail(E_RAMP, p, $sformatf("step %0d, expected %0d", dut.ramp_adj_r[p], r_adj[p]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Duty sweep through MIN_ON
  // ---------------------------------------------------------------------------
  localparam int SWEEP_MAX = 64;

  logic   sweep_on;
  int     sweep_step;
  int     sweep_len;
  int     sweep_steps;
  longint sw_high     [NPH];
  longint sw_cmd      [NPH];
  int     sw_run      [NPH];
  int     sw_window   [NPH];
  longint sw_volt     [NPH] [SWEEP_MAX];
  longint sw_charge   [NPH] [SWEEP_MAX];
  longint sw_command  [NPH] [SWEEP_MAX];
  int     sw_pulses   [NPH] [SWEEP_MAX];

  task automatic sweep_reset();
    for (int p = 0; p < NPH; p++) begin
      sw_high[p]   = 0;
      sw_cmd[p]    = 0;
      sw_run[p]    = 0;
      sw_window[p] = 0;
      for (int w = 0; w < SWEEP_MAX; w++) begin
        sw_volt[p][w]    = 0;
        sw_charge[p][w]  = 0;
        sw_command[p][w] = 0;
        sw_pulses[p][w]  = 0;
      end
    end
  endtask

  // Every pulse seen on the output, and the on-counts commanded, are booked
  // to the window of their period start. Pulses delivered plus the carry
  // must equal the on-counts commanded at every start.
  task automatic sweep_account();
    int window;
    window = min_int(sweep_step / sweep_len, SWEEP_MAX - 1);
    for (int p = 0; p < NPH; p++) begin
      if ((pwm[p] != PWM_HIGH) && (sw_run[p] != 0)) begin
        sw_volt[p][sw_window[p]] += sw_run[p];
        sw_charge[p][sw_window[p]] += longint'(sw_run[p]) * sw_run[p];
        sw_pulses[p][sw_window[p]]++;
        sw_run[p] = 0;
      end
      if (period_start[p]) begin
        if (sw_high[p] + m_carry_pre[p] != sw_cmd[p])
          fail(E_CHARGE, p, $sformatf(
               "delivered %0d plus carry %0d, commanded %0d", sw_high[p], m_carry_pre[p], sw_cmd[p]
               ));
        sw_cmd[p] += m_raw[p];
        sw_window[p] = window;
        sw_command[p][window] += m_raw[p];
      end
      if (pwm[p] == PWM_HIGH) begin
        sw_high[p]++;
        sw_run[p]++;
      end
    end
  endtask

  // Volt-seconds and the charge of discontinuous conduction, which grows with
  // the square of a pulse, must both rise with the duty from one window to
  // the next, and each window must deliver what it commanded within one carry.
  task automatic check_sweep(int min_on);
    for (int p = 0; p < NPH; p++) begin
      if (!switching[p]) continue;
      for (int w = 1; w < sweep_steps - 1; w++) begin
        if (sw_volt[p][w] < sw_volt[p][w-1])
          fail(E_CHARGE, p, $sformatf(
               "window %0d volt-seconds %0d after %0d", w, sw_volt[p][w], sw_volt[p][w-1]));
        if (sw_charge[p][w] < sw_charge[p][w-1])
          fail(E_CHARGE, p, $sformatf(
               "window %0d charge %0d after %0d", w, sw_charge[p][w], sw_charge[p][w-1]));
        if ((sw_volt[p][w] - sw_command[p][w] >= min_on) ||
            (sw_command[p][w] - sw_volt[p][w] >= min_on))
          fail(E_CHARGE, p, $sformatf(
               "window %0d delivered %0d, commanded %0d", w, sw_volt[p][w], sw_command[p][w]));
      end
    end
    $display("  window  commanded  delivered  pulses  charge (phase 0)");
    for (int w = 0; w < sweep_steps; w++) begin
      $display("  %6d  %9d  %9d  %6d  %6d", w, sw_command[0][w], sw_volt[0][w], sw_pulses[0][w],
               sw_charge[0][w]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checker, one step per cycle between clock edges
  // ---------------------------------------------------------------------------
  always @(negedge clk) begin
    logic member_prev[NPH];
    cyc++;
    if (!q_rst_n) begin
      model_reset();
      bias_reset();
      ramp_reset();
    end else begin
      step_master(member_prev);
      ramp_step(member_prev);
      for (int p = 0; p < NPH; p++) begin
        m_fresh[p] = (!member_prev[p] || m_fresh[p]) && !ps_prev[p];
        ps_prev[p] = period_start[p];
      end
      for (int p = 0; p < NPH; p++) begin
        m_member_now[p] = member_prev[p];
        m_dcm_now[p]    = m_dcm[p];
      end
      for (int p = 0; p < NPH; p++) begin
        step_phase(p, member_prev[p]);
        check_waveform(p, member_prev[p]);
      end
      if (sweep_on) sweep_account();
      // The duty copy follows D, which the compensator clears in OFF
      if (q_loop_state == LOOP_OFF) m_dreg = 0;
      else if (q_duty_valid) m_dreg = int'(q_duty);
    end

    // Slot integrators against the model, then the candidates of this cycle
    for (int j = 0; j < NPH; j++) begin
      if (longint'(dut.bias_acc_r[j]) != m_bias[j])
        fail(E_BIAS, j, $sformatf("slot integrator %0d, expected %0d", dut.bias_acc_r[j], m_bias[j]
             ));
      if (bias_corr(m_bias[j]) != 0) cover_count[C_BIAS]++;
    end
    ramp_compare();
    for (int p = 0; p < NPH; p++) begin
      cand[cyc%HIST][p]     = rst_n ? clamp_dp(m_dreg + bias_corr_now(p), int'(trim[p])) : 0;
      cand_adj[cyc%HIST][p] = rst_n ? r_adj[p] : 0;
      cand_half[cyc%HIST][p] = rst_n && ramp_in[p] && (!m_member[p] || m_fresh[p]);
    end
    if (rst_n) bias_step();
    else bias_reset();

    q_rst_n       = rst_n;
    q_cfg         = cfg;
    q_duty_valid  = duty_valid;
    q_duty        = duty;
    q_fast        = fast;
    q_ss_skip     = ss_skip;
    qq_skip_mode  = q_skip_mode;
    q_skip_mode   = cfg.skip_en || (loop_state != LOOP_CLOSED);
    q_loop_state  = loop_state;
    q_ramp        = ramp;
    q_ramp_in     = ramp_in;
    q_itot_valid  = itot_valid;
    q_itot        = itot;
    q_switching   = switching;
    q_slot        = slot;
    q_n_switching = n_switching;
    q_drive_ok    = drive_ok;
    q_truncate    = truncate;
    q_oc_hold     = oc_hold;
    q_force_low   = force_low;
    q_zc          = zc;
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Probabilities are per cycle in units of 1/65536
  int k_set_change;
  int k_empty_set;
  int k_period_change;
  int k_duty_max;
  int k_duty_min;
  int k_trim;
  int k_trim_change;
  int k_drop;
  int k_oc;
  int k_oc_split;
  int k_force;
  int k_fast;
  int k_fast_len;
  int k_zc;
  int k_ss_toggle;
  int k_skip_toggle;
  int k_mode_ss;
  int k_pattern;
  int k_full_set;
  int k_bias_warm;
  int k_ramp;
  int k_open;
  int k_lost;
  int k_sweep;
  int k_sweep_inc;
  int k_states;
  int k_ramp_in;
  int k_zc_flip;
  int k_itot;
  int k_itot_max;

  // Duty offsets of a ripple alias at half the master period
  int pattern[5] = '{33, 0, -11, 6, 39};
  int pattern_step;

  int drop_left[NPH];
  int oc_left[NPH];
  int force_left[NPH];
  int fast_left;
  int duty_timer;
  logic zc_quiet[NPH];

  // Loop states of the output-rule scenario, the closed ones most often
  loop_state_e rule_states[8] = '{
      LOOP_OFF,
      LOOP_WAIT,
      LOOP_SS,
      LOOP_SS_CLOSED,
      LOOP_SS_CLOSED,
      LOOP_CLOSED,
      LOOP_CLOSED,
      LOOP_CLOSED
  };

  function automatic bit chance(int k);
    return $urandom_range(65535) < k;
  endfunction

  task automatic new_switching_set();
    logic [NPH-1:0] set;
    int rank;
    set = NPH'($urandom);
    if (k_full_set != 0) set = '1;
    else if (chance(k_empty_set)) set = '0;
    else if (set == '0) set[$urandom_range(NPH-1)] = 1'b1;
    rank = 0;
    for (int p = 0; p < NPH; p++) begin
      slot[p] = set[p] ? PH_IDX_W'(rank) : '0;
      if (set[p]) rank++;
    end
    switching   = set;
    n_switching = PH_CNT_W'(rank);
  endtask

  task automatic drive_inputs(int step);
    // Duty command, one update every 36 cycles
    duty_valid = 1'b0;
    duty       = duty_t'($urandom);
    if (duty_timer == 0) begin
      duty_valid = 1'b1;
      duty       = duty_t'($urandom_range(k_duty_max, k_duty_min));
      if (k_pattern != 0) begin
        // A lost drive comes with a duty step, which the voltage loop would make
        if ((k_lost != 0) && (step >= k_bias_warm / 2)) duty = duty + duty_t'(BIAS_LOST_STEP);
        duty = duty_t'(int'(duty) + pattern[pattern_step]);
        pattern_step = (pattern_step + 1) % 5;
      end
      if (k_sweep != 0) duty = duty_t'((step / k_sweep) * k_sweep_inc);
      duty_timer = 35;
    end else begin
      duty_timer--;
    end

    for (int p = 0; p < NPH; p++) begin
      if (chance(k_trim_change)) trim[p] = trim_t'(int'($urandom_range(2 * k_trim)) - k_trim);
    end

    if (chance(k_set_change)) new_switching_set();
    if (chance(k_period_change)) begin
      cfg.period = chance(16384) ? period_t'(chance(32768) ? PERIOD_MIN : PERIOD_MAX) :
          period_t'($urandom_range(PERIOD_MAX, PERIOD_MIN));
    end

    // Drive withdrawal and forced low, per phase
    for (int p = 0; p < NPH; p++) begin
      if ((drop_left[p] == 0) && chance(k_drop)) drop_left[p] = $urandom_range(200, 1);
      if ((force_left[p] == 0) && chance(k_force)) force_left[p] = $urandom_range(300, 1);
      drive_ok[p] = (drop_left[p] == 0) && (force_left[p] == 0 || chance(16384));
      if ((k_lost == p + 1) && (step >= k_bias_warm / 2)) drive_ok[p] = 1'b0;
      force_low[p] = (force_left[p] != 0);
      if (drop_left[p] != 0) drop_left[p]--;
      if (force_left[p] != 0) force_left[p]--;
    end

    // Overcurrent, updated at the phase's IMON strobe every 8 cycles
    for (int p = 0; p < NPH; p++) begin
      if ((step % 8) == p) begin
        if ((oc_left[p] == 0) && chance(k_oc)) oc_left[p] = $urandom_range(6, 1);
        oc_hold[p]  = (oc_left[p] != 0);
        truncate[p] = oc_hold[p];
        if (chance(k_oc_split)) truncate[p] = !truncate[p];
        if (oc_left[p] != 0) oc_left[p]--;
      end
    end

    // Fast path windows
    if ((fast_left == 0) && chance(k_fast)) fast_left = $urandom_range(k_fast_len, 1);
    fast = (fast_left != 0);
    if (fast_left != 0) fast_left--;

    for (int p = 0; p < NPH; p++) begin
      // A phase stays in conduction for short spells only
      zc_quiet[p] = zc_quiet[p] ? !chance(8 * k_zc_flip) : chance(k_zc_flip);
      zc[p] = !zc_quiet[p] && chance(k_zc);
      if (chance(k_ramp_in)) ramp_in[p] = !ramp_in[p];
    end
    // Total current: mostly a rail load, sometimes near the format limit or negative
    itot_valid = chance(k_itot);
    itot       = itot_t'($urandom);
    if (itot_valid) begin
      if (chance(49152)) itot = itot_t'($urandom_range(k_itot_max));
      else if (chance(52428)) itot = itot_t'($urandom_range((1 << (ITOT_W - 1)) - 1));
      else itot = itot_t'(-int'($urandom_range(2000)));
    end

    if (chance(k_ss_toggle)) ss_skip = !ss_skip;
    if (chance(k_skip_toggle)) cfg.skip_en = !cfg.skip_en;
    for (int p = 0; p < NPH; p++) if (chance(k_ramp)) ramp[p] = !ramp[p];
    if (k_mode_ss != 0) loop_state = LOOP_SS;
    else if (chance(k_open)) loop_state = (loop_state == LOOP_CLOSED) ? LOOP_WAIT : LOOP_CLOSED;
    if (chance(k_states)) loop_state = rule_states[$urandom_range(7)];
  endtask

  task automatic knobs_quiet();
    k_set_change    = 0;
    k_empty_set     = 0;
    k_period_change = 0;
    k_duty_max      = 20000;
    k_duty_min      = 20000;
    k_trim          = 0;
    k_trim_change   = 0;
    k_drop          = 0;
    k_oc            = 0;
    k_oc_split      = 0;
    k_force         = 0;
    k_fast          = 0;
    k_fast_len      = 1;
    k_zc            = 0;
    k_ss_toggle     = 0;
    k_skip_toggle   = 0;
    k_mode_ss       = 0;
    k_pattern       = 0;
    k_full_set      = 0;
    k_bias_warm     = 0;
    k_ramp          = 0;
    k_open          = 0;
    k_lost          = 0;
    k_sweep         = 0;
    k_sweep_inc     = 0;
    k_states        = 0;
    k_ramp_in       = 0;
    k_zc_flip       = 0;
    k_itot          = 0;
    k_itot_max      = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Mean Dp of every phase
  // ---------------------------------------------------------------------------
  logic   bias_window;
  longint bias_starts   [NPH];
  longint bias_dp_sum   [NPH];
  longint bias_raw_sum  [NPH];
  int     bias_corr_max;

  always @(negedge clk) begin
    if (bias_window && rst_n) begin
      for (int j = 0; j < NPH; j++) begin
        int corr;
        corr = bias_corr(longint'(dut.bias_acc_r[j]));
        bias_corr_max = max_int(bias_corr_max, (corr < 0) ? -corr : corr);
      end
      for (int p = 0; p < NPH; p++) begin
        if (period_start[p]) begin
          bias_starts[p]++;
          bias_dp_sum[p] += longint'(tap_dp[p]);
          bias_raw_sum[p] += longint'(m_dreg);
        end
      end
    end
  end

  // Every slot's mean Dp must sit at the mean over the slots, which the
  // correction must not move. The duty at the starts must differ by slot, or
  // the case proves nothing. A phase whose drive is lost holds its slot
  // without starting, so the others must neither move nor wind up.
  task automatic check_bias();
    real dp_mean  [NPH];
    real raw_mean [NPH];
    real dp_all;
    real raw_all;
    real raw_low;
    real raw_high;
    int  count;
    dp_all = 0.0;
    raw_all = 0.0;
    raw_low = 65536.0;
    raw_high = -1.0;
    count = 0;
    for (int p = 0; p < NPH; p++) begin
      if (k_lost == p + 1) continue;
      if (bias_starts[p] == 0) begin
        fail(E_BIAS, p, "no period start in the measurement window");
        return;
      end
      dp_mean[p]  = real'(bias_dp_sum[p]) / real'(bias_starts[p]);
      raw_mean[p] = real'(bias_raw_sum[p]) / real'(bias_starts[p]);
      dp_all += dp_mean[p];
      raw_all += raw_mean[p];
      raw_low  = (raw_mean[p] < raw_low) ? raw_mean[p] : raw_low;
      raw_high = (raw_mean[p] > raw_high) ? raw_mean[p] : raw_high;
      count++;
    end
    dp_all  = dp_all / count;
    raw_all = raw_all / count;
    for (int p = 0; p < NPH; p++) begin
      if (k_lost == p + 1) continue;
      $display("  phase %0d: mean Dp %.2f, duty at its starts %.2f", p, dp_mean[p], raw_mean[p]);
      if ((dp_mean[p] - dp_all > BIAS_TOL) || (dp_all - dp_mean[p] > BIAS_TOL))
        fail(E_BIAS, p, $sformatf("mean Dp %.2f, mean over the slots %.2f", dp_mean[p], dp_all));
    end
    $display("  largest correction %0d", bias_corr_max);
    if (k_lost != 0) begin
      if (bias_starts[k_lost-1] != 0) fail(E_BIAS, k_lost - 1, "started without drive");
      if (bias_corr_max > BIAS_LOST_MAX)
        fail(E_BIAS, k_lost - 1, $sformatf("correction of %0d with a lost drive", bias_corr_max));
    end else if ((dp_all - raw_all > BIAS_TOL) || (raw_all - dp_all > BIAS_TOL)) begin
      fail(E_BIAS, 0, $sformatf(
           "mean Dp over the slots %.2f, duty at the starts %.2f", dp_all, raw_all));
    end
    if (raw_high - raw_low < 20.0)
      fail(E_BIAS, 0, $sformatf("stimulus: duty at the starts spreads only %.2f", raw_high - raw_low
           ));
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  task automatic run_scenario(string name, int cycles, int min_on, int min_off, logic skip_en,
                              period_t per, int need[$]);
    int errors;
    int missing;
    #1;
    for (int c = 0; c < E_N; c++) err_count[c] = 0;
    for (int c = 0; c < C_N; c++) cover_count[c] = 0;

    rst_n         = 1'b0;
    cfg           = '0;
    cfg.period    = per;
    cfg.min_on    = MINT_W'(min_on);
    cfg.min_off   = MINT_W'(min_off);
    cfg.skip_en   = skip_en;
    duty_valid    = 1'b0;
    duty          = '0;
    fast          = 1'b0;
    ss_skip       = 1'b0;
    loop_state    = LOOP_CLOSED;
    drive_ok      = '1;
    truncate      = '0;
    oc_hold       = '0;
    force_low     = '0;
    zc            = '0;
    trim          = '0;
    ramp          = '0;
    ramp_in       = '0;
    itot_valid    = 1'b0;
    itot          = '0;
    sweep_on      = 1'b0;
    sweep_step    = 0;
    sweep_len     = (k_sweep != 0) ? k_sweep : 1;
    sweep_steps   = min_int(cycles / sweep_len, SWEEP_MAX);
    fast_left     = 0;
    duty_timer    = 0;
    pattern_step  = 0;
    bias_window   = 1'b0;
    bias_corr_max = 0;
    for (int p = 0; p < NPH; p++) begin
      bias_starts[p] = 0;
      bias_dp_sum[p] = 0;
      bias_raw_sum[p] = 0;
      drop_left[p]  = 0;
      oc_left[p]    = 0;
      force_left[p] = 0;
      zc_quiet[p]   = 1'b0;
    end
    sweep_reset();
    new_switching_set();
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    sweep_on = (k_sweep != 0);

    for (int step = 0; step < cycles; step++) begin
      @(posedge clk);
      #1 drive_inputs(step);
      sweep_step  = step;
      bias_window = (k_pattern != 0) && (step >= k_bias_warm);
    end
    repeat (2) @(posedge clk);
    if (k_pattern != 0) check_bias();
    if (k_sweep != 0) check_sweep(min_on);
    sweep_on = 1'b0;

    errors   = 0;
    for (int c = 0; c < E_N; c++) begin
      if (err_count[c] != 0) $display("  %s: %0d errors", check_name[c], err_count[c]);
      errors += err_count[c];
    end
    missing = 0;
    foreach (need[i]) begin
      if (cover_count[need[i]] == 0) begin
        $display("  %s: never exercised", cover_name[need[i]]);
        missing++;
      end
    end
    $write("%s:", name);
    for (int c = 0; c < C_N; c++)
      if (cover_count[c] != 0) $write(" %s %0d,", cover_name[c], cover_count[c]);
    $display("");
    if ((errors == 0) && (missing == 0)) begin
      $display("PASS %s", name);
      passed++;
    end else begin
      $display("FAIL %s: %0d errors, %0d items not exercised", name, errors, missing);
      failed++;
    end
  endtask

  initial begin
    int seed_cycles;
    passed = 0;
    failed = 0;
    cyc    = 0;
    q_rst_n = 1'b0;
    rst_n  = 1'b0;
    seed_cycles = 40000;
    if ($value$plusargs("cycles=%d", seed_cycles)) $display("cycles per scenario %0d", seed_cycles);

    // Fixed set, fixed duty: offsets, on-counts and dither
    knobs_quiet();
    k_duty_max = 23200;
    k_duty_min = 23200;
    run_scenario("steady", seed_cycles / 4, 11, 18, 1'b0, 10'd360, '{C_START, C_CARRY});

    // Re-spacing: set, N and P change at any cycle, duty and trims move
    knobs_quiet();
    k_set_change    = 150;
    k_period_change = 120;
    k_duty_max      = 60000;
    k_duty_min      = 2000;
    k_trim          = 3000;
    k_trim_change   = 200;
    k_ramp          = 20;
    k_open          = 5;
    run_scenario("respacing", seed_cycles, 11, 18, 1'b0, 10'd500,
                 '{
                     C_START,
                     C_CARRY,
                     C_N_CHANGE,
                     C_P_CHANGE,
                     C_SPAN_CHANGE,
                     C_WAIT,
                     C_BIAS_RUN,
                     C_BIAS_WAIT
                 });

    // Limits: raise, cap and Dp clamps with long minimum times
    knobs_quiet();
    k_set_change    = 40;
    k_period_change = 60;
    k_duty_max      = 65535;
    k_duty_min      = 0;
    k_trim          = 32767;
    k_trim_change   = 300;
    run_scenario("limits", seed_cycles, 60, 200, 1'b0, 10'd360,
                 '{C_FORCED_CARRY, C_CAP, C_CLAMP_LOW, C_CLAMP_HIGH, C_WAIT});

    // Skip mode with diode emulation and zero-cross pulses
    knobs_quiet();
    k_set_change    = 30;
    k_period_change = 30;
    k_duty_max      = 4000;
    k_duty_min      = 0;
    k_trim          = 1500;
    k_trim_change   = 200;
    k_zc            = 150;
    run_scenario("skip", seed_cycles, 20, 18, 1'b1, 10'd400,
                 '{C_START, C_SKIP_SHORT, C_ZC_TRI, C_SKIP_TRI, C_CARRY});

    // Soft start: skip mode from the loop state and soft-start skips
    knobs_quiet();
    k_duty_max  = 9000;
    k_duty_min  = 0;
    k_zc        = 1500;
    k_ss_toggle = 80;
    k_mode_ss   = 1;
    run_scenario("soft-start", seed_cycles / 2, 11, 18, 1'b0, 10'd360,
                 '{C_SKIP_SS, C_SKIP_SHORT, C_ZC_TRI});

    // Slow duty sweep through MIN_ON in skip mode, every phase in emulation
    knobs_quiet();
    k_full_set  = 1;
    k_zc        = 3000;
    k_sweep     = 40 * 360;
    k_sweep_inc = 190;
    run_scenario("light-load sweep", 32 * k_sweep, 11, 18, 1'b1, 10'd360,
                 '{C_START, C_CARRY_ADD, C_CARRY_FIRE, C_SKIP_SHORT});

    // The same sweep in forced conduction, skipped periods low
    knobs_quiet();
    k_full_set  = 1;
    k_sweep     = 40 * 360;
    k_sweep_inc = 190;
    run_scenario("forced sweep", 32 * k_sweep, 11, 18, 1'b0, 10'd360,
                 '{C_START, C_CARRY_ADD, C_CARRY_FIRE, C_FORCED_CARRY, C_FORCED_SKIP_LOW});

    // Ramp steps against random states, counts and total currents
    knobs_quiet();
    k_set_change    = 20;
    k_period_change = 10;
    k_duty_max      = 6000;
    k_duty_min      = 0;
    k_trim          = 500;
    k_trim_change   = 100;
    k_ramp          = 60;
    k_ramp_in       = 40;
    k_itot          = 300;
    k_itot_max      = 4000;
    k_skip_toggle   = 4;
    k_zc            = 1500;
    k_open          = 2;
    run_scenario("ramp steps", 2 * seed_cycles, 11, 18, 1'b0, 10'd360,
                 '{
                     C_RAMP_IN_STEP,
                     C_RAMP_OUT_STEP,
                     C_RAMP_ON_STEP,
                     C_RAMP_NO_ON,
                     C_RAMP_SAT,
                     C_RAMP_CUT,
                     C_RAMP_HALF,
                     C_FORCED_CARRY,
                     C_CARRY_CLEAR_RELEASE
                 });

    // Output rule against the carry, conduction flags, RAMP_IN and the clears
    knobs_quiet();
    k_set_change  = 20;
    k_duty_max    = 6000;
    k_duty_min    = 0;
    k_trim        = 800;
    k_trim_change = 200;
    k_zc          = 3000;
    k_zc_flip     = 30;
    k_ss_toggle   = 300;
    k_skip_toggle = 15;
    k_states      = 60;
    k_ramp_in     = 40;
    run_scenario("output rule", 2 * seed_cycles, 14, 18, 1'b1, 10'd400,
                 '{
                     C_CARRY_ADD,
                     C_CARRY_FIRE,
                     C_CARRY_CLEAR_RELEASE,
                     C_CARRY_CLEAR_OFF,
                     C_CARRY_CLEAR_MEMBER,
                     C_RULE_SKIP,
                     C_RULE_OVER_CARRY,
                     C_RULE_OVER_PULSE,
                     C_RULE_BLOCKED_CCM,
                     C_RULE_RAMP_IN,
                     C_OPEN_HOLDS_CARRY,
                     C_SKIP_SS
                 });

    // Truncation and overcurrent skips
    knobs_quiet();
    k_set_change  = 20;
    k_duty_max    = 50000;
    k_duty_min    = 15000;
    k_oc          = 8000;
    k_skip_toggle = 20;
    k_zc          = 1000;
    run_scenario("truncation", seed_cycles, 11, 18, 1'b0, 10'd600, '{C_TRUNC, C_SKIP_OC});

    // Fast override with overcurrent during it
    knobs_quiet();
    k_set_change  = 20;
    k_duty_max    = 30000;
    k_duty_min    = 5000;
    k_fast        = 150;
    k_fast_len    = 400;
    k_oc          = 3000;
    k_skip_toggle = 20;
    k_zc          = 1000;
    run_scenario("fast", seed_cycles, 11, 18, 1'b0, 10'd450,
                 '{C_FAST_RISE, C_FAST_BLOCKED, C_FAST_END, C_TRUNC});

    // Drive withdrawal and forced low
    knobs_quiet();
    k_set_change = 20;
    k_duty_max   = 40000;
    k_duty_min   = 10000;
    k_drop       = 40;
    k_force      = 15;
    run_scenario("drive", seed_cycles, 30, 25, 1'b0, 10'd700, '{C_WITHDRAWN, C_FORCE_LOW, C_START});

    // Duty with a pattern at half the master period, every slot at one mean
    knobs_quiet();
    k_duty_max  = 4160;
    k_duty_min  = 4140;
    k_pattern   = 1;
    k_full_set  = 1;
    k_bias_warm = 4 * (1 << BIAS_SHIFT);
    run_scenario("slot bias", 16 * (1 << BIAS_SHIFT), 11, 18, 1'b0, 10'd360,
                 '{C_START, C_BIAS, C_BIAS_RUN});

    // The same with the drive of one phase lost after the correction settled
    k_lost = 4;
    run_scenario("slot bias, drive lost", 16 * (1 << BIAS_SHIFT), 11, 18, 1'b0, 10'd360,
                 '{C_START, C_BIAS, C_BIAS_RUN, C_BIAS_WAIT});

    // Everything at once, truncate and hold not always equal
    knobs_quiet();
    k_set_change    = 80;
    k_empty_set     = 6000;
    k_period_change = 60;
    k_duty_max      = 65535;
    k_duty_min      = 0;
    k_trim          = 6000;
    k_trim_change   = 200;
    k_drop          = 10;
    k_oc            = 2000;
    k_oc_split      = 3000;
    k_force         = 5;
    k_fast          = 60;
    k_fast_len      = 200;
    k_zc            = 1500;
    k_ss_toggle     = 40;
    k_skip_toggle   = 40;
    k_ramp          = 40;
    k_ramp_in       = 20;
    k_open          = 10;
    k_itot          = 200;
    k_itot_max      = 16000;
    run_scenario("mixed", 2 * seed_cycles, 15, 22, 1'b0, 10'd360,
                 '{C_START, C_TRUNC, C_FAST_RISE, C_N_CHANGE, C_P_CHANGE, C_ZC_TRI});

    if (failed != 0) $fatal(1, "%0d passed, %0d failed", passed, failed);
    $display("%0d passed, %0d failed", passed, failed);
    running = 1'b0;
  end

endmodule
