// =============================================================================
// tb_protect.sv : unit testbench for protection and latched causes
// =============================================================================

`timescale 1ns / 1ps

module tb_protect;

  import mrm_pkg::*;
  import mrm_reg_pkg::*;

  // ---------------------------------------------------------------------------
  // Limits and run length
  // ---------------------------------------------------------------------------
  // The DPWM adds one cycle to the overcurrent path, so protection has two of
  // the five cycles from the strobe at the port to the end of the pulse.
  localparam int OC_LIMIT_CYCLES = 2;
  localparam int NSEGMENT = 40;
  localparam int SEGMENT_CYCLES = 2500;
  localparam int MAX_REPORTS = 20;

  // Cause bits in register order
  localparam int C_OC = 0;
  localparam int C_STAGE = 1;
  localparam int C_LOST = 2;
  localparam int C_WAKE = 3;
  localparam int C_STUCK = 4;
  localparam int R_OV = 0;
  localparam int R_UV = 1;
  localparam int R_VIN_UV = 2;
  localparam int R_NONE = 3;
  localparam int R_SS_TIMEOUT = 4;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                   clk;
  logic                   rst_n;
  cfg_t                   cfg;
  logic         [NPH-1:0] imon_valid;
  imon_t        [NPH-1:0] imon_data;
  logic                   err_valid;
  verr_t                  err_raw;
  logic                   vinf_valid;
  vinf_t                  vinf;
  logic         [NPH-1:0] ready_sync;
  logic         [NPH-1:0] fault_sync;
  logic         [NPH-1:0] phase_en;
  loop_state_e            loop_state;
  logic         [NPH-1:0] period_start;
  logic         [NPH-1:0] truncated;
  logic         [NPH-1:0] switching;
  logic         [NPH-1:0] phase_on;
  logic                   accept;
  logic                   trunc_flag;
  logic                   ss_timeout;
  logic         [NPH-1:0] evt_wake_timeout;
  logic         [NPH-1:0] evt_ready_stuck;
  logic         [NPH-1:0] evt_ready_lost;
  rail_cause_t            rail_cause_clr;
  phase_cause_t [NPH-1:0] phase_cause_clr;
  rail_cause_t            rail_cause;
  phase_cause_t [NPH-1:0] phase_cause;
  logic                   rail_trip;
  logic         [NPH-1:0] truncate;
  logic         [NPH-1:0] oc_hold;
  logic         [NPH-1:0] drive_ok;
  logic         [NPH-1:0] force_low;
  logic         [NPH-1:0] usable;
  logic                   rail_run;
  logic                   vin_uv;

  mrm_protect u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_imon_valid      (imon_valid),
      .i_imon_data       (imon_data),
      .i_err_valid       (err_valid),
      .i_err_raw         (err_raw),
      .i_vinf_valid      (vinf_valid),
      .i_vinf            (vinf),
      .i_ready_sync      (ready_sync),
      .i_fault_sync      (fault_sync),
      .i_phase_en        (phase_en),
      .i_loop_state      (loop_state),
      .i_period_start    (period_start),
      .i_truncated       (truncated),
      .i_switching       (switching),
      .i_phase_on        (phase_on),
      .i_accept          (accept),
      .o_trunc_flag      (trunc_flag),
      .i_ss_timeout      (ss_timeout),
      .i_evt_wake_timeout(evt_wake_timeout),
      .i_evt_ready_stuck (evt_ready_stuck),
      .i_evt_ready_lost  (evt_ready_lost),
      .i_rail_cause_clr  (rail_cause_clr),
      .i_phase_cause_clr (phase_cause_clr),
      .o_rail_cause      (rail_cause),
      .o_phase_cause     (phase_cause),
      .o_rail_trip       (rail_trip),
      .o_truncate        (truncate),
      .o_oc_hold         (oc_hold),
      .o_drive_ok        (drive_ok),
      .o_force_low       (force_low),
      .o_usable          (usable),
      .o_rail_run        (rail_run),
      .o_vin_uv          (vin_uv)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Causes latch at the clock edge that ends the cycle of their event, so they
  // are seen in the next cycle. A level cause (stage fault, Vin undervoltage,
  // no phase, a voltage run that has reached its count) latches at every edge
  // at which it holds. Drive permissions follow the inputs of their own cycle.
  longint           cycle;
  int               passed;
  int               failed;

  bit     [NPH-1:0] m_oc;
  int               m_run              [NPH];
  bit     [NPH-1:0] m_seen;
  bit     [    4:0] m_phase            [NPH];
  int               m_ov_run;
  int               m_uv_run;
  bit               m_above;
  bit               m_vin_uv;
  bit     [    4:0] m_rail;
  bit               m_trip;
  bit     [NPH-1:0] m_trunc_run;
  bit               m_trunc_flag;
  bit               m_prebias_seen;
  int               m_prebias;
  int               seen_trunc_flag;
  int               seen_prebias_hold;

  int               oc_latency_max;
  int               seen_oc_latch;
  int               seen_ov_latch;
  int               seen_uv_latch;
  int               seen_vin_latch;
  int               seen_none_latch;
  int               seen_timeout_latch;
  int               seen_force_low;
  int               seen_set_wins;
  int               choice;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_REPORTS) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic void model_reset();
    m_oc           = '0;
    m_seen         = '0;
    m_ov_run       = 0;
    m_uv_run       = 0;
    m_above        = 1'b0;
    m_vin_uv       = 1'b1;
    m_rail         = '0;
    m_trip         = 1'b0;
    m_trunc_run    = '0;
    m_trunc_flag   = 1'b0;
    m_prebias_seen = 1'b0;
    m_prebias      = 0;
    for (int p = 0; p < NPH; p++) begin
      m_run[p]   = 0;
      m_phase[p] = '0;
    end
  endfunction

  function automatic bit m_fault(int p);
    return m_phase[p] != '0;
  endfunction

  function automatic logic [NPH-1:0] m_usable();
    logic [NPH-1:0] result;
    for (int p = 0; p < NPH; p++) result[p] = cfg.populated[p] && !m_fault(p);
    return result;
  endfunction

  // A live Vin undervoltage or an empty usable set stops the rail at once
  function automatic bit m_rail_run();
    return cfg.rail_en && (m_rail == '0) && !m_vin_uv && (m_usable() != '0);
  endfunction

  function automatic int at_least_one(int count);
    return (count == 0) ? 1 : count;
  endfunction

  // Outputs of the present cycle
  function automatic void compare();
    logic [NPH-1:0] exp_drive;
    logic [NPH-1:0] exp_force;
    for (int p = 0; p < NPH; p++) begin
      exp_drive[p] = m_rail_run() && phase_en[p] && ready_sync[p] && !m_fault(p);
      exp_force[p] = m_rail[R_OV] && m_above && phase_en[p] && ready_sync[p] && !m_fault(p);
      check(phase_cause[p] == m_phase[p], $sformatf(
            "phase %0d causes %b, expected %b", p, phase_cause[p], m_phase[p]));
    end
    check(truncate == m_oc, $sformatf("truncate %b, expected %b", truncate, m_oc));
    check(oc_hold == m_oc, $sformatf("oc hold %b, expected %b", oc_hold, m_oc));
    check(rail_cause == m_rail, $sformatf("rail causes %b, expected %b", rail_cause, m_rail));
    check(rail_trip == m_trip, $sformatf("rail trip %b, expected %b", rail_trip, m_trip));
    check(vin_uv == m_vin_uv, $sformatf("vin uv %b, expected %b", vin_uv, m_vin_uv));
    check(usable == m_usable(), $sformatf("usable %b, expected %b", usable, m_usable()));
    check(rail_run == m_rail_run(), $sformatf("rail run %b, expected %b", rail_run, m_rail_run()));
    check(drive_ok == exp_drive, $sformatf("drive ok %b, expected %b", drive_ok, exp_drive));
    check(force_low == exp_force, $sformatf("force low %b, expected %b", force_low, exp_force));
    check(trunc_flag == m_trunc_flag, $sformatf(
          "truncation flag %b, expected %b", trunc_flag, m_trunc_flag));
    if (force_low != '0) seen_force_low++;
  endfunction

  // State after the clock edge that ends the present cycle
  function automatic void model_step();
    bit [NPH-1:0] old_usable;
    bit [    4:0] rail_cond;
    bit [    4:0] rail_set;
    bit [NPH-1:0] limited;
    bit [    4:0] phase_set;
    bit           err_above;
    bit           err_below;
    int           ov_limit;

    if (!rst_n) begin
      model_reset();
      return;
    end

    old_usable = m_usable();

    // Truncation runs and the flag of an accepted sample, from the state before this edge
    limited = m_trunc_run | truncated;
    if (accept) m_trunc_flag = (phase_on != '0) && ((phase_on & ~limited) == '0);
    for (int p = 0; p < NPH; p++) begin
      if (!switching[p]) m_trunc_run[p] = 1'b0;
      else if (truncated[p]) m_trunc_run[p] = 1'b1;
      else if (period_start[p] && !m_seen[p]) m_trunc_run[p] = 1'b0;
    end
    if (accept && m_trunc_flag) seen_trunc_flag++;

    // Overcurrent and consecutive truncated periods
    for (int p = 0; p < NPH; p++) begin
      phase_set = '0;
      if (imon_valid[p]) m_oc[p] = imon_data[p] >= cfg.oc_limit[p];

      if (period_start[p]) begin
        if (!m_seen[p]) m_run[p] = 0;
        m_seen[p] = 1'b0;
      end
      if (truncated[p] && !m_seen[p]) begin
        m_seen[p] = 1'b1;
        m_run[p]  = (m_run[p] < 255) ? m_run[p] + 1 : 255;
        if (cfg.oc_count != 0 && m_run[p] >= int'(cfg.oc_count)) begin
          phase_set[C_OC] = 1'b1;
          m_run[p]        = 0;
          seen_oc_latch++;
        end
      end

      phase_set[C_STAGE] = fault_sync[p] && cfg.populated[p];
      phase_set[C_LOST]  = evt_ready_lost[p];
      phase_set[C_WAKE]  = evt_wake_timeout[p];
      phase_set[C_STUCK] = evt_ready_stuck[p];
      if ((phase_set & phase_cause_clr[p] & m_phase[p]) != '0) seen_set_wins++;
      m_phase[p] = (m_phase[p] & ~phase_cause_clr[p]) | phase_set;
    end

    // Error sample runs
    // Outside CLOSED the OV threshold is min(max(OV_TH, e0 + 20), 510), with e0
    // the first sample after the loop leaves OFF
    if (loop_state == LOOP_OFF) m_prebias_seen = 1'b0;
    if (err_valid && loop_state != LOOP_OFF && !m_prebias_seen) begin
      m_prebias_seen = 1'b1;
      m_prebias      = int'(err_raw) + 20;
      if (m_prebias < int'(cfg.ov_th)) m_prebias = int'(cfg.ov_th);
      if (m_prebias > 510) m_prebias = 510;
    end
    ov_limit = (loop_state == LOOP_CLOSED) ? int'(cfg.ov_th) : m_prebias;

    if (err_valid) begin
      err_above = int'(err_raw) > ov_limit;
      if (err_above && loop_state != LOOP_CLOSED && int'(err_raw) <= int'(cfg.ov_th) + 20 &&
          ov_limit > int'(cfg.ov_th))
        seen_prebias_hold++;
      if (!err_above && loop_state != LOOP_CLOSED && int'(err_raw) > int'(cfg.ov_th))
        seen_prebias_hold++;
      if (loop_state == LOOP_OFF) err_above = 1'b0;
      err_below = $signed(err_raw) < $signed(cfg.uv_th);
      m_ov_run  = err_above ? ((m_ov_run < 255) ? m_ov_run + 1 : 255) : 0;
      m_uv_run  = err_below ? ((m_uv_run < 255) ? m_uv_run + 1 : 255) : 0;
      m_above   = $signed(err_raw) > $signed(cfg.ov_th);
    end
    if (loop_state != LOOP_CLOSED) m_uv_run = 0;

    // Rail causes latch only while the rail is enabled
    rail_cond[R_OV]         = m_ov_run >= at_least_one(int'(cfg.ov_count));
    rail_cond[R_UV]         = m_uv_run >= at_least_one(int'(cfg.uv_count));
    rail_cond[R_VIN_UV]     = m_vin_uv;
    rail_cond[R_NONE]       = old_usable == '0;
    rail_cond[R_SS_TIMEOUT] = ss_timeout;
    rail_set                = cfg.rail_en ? rail_cond : '0;
    m_trip                  = (rail_set & ~m_rail) != '0;
    if (rail_set[R_OV] && !m_rail[R_OV]) seen_ov_latch++;
    if (rail_set[R_UV] && !m_rail[R_UV]) seen_uv_latch++;
    if (rail_set[R_VIN_UV] && !m_rail[R_VIN_UV]) seen_vin_latch++;
    if (rail_set[R_NONE] && !m_rail[R_NONE]) seen_none_latch++;
    if (rail_set[R_SS_TIMEOUT] && !m_rail[R_SS_TIMEOUT]) seen_timeout_latch++;
    m_rail = (m_rail & ~rail_cause_clr) | rail_set;

    // Vin undervoltage flag with hysteresis
    if (vinf_valid) begin
      if (int'(vinf) < int'(cfg.vinuv_th)) m_vin_uv = 1'b1;
      else if (int'(vinf) >= int'(cfg.vinuv_th) + int'(cfg.vinuv_hyst)) m_vin_uv = 1'b0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle driver
  // ---------------------------------------------------------------------------
  // Inputs for the cycle are set after the falling edge. The outputs are read
  // once the combinational ones have followed them.
  task automatic tick(input bit compare_outputs = 1'b1);
    #0.1;
    if (compare_outputs) compare();
    model_step();
    @(negedge clk);
    cycle++;
    imon_valid       = '0;
    err_valid        = 1'b0;
    vinf_valid       = 1'b0;
    period_start     = '0;
    truncated        = '0;
    accept           = 1'b0;
    ss_timeout       = 1'b0;
    evt_wake_timeout = '0;
    evt_ready_stuck  = '0;
    evt_ready_lost   = '0;
    rail_cause_clr   = '0;
    phase_cause_clr  = '0;
  endtask

  task automatic ticks(input int count);
    repeat (count) tick();
  endtask

  task automatic reset_block(input int cycles);
    rst_n = 1'b0;
    repeat (cycles) tick();
    rst_n = 1'b1;
  endtask

  task automatic clear_all();
    rail_cause_clr  = '1;
    phase_cause_clr = '1;
    tick();
  endtask

  // Software that sets the rail enable and sees it cleared by a trip
  task automatic set_rail_en(input bit value);
    cfg.rail_en = value;
  endtask

  function automatic void default_config();
    cfg            = '0;
    cfg.populated  = '1;
    cfg.oc_count   = 8'd3;
    cfg.ov_th      = 10'sd200;
    cfg.ov_count   = 8'd4;
    cfg.uv_th      = -10'sd200;
    cfg.uv_count   = 8'd4;
    cfg.vinuv_th   = 16'd28800;
    cfg.vinuv_hyst = 16'd1600;
    for (int p = 0; p < NPH; p++) cfg.oc_limit[p] = 12'd3000;
  endfunction

  task automatic strobe_all(input imon_t code);
    imon_valid = '1;
    for (int p = 0; p < NPH; p++) imon_data[p] = code;
  endtask

  task automatic error_sample(input int value);
    err_valid = 1'b1;
    err_raw   = verr_t'(value);
  endtask

  task automatic vin_sample(input int value);
    vinf_valid = 1'b1;
    vinf       = vinf_t'(value);
  endtask

  // Brings the rail up with Vin good and every cause clear
  task automatic rail_up();
    vin_sample(30400);
    tick();
    clear_all();
    set_rail_en(1'b1);
    tick();
    check(rail_run, "rail does not run after a clean start");
  endtask

  // ---------------------------------------------------------------------------
  // Directed checks
  // ---------------------------------------------------------------------------
  task automatic test_overcurrent_latency();
    for (int round = 0; round < 64; round++) begin
      // Every channel strobes in one cycle, some above and some below the limit
      imon_valid = '1;
      for (int p = 0; p < NPH; p++) begin
        cfg.oc_limit[p] = imon_t'($urandom_range(1, 4094));
        choice = $urandom_range(0, 3);
        case (choice)
          0:       imon_data[p] = cfg.oc_limit[p];
          1:       imon_data[p] = cfg.oc_limit[p] - 1'b1;
          default: imon_data[p] = imon_t'($urandom_range(0, 4095));
        endcase
      end
      for (int p = 0; p < NPH; p++) begin
        logic expected;
        expected = imon_data[p] >= cfg.oc_limit[p];
        if (expected != truncate[p]) begin
          fork
            automatic int   phase = p;
            automatic logic want = expected;
            automatic int   latency = 0;
            begin
              do begin
                @(negedge clk);
                latency++;
              end while (truncate[phase] != want && latency < 4);
              if (latency > oc_latency_max) oc_latency_max = latency;
              check(latency <= OC_LIMIT_CYCLES, $sformatf(
                    "phase %0d overcurrent seen after %0d cycles", phase, latency));
            end
          join_none
        end
      end
      tick();
      ticks(NPH - 1 + $urandom_range(0, 4));
    end
    wait fork;
  endtask

  task automatic test_overcurrent_count();
    // Three truncated periods in a row latch with OC_COUNT = 3
    cfg.oc_count = 8'd3;
    clear_all();
    for (int period = 0; period < 6; period++) begin
      period_start[2] = 1'b1;
      tick();
      // Periods 0, 1 truncated, 2 clean, 3, 4, 5 truncated
      if (period != 2) truncated[2] = 1'b1;
      tick();
      tick();
      check(phase_cause[2][C_OC] == (period == 5), $sformatf(
            "overcurrent after truncated period %0d is %b", period, phase_cause[2][C_OC]));
    end
    check(!usable[2], "phase with overcurrent still usable");
    check(usable == 8'hFB, "other phases lost");

    // A skipped period reports at its own start
    clear_all();
    for (int period = 0; period < 3; period++) begin
      period_start[5] = 1'b1;
      truncated[5]    = 1'b1;
      tick();
      tick();
    end
    check(phase_cause[5][C_OC], "three skipped periods did not latch");

    // OC_COUNT = 0 never latches
    cfg.oc_count = 8'd0;
    clear_all();
    for (int period = 0; period < 300; period++) begin
      period_start[0] = 1'b1;
      truncated[0]    = 1'b1;
      tick();
    end
    check(!phase_cause[0][C_OC], "OC_COUNT zero latched");
    cfg.oc_count = 8'd3;
    clear_all();
  endtask

  task automatic test_phase_causes();
    clear_all();

    // Stage fault latches on populated phases only
    cfg.populated = 8'h7F;
    fault_sync = 8'h81;
    tick();
    fault_sync = '0;
    tick();
    check(phase_cause[0][C_STAGE], "stage fault on phase 0 not latched");
    check(!phase_cause[7][C_STAGE], "stage fault latched on unpopulated phase 7");
    check(usable == 8'h7E, $sformatf("usable %b after stage fault", usable));

    // Phase manager reports
    evt_ready_lost[1]   = 1'b1;
    evt_wake_timeout[2] = 1'b1;
    evt_ready_stuck[3]  = 1'b1;
    tick();
    check(phase_cause[1][C_LOST] && phase_cause[2][C_WAKE] && phase_cause[3][C_STUCK],
          "phase manager reports not latched");

    // Write one to clear, and a set in the same cycle wins
    phase_cause_clr[1]  = 5'b00100;
    phase_cause_clr[2]  = 5'b01000;
    evt_wake_timeout[2] = 1'b1;
    tick();
    check(!phase_cause[1][C_LOST], "ready lost not cleared");
    check(phase_cause[2][C_WAKE], "clear won over a set");
    cfg.populated = '1;
    clear_all();
    check(usable == '1, "phases not usable after every cause cleared");
  endtask

  task automatic test_rail_causes();
    clear_all();
    set_rail_en(1'b0);

    // Rail causes do not latch while the rail is disabled
    vin_sample(100);
    tick();
    tick();
    check(vin_uv && rail_cause == '0, "Vin cause latched with the rail disabled");

    // Vin hysteresis: falls at VINUV_TH + VINUV_HYST, rises below VINUV_TH
    vin_sample(28800 + 1600 - 1);
    tick();
    check(vin_uv, "Vin flag fell inside the hysteresis");
    vin_sample(28800 + 1600);
    tick();
    check(!vin_uv, "Vin flag did not fall at VINUV_TH + VINUV_HYST");
    vin_sample(28800);
    tick();
    check(!vin_uv, "Vin flag rose at VINUV_TH");
    vin_sample(28799);
    tick();
    check(vin_uv, "Vin flag did not rise below VINUV_TH");

    // Enabling the rail with Vin low trips it
    set_rail_en(1'b1);
    tick();
    check(!rail_run && rail_cause[R_VIN_UV] && rail_trip, "Vin undervoltage did not trip");
    tick();
    check(!rail_trip, "rail trip longer than one cycle");
    set_rail_en(1'b0);
    rail_up();

    // Outside CLOSED the threshold is 20 above the first sample after OFF
    loop_state = LOOP_OFF;
    tick();
    loop_state = LOOP_WAIT;
    repeat (6) begin
      error_sample(300);
      tick();
    end
    check(!rail_cause[R_OV], "OV latched at the pre-bias level in WAIT");
    loop_state = LOOP_SS;
    error_sample(320);
    tick();
    loop_state = LOOP_SS_CLOSED;
    repeat (5) begin
      error_sample(320);
      tick();
    end
    check(!rail_cause[R_OV], "OV latched at the pre-bias level plus 20");
    repeat (4) begin
      error_sample(321);
      tick();
    end
    check(rail_cause[R_OV], "OV not latched above the pre-bias level plus 20");
    set_rail_en(1'b0);
    loop_state = LOOP_OFF;
    error_sample(300);
    tick();
    rail_up();

    // The soft-start threshold stops at 510, so a clipped sample counts
    loop_state = LOOP_WAIT;
    repeat (4) begin
      error_sample(511);
      tick();
    end
    check(rail_cause[R_OV], "clipped samples did not latch OV in soft start");
    set_rail_en(1'b0);
    loop_state = LOOP_OFF;
    error_sample(300);
    tick();
    rail_up();

    loop_state = LOOP_CLOSED;

    // OV_COUNT = 4: three samples above, one at the threshold, four above
    for (int n = 0; n < 3; n++) begin
      error_sample(201);
      tick();
    end
    error_sample(200);
    tick();
    for (int n = 0; n < 4; n++) begin
      check(!rail_cause[R_OV], $sformatf("OV latched after %0d samples", n));
      error_sample(201);
      tick();
    end
    check(rail_cause[R_OV] && rail_trip && !rail_run, "OV not latched after four samples");
    set_rail_en(1'b0);

    // The overvoltage hold keeps enabled, ready phases LOW until a low sample
    phase_en   = 8'h0F;
    ready_sync = 8'h3C;
    tick();
    check(force_low == 8'h0C, $sformatf("force low %b", force_low));
    check(drive_ok == '0, "drive allowed under OV");
    ready_sync = 8'h3E;
    #0.1;
    check(force_low == 8'h0E, "force low not combinational from ready");
    error_sample(200);
    tick();
    check(force_low == '0, "force low held after a sample at OV_TH");
    phase_en = '0;
    ready_sync = '0;

    // OV_COUNT = 0 acts as one
    cfg.ov_count = 8'd0;
    rail_up();
    error_sample(201);
    tick();
    check(rail_cause[R_OV], "OV_COUNT zero did not latch on one sample");
    cfg.ov_count = 8'd4;
    set_rail_en(1'b0);

    // UV counts only while the loop is closed
    cfg.uv_count = 8'd2;
    rail_up();
    loop_state = LOOP_SS;
    repeat (5) begin
      error_sample(-201);
      tick();
    end
    check(!rail_cause[R_UV], "UV latched outside CLOSED");
    loop_state = LOOP_CLOSED;
    error_sample(-201);
    tick();
    check(!rail_cause[R_UV], "UV latched on the first closed sample");
    error_sample(-201);
    tick();
    check(rail_cause[R_UV], "UV not latched after two closed samples");
    set_rail_en(1'b0);
    loop_state   = LOOP_OFF;
    cfg.uv_count = 8'd4;

    // No usable phase
    rail_up();
    cfg.populated = 8'h01;
    fault_sync    = 8'h01;
    tick();
    fault_sync = '0;
    tick();
    check(rail_cause[R_NONE] && rail_trip, "NO_PHASE not latched");
    cfg.populated = '1;
    set_rail_en(1'b0);
    clear_all();
  endtask

  // Runs longer than 255 samples saturate their counts and still latch as
  // soon as the rail is enabled. A sample in OFF restarts the OV run, so the
  // OV run is built with the loop CLOSED, as the UV run is.
  task automatic test_long_runs();
    clear_all();
    set_rail_en(1'b0);
    vin_sample(30400);
    tick();
    cfg.ov_count = 8'd255;
    loop_state   = LOOP_CLOSED;
    repeat (300) begin
      error_sample(201);
      tick();
    end
    check(rail_cause == '0, "OV latched while the rail was disabled");
    set_rail_en(1'b1);
    tick();
    check(rail_cause[R_OV] && rail_trip, "OV run of 300 samples did not latch at the rail start");
    set_rail_en(1'b0);
    loop_state = LOOP_OFF;
    error_sample(0);
    tick();
    clear_all();
    cfg.ov_count = 8'd4;

    cfg.uv_count = 8'd255;
    loop_state   = LOOP_CLOSED;
    repeat (300) begin
      error_sample(-201);
      tick();
    end
    check(rail_cause == '0, "UV latched while the rail was disabled");
    set_rail_en(1'b1);
    tick();
    check(rail_cause[R_UV] && rail_trip, "UV run of 300 samples did not latch at the rail start");
    set_rail_en(1'b0);
    loop_state = LOOP_OFF;
    error_sample(0);
    tick();
    clear_all();
    cfg.uv_count = 8'd4;
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic against the model
  // ---------------------------------------------------------------------------
  int imon_wait;
  int err_wait;
  int vin_wait;
  int period_wait[NPH];
  int truncate_at[NPH];

  function automatic void random_config();
    cfg.populated = ($urandom_range(0, 9) == 0) ? NPH'($urandom()) : '1;
    choice = $urandom_range(0, 4);
    case (choice)
      0:       cfg.oc_count = 8'd0;
      1:       cfg.oc_count = 8'd1;
      default: cfg.oc_count = 8'($urandom_range(2, 6));
    endcase
    cfg.ov_count   = 8'($urandom_range(0, 5));
    cfg.uv_count   = 8'($urandom_range(0, 5));
    cfg.ov_th      = verr_t'($urandom_range(0, 300));
    cfg.uv_th      = verr_t'(-int'($urandom_range(0, 300)));
    cfg.vinuv_th   = 16'($urandom_range(20000, 40000));
    cfg.vinuv_hyst = ($urandom_range(0, 3) == 0) ? 16'hFFFF : 16'($urandom_range(0, 2000));
    for (int p = 0; p < NPH; p++) cfg.oc_limit[p] = imon_t'($urandom_range(100, 4095));
  endfunction

  function automatic void random_inputs();
    // IMON, every channel in one cycle
    if (imon_wait == 0) begin
      imon_valid = '1;
      for (int p = 0; p < NPH; p++) begin
        imon_data[p] = imon_t'(int'(cfg.oc_limit[p]) + $urandom_range(0, 8) - 4);
      end
      imon_wait = NPH - 1 + $urandom_range(0, 12);
    end else begin
      imon_wait--;
    end

    // Error and Vin samples near their thresholds
    if (err_wait == 0) begin
      choice = $urandom_range(0, 3);
      case (choice)
        0:       err_raw = verr_t'(int'(cfg.ov_th) + $urandom_range(0, 2) - 1);
        1:       err_raw = verr_t'(int'($signed(cfg.uv_th)) + $urandom_range(0, 2) - 1);
        2:       err_raw = verr_t'($urandom_range(0, 1023));
        default: err_raw = verr_t'($urandom_range(0, 40) - 20);
      endcase
      err_valid = 1'b1;
      err_wait  = $urandom_range(0, 30);
    end else begin
      err_wait--;
    end
    if (vin_wait == 0) begin
      choice = $urandom_range(0, 2);
      case (choice)
        0: vinf = vinf_t'(int'(cfg.vinuv_th) + $urandom_range(0, 2) - 1);
        1: vinf = vinf_t'(int'(cfg.vinuv_th) + int'(cfg.vinuv_hyst) + $urandom_range(0, 2) - 1);
        default: vinf = vinf_t'($urandom_range(20000, 45000));
      endcase
      vinf_valid = 1'b1;
      vin_wait   = $urandom_range(5, 80);
    end else begin
      vin_wait--;
    end

    // Periods, most of them truncated
    for (int p = 0; p < NPH; p++) begin
      if (period_wait[p] == 0) begin
        period_start[p] = 1'b1;
        period_wait[p]  = $urandom_range(3, 12);
        truncate_at[p]  = ($urandom_range(0, 9) < 7) ? $urandom_range(0, period_wait[p]) : -1;
      end else begin
        period_wait[p]--;
      end
      if (truncate_at[p] == period_wait[p]) truncated[p] = 1'b1;
      if ($urandom_range(0, 40) == 0) truncated[p] = 1'b1;
    end

    // Power stages and phase manager
    for (int p = 0; p < NPH; p++) begin
      if ($urandom_range(0, 49) == 0) ready_sync[p] = !ready_sync[p];
      if ($urandom_range(0, 99) == 0) phase_en[p] = !phase_en[p];
      if (fault_sync[p]) fault_sync[p] = $urandom_range(0, 3) != 0;
      else fault_sync[p] = $urandom_range(0, 2999) == 0;
      evt_ready_lost[p]   = $urandom_range(0, 2999) == 0;
      evt_wake_timeout[p] = $urandom_range(0, 2999) == 0;
      evt_ready_stuck[p]  = $urandom_range(0, 2999) == 0;
    end
    if ($urandom_range(0, 199) == 0) begin
      case ($urandom_range(
          0, 4
      ))
        0: loop_state = LOOP_OFF;
        1: loop_state = LOOP_WAIT;
        2: loop_state = LOOP_SS;
        3: loop_state = LOOP_SS_CLOSED;
        default: loop_state = LOOP_CLOSED;
      endcase
    end
    if ($urandom_range(0, 19) == 0) loop_state = LOOP_CLOSED;

    // Switching set and the compensator's accepted samples
    for (int p = 0; p < NPH; p++) begin
      if ($urandom_range(0, 299) == 0) switching[p] = !switching[p];
    end
    accept = $urandom_range(0, 23) == 0;
    for (int p = 0; p < NPH; p++) begin
      if ($urandom_range(0, 399) == 0) phase_on[p] = !phase_on[p];
    end
    ss_timeout = $urandom_range(0, 1999) == 0;

    // Software: clears, rail enable, and the trip clearing RAIL_EN
    if ($urandom_range(0, 79) == 0) rail_cause_clr = 5'($urandom());
    for (int p = 0; p < NPH; p++) begin
      if ($urandom_range(0, 199) == 0) phase_cause_clr[p] = 5'($urandom());
    end
    if (rail_trip) cfg.rail_en = 1'b0;
    else if ($urandom_range(0, 299) == 0) cfg.rail_en = 1'b1;
    else if ($urandom_range(0, 1999) == 0) cfg.rail_en = 1'b0;
  endfunction

  task automatic random_traffic();
    imon_wait = 0;
    err_wait  = 0;
    vin_wait  = 0;
    for (int p = 0; p < NPH; p++) begin
      period_wait[p] = $urandom_range(0, 10);
      truncate_at[p] = -1;
    end
    for (int segment = 0; segment < NSEGMENT; segment++) begin
      random_config();
      for (int n = 0; n < SEGMENT_CYCLES; n++) begin
        random_inputs();
        // A reset in the middle of traffic
        if (segment == NSEGMENT / 2 && n == SEGMENT_CYCLES / 2) begin
          rst_n = 1'b0;
          tick();
          tick();
          rst_n = 1'b1;
          cfg.rail_en = 1'b0;
        end
        tick();
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    passed             = 0;
    failed             = 0;
    cycle              = 0;
    oc_latency_max     = 0;
    seen_oc_latch      = 0;
    seen_ov_latch      = 0;
    seen_uv_latch      = 0;
    seen_vin_latch     = 0;
    seen_none_latch    = 0;
    seen_timeout_latch = 0;
    seen_force_low     = 0;
    seen_set_wins      = 0;

    default_config();
    imon_valid        = '0;
    imon_data         = '0;
    err_valid         = 1'b0;
    err_raw           = '0;
    vinf_valid        = 1'b0;
    vinf              = '0;
    ready_sync        = '0;
    fault_sync        = '0;
    phase_en          = '0;
    loop_state        = LOOP_OFF;
    period_start      = '0;
    truncated         = '0;
    switching         = '1;
    phase_on          = '1;
    accept            = 1'b0;
    ss_timeout        = 1'b0;
    seen_trunc_flag   = 0;
    seen_prebias_hold = 0;
    evt_wake_timeout  = '0;
    evt_ready_stuck   = '0;
    evt_ready_lost    = '0;
    rail_cause_clr    = '0;
    phase_cause_clr   = '0;
    model_reset();

    @(negedge clk);
    rst_n = 1'b0;
    tick(1'b0);
    reset_block(2);

    // Reset state: every cause clear, Vin flag high
    check(vin_uv && rail_cause == '0 && !rail_run && usable == '1, "reset state");

    test_overcurrent_latency();
    test_overcurrent_count();
    test_phase_causes();
    test_rail_causes();
    test_long_runs();
    random_traffic();

    // The random run must have reached every cause
    check(seen_oc_latch > 0 && seen_ov_latch > 0 && seen_uv_latch > 0,
          "voltage or OC causes never latched");
    check(seen_vin_latch > 0 && seen_none_latch > 0, "Vin or no-phase causes never latched");
    check(seen_timeout_latch > 0, "soft-start timeout never latched");
    check(seen_force_low > 0 && seen_set_wins > 0, "force low or set-wins never seen");
    check(seen_trunc_flag > 0 && seen_prebias_hold > 0,
          "truncation flag or the soft-start OV threshold never seen");

    $display(
        "worst overcurrent latency %0d, latches OC %0d OV %0d UV %0d VIN %0d NONE %0d SS_TIMEOUT %0d",
        oc_latency_max, seen_oc_latch, seen_ov_latch, seen_uv_latch, seen_vin_latch,
        seen_none_latch, seen_timeout_latch);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_protect failed");
    $finish;
  end

endmodule
