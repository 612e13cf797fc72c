// =============================================================================
// tb_comp_flag.sv : output-rule flag and closed-ramp end bench
// =============================================================================

module tb_comp_flag;
  import mrm_pkg::*;
  import mrm_reg_pkg::*;

  // ---------------------------------------------------------------------------
  // Run length and timing
  // ---------------------------------------------------------------------------
  localparam int SAMPLE_GAP = 36;
  localparam int DUTY_LATENCY = 18;
  localparam int PT_DELAY = 3;
  localparam int WINDOW = 16;
  localparam int CLOSED_UPDATES = 6000;
  localparam int MAX_REPORTS = 40;
  localparam int MAX_START_UPDATES = 4000;

  // Reference formats
  localparam longint E_MAX = (1 << 17) - 1;
  localparam longint E_MIN = -(1 << 17);
  localparam longint Q_MAX = 65535;
  localparam longint BAND_MIN = 1024;
  localparam int WINDOW_LOW = -512;
  localparam int WINDOW_HIGH = 511;

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------
  logic               clk = 1'b0;
  logic               rst_n;
  cfg_t               cfg;
  logic               err_valid;
  verr_t              err_raw;
  verrf_t             err_filt;
  logic               share_valid;
  share_t             share;
  logic               rail_run;
  logic               accept;
  logic               duty_valid;
  duty_t              duty;
  loop_state_e        loop_state;
  logic               fast;
  logic               ss_skip;
  logic               ss_timeout;
  logic               e_valid;
  err_t               e_value;
  droop_t             droop;
  ufix_t              u_value;
  ufix_t              integ;
  logic        [15:0] drop_count;
  logic               coef_pending;

  always #5 clk = ~clk;

  mrm_comp u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_err_valid       (err_valid),
      .i_err_raw         (err_raw),
      .i_err_filt        (err_filt),
      .i_itot_valid      (1'b0),
      .i_itot            ('0),
      .i_share_valid     (share_valid),
      .i_share           (share),
      .i_ff_valid        (1'b1),
      .i_ff              (ff_t'(1 << 20)),
      .i_ff_stale        (1'b0),
      .i_rv_valid        (1'b1),
      .i_rv              (rv_t'(2863311)),
      .i_rv_ok           (1'b1),
      .i_rail_run        (rail_run),
      .i_phases_ready    (1'b1),
      .i_trunc_flag      (1'b0),
      .o_accept          (accept),
      .i_bank            ('0),
      .i_bank_change     (1'b0),
      .i_coef_commit     (1'b0),
      .i_coef_commit_bank('0),
      .i_drop_clr        (1'b0),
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
  // Checks
  // ---------------------------------------------------------------------------
  longint cycle = 0;
  int     passed = 0;
  int     failed = 0;
  int     reports = 0;
  int     flags_set = 0;
  int     flags_clear = 0;
  int     waits_seen = 0;

  always @(posedge clk) cycle <= cycle + 1;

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

  function automatic int range(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic longint sat_e(longint x);
    return (x > E_MAX) ? E_MAX : (x < E_MIN) ? E_MIN : x;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference of the loop state, the target, the window and the margin
  // ---------------------------------------------------------------------------
  loop_state_e ref_state;
  longint      ref_tgt;
  longint      ref_tstep;
  longint      ref_window   [WINDOW];
  longint      ref_sum;
  longint      ref_pt;
  longint      pt_pending;
  longint      pt_due;
  bit          ref_flag;

  function automatic void window_clear();
    for (int k = 0; k < WINDOW; k++) ref_window[k] = 0;
    ref_sum = 0;
  endfunction

  function automatic void ref_reset();
    ref_state  = LOOP_OFF;
    ref_tgt    = 0;
    ref_tstep  = 0;
    ref_pt     = 0;
    pt_due     = -1;
    pt_pending = 0;
    ref_flag   = 1'b0;
    window_clear();
  endfunction

  // Pulse term of the margin from one sharing strobe
  function automatic longint pulse_term(longint q);
    longint qc;
    qc = (q > Q_MAX) ? Q_MAX : q;
    return (qc * longint'(cfg.period) * longint'(cfg.skip_k)) >>> 16;
  endfunction

  // Flag of one closed update, then the window moves on
  function automatic bit flag_update(longint e, longint margin);
    longint sum;
    bit     flag;
    sum  = ref_sum + e - ref_window[WINDOW-1];
    flag = ((sum + (margin << 4)) <= 0) && (e <= 0);
    for (int k = WINDOW - 1; k > 0; k--) ref_window[k] = ref_window[k-1];
    ref_window[0] = e;
    ref_sum = sum;
    return flag;
  endfunction

  // One accepted sample, with the margin of its accept cycle. Returns the
  // state after the update.
  function automatic loop_state_e ref_update(int raw, longint filt, longint margin);
    longint ed;
    longint e;
    longint band;
    longint lag;
    longint tgt_new;
    bit     hold;
    bit     flag;
    bit     last;
    loop_state_e next;
    next = ref_state;
    ed   = sat_e(-filt);
    case (ref_state)
      LOOP_WAIT: begin
        ref_flag = (raw >= 0);
        if ((raw > WINDOW_LOW) && (raw < WINDOW_HIGH)) begin
          ref_tgt   = sat_e(-(longint'(raw) <<< 6));
          ref_tstep = (10 * longint'(cfg.vref) * longint'((cfg.ss_step == 0) ? 1 : cfg.ss_step) +
                       (1 << 15)) >>> 16;
          if (ref_tstep < 1) ref_tstep = 1;
          window_clear();
          next = LOOP_SS_CLOSED;
        end else begin
          next = LOOP_SS;
        end
      end
      LOOP_SS_CLOSED: begin
        band = (16 * ref_tstep > BAND_MIN) ? 16 * ref_tstep : BAND_MIN;
        lag  = (ref_tgt > 0) ? ed - ref_tgt : ref_tgt - ed;
        hold = (ref_tgt == 0) || (lag > band);
        if (hold) begin
          tgt_new = ref_tgt;
        end else if (ref_tgt > 0) begin
          tgt_new = (ref_tgt > ref_tstep) ? ref_tgt - ref_tstep : 0;
        end else begin
          tgt_new = (-ref_tgt > ref_tstep) ? ref_tgt + ref_tstep : 0;
        end
        ref_tgt  = tgt_new;
        e        = sat_e(ed - tgt_new);
        flag     = flag_update(e, margin);
        last     = (tgt_new == 0) && !flag && (e <= band);
        ref_flag = flag;
        if (last) next = LOOP_CLOSED;
        if (!last && (tgt_new == 0) && flag) waits_seen++;
      end
      LOOP_CLOSED: begin
        flag     = flag_update(ed, margin);
        ref_flag = flag && cfg.skip_en;
        if (flag) flags_set++;
        else flags_clear++;
      end
      default: ref_flag = 1'b0;
    endcase
    return next;
  endfunction

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  longint last_sample;
  int     out_raw;
  int     out_noise;

  // One cycle with an optional sample and sharing strobe. The reference
  // margin is the one visible in the cycle of the sample.
  task automatic tick(bit sample, int raw, bit strobe, longint q);
    longint margin;
    loop_state_e next;
    err_valid   = sample;
    err_raw     = verr_t'(raw);
    err_filt    = verrf_t'(longint'(raw) <<< 6);
    share_valid = strobe;
    share       = share_t'(q);

    // Pulse term from a strobe, presented three cycles later
    if (pt_due >= 0 && cycle >= pt_due) begin
      ref_pt = (ref_state == LOOP_OFF) ? 0 : pt_pending;
      pt_due = -1;
    end
    if (ref_state == LOOP_OFF) ref_pt = 0;
    if (strobe && ref_state != LOOP_OFF) begin
      pt_pending = pulse_term(q);
      pt_due     = cycle + PT_DELAY;
    end

    if (sample) begin
      margin = longint'(cfg.skip_margin) + ref_pt;
      next = ref_update(raw, longint'(raw) <<< 6, margin);
      @(posedge clk);
      #1;
      err_valid   = 1'b0;
      share_valid = 1'b0;
      wait_duty(next);
    end else begin
      @(posedge clk);
      #1;
      share_valid = 1'b0;
    end
  endtask

  // The update gives its duty within DUTY_LATENCY cycles. Its flag and state
  // are compared in the cycle after.
  task automatic wait_duty(loop_state_e next);
    int waited;
    waited = 0;
    while (!duty_valid && waited < DUTY_LATENCY + 2) begin
      @(posedge clk);
      #1;
      waited++;
    end
    check("duty_valid within the latency", longint'(duty_valid), 1);
    ref_state = next;
    @(posedge clk);
    #1;
    check("loop state", longint'(loop_state), longint'(ref_state));
    check("o_ss_skip", longint'(ss_skip), longint'(ref_flag));
    last_sample = cycle;
  endtask

  // Sample at the regular gap, with a sharing strobe at a random offset that
  // may fall on the sample itself or within the three cycles before it
  task automatic sample(int raw, int strobe_percent, int q_lo, int q_hi);
    int strobe_at;
    int k;
    strobe_at = chance(strobe_percent) ? range(0, SAMPLE_GAP - 1) : -1;
    k = 0;
    while (cycle < last_sample + SAMPLE_GAP - 1) begin
      tick(1'b0, 0, k == strobe_at, longint'(range(q_lo, q_hi)));
      k++;
    end
    tick(1'b1, raw, k == strobe_at || (strobe_at >= k), longint'(range(q_lo, q_hi)));
  endtask

  function automatic int clip_raw(longint raw);
    return (raw > 511) ? 511 : (raw < -512) ? -512 : int'(raw);
  endfunction

  // Noise of the window ADC, about 0.4 LSB rms
  function automatic int adc_noise();
    int r;
    r = range(0, 99);
    return (r < 8) ? -1 : (r > 91) ? 1 : 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Episodes
  // ---------------------------------------------------------------------------
  task automatic reset_unit();
    rst_n       = 1'b0;
    rail_run    = 1'b0;
    err_valid   = 1'b0;
    share_valid = 1'b0;
    share       = '0;
    err_raw     = '0;
    err_filt    = '0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    ref_reset();
    last_sample = cycle;
    repeat (30) tick(1'b0, 0, 1'b0, 0);
  endtask

  task automatic random_cfg();
    cfg.skip_en     = chance(80);
    cfg.skip_margin = chance(40) ? RST_SKIP_MARGIN : margin_t'(range(1, 300));
    cfg.skip_k      = chance(40) ? RST_SKIP_K : 8'(range(0, 255));
    cfg.period      = chance(50) ? period_t'(900) : period_t'(range(360, 900));
    cfg.ss_step     = 16'(range(16, 256));
    cfg.ss_timeout  = 16'd0;
  endtask

  // Soft start from an output raw0 codes from Vref. Below the setpoint the
  // output follows its target. Above it the load discharges the output by one
  // code every fall_every updates, so that the target reaches the setpoint
  // first and the ramp waits on the flag. Returns with the loop CLOSED or
  // after MAX_START_UPDATES.
  task automatic start(int raw0, int fall_every);
    longint out;
    int     updates;
    int     since_fall;
    rail_run = 1'b1;
    tick(1'b0, 0, 1'b0, 0);
    out = raw0;
    updates = 0;
    since_fall = 0;
    while (ref_state != LOOP_CLOSED && updates < MAX_START_UPDATES) begin
      if (raw0 < 0 && ref_state == LOOP_SS_CLOSED) begin
        out = (ref_tgt > ref_tstep) ? -((ref_tgt - ref_tstep) >>> 6) : 0;
      end else if (raw0 >= 0 && ref_state == LOOP_SS_CLOSED && out > 0) begin
        since_fall++;
        if (since_fall >= fall_every) begin
          out--;
          since_fall = 0;
        end
      end
      sample(clip_raw(out + adc_noise()), 30, 0, 2000);
      updates++;
    end
    check("soft start ends", longint'(ref_state == LOOP_CLOSED), 1);
  endtask

  // Closed-loop patterns: noise on an offset, steps over the margin and ramps
  task automatic closed_run(int updates);
    int offset;
    int left;
    int slope;
    offset = 0;
    left = 0;
    slope = 0;
    for (int n = 0; n < updates; n++) begin
      if (left == 0) begin
        left = range(5, 80);
        case (range(0, 3))
          0: begin
            offset = 0;
            slope = 0;
          end
          1: begin
            offset = range(-3, 3);
            slope = 0;
          end
          2: begin
            offset = range(2, 12);
            slope = 0;
          end
          default: begin
            offset = 0;
            slope = range(1, 3);
          end
        endcase
      end
      left--;
      offset += (slope != 0 && n % 2 == 0) ? slope : 0;
      if (chance(2)) begin
        cfg.skip_en = !cfg.skip_en;
      end
      sample(clip_raw(offset + adc_noise()), 40, 0, 6000);
    end
  endtask

  // Rail stop in closed operation, then a new start with an empty window
  task automatic stop_and_restart();
    rail_run = 1'b0;
    repeat (3) tick(1'b0, 0, 1'b0, 0);
    ref_state = LOOP_OFF;
    ref_pt = 0;
    pt_due = -1;
    window_clear();
    repeat (80) tick(1'b0, 0, 1'b0, 0);
    check("loop OFF after the stop", longint'(loop_state), longint'(LOOP_OFF));
    check("o_ss_skip clear in OFF", longint'(ss_skip), 0);
    ref_state = LOOP_WAIT;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg             = '0;
    cfg.vref        = RST_VREF;
    cfg.duty_max    = RST_DUTY_MAX;
    cfg.fp_entry    = RST_FP_ENTRY;
    cfg.fp_slope    = RST_FP_SLOPE;
    cfg.fp_max_on   = RST_FP_MAX_ON;
    cfg.fp_holdoff  = RST_FP_HOLDOFF;
    cfg.settle_band = RST_SETTLE_BAND;
    cfg.settle_count = RST_SETTLE_COUNT;
    cfg.min_on      = RST_MIN_ON;
    cfg.skip_en     = 1'b1;
    cfg.skip_margin = RST_SKIP_MARGIN;
    cfg.skip_k      = RST_SKIP_K;
    cfg.period      = period_t'(900);
    cfg.ss_step     = 16'd64;
    cfg.ss_timeout  = 16'd0;

    // Start from below the setpoint, then closed patterns
    reset_unit();
    ref_state = LOOP_WAIT;
    start(-40, 1);
    closed_run(CLOSED_UPDATES);

    // Pre-bias above the setpoint that the load discharges slowly: the ramp
    // waits while the window mean is over the margin
    for (int k = 0; k < 6; k++) begin
      stop_and_restart();
      random_cfg();
      start(range(4, 100), range(1, 12));
      closed_run(CLOSED_UPDATES / 6);
    end

    // Start below the setpoint in random settings
    for (int k = 0; k < 6; k++) begin
      stop_and_restart();
      random_cfg();
      start(-range(1, 200), 1);
      closed_run(CLOSED_UPDATES / 6);
    end

    $display("flag set in %0d closed updates, clear in %0d, %0d closed-ramp updates waited on it",
             flags_set, flags_clear, waits_seen);
    check("the flag was set and clear in CLOSED", longint'(flags_set > 0 && flags_clear > 0), 1);
    check("the closed ramp waited on the flag", longint'(waits_seen > 0), 1);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "output-rule flag bench failed");
    $finish;
  end

endmodule
