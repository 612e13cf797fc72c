// =============================================================================
// mrm_tests_protect.sv : protection, fault and reset tests at the top level
// =============================================================================

module mrm_tests_protect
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
  localparam real VREF_V = 0.75;
  localparam real CYCLES_PER_US = 360.0;
  localparam real RAIL_UP_US = 600.0;
  localparam real PLANT_L = 100.0e-9;
  localparam real PLANT_FCLK = 360.0e6;
  localparam real REGULATION_V = 0.04;
  localparam int IMON_PERIOD = 8;
  localparam int OC_LAT_MAX = 5;
  localparam int OFF_LAT_MAX = 3;
  localparam int REPORT_LAT_MAX = 8;
  localparam int SS_STEP_FAST = 64;
  localparam int FP_ENTRY_20MV = 2560;
  localparam int FP_EXIT_NEVER = 'h8000;
  localparam int FP_ONE_SHOT = 'hFFFF_0000;
  localparam int CODES_PER_A = 16;
  localparam int ZERO_CODE = 2048;
  localparam int UV_OFF = 'h0004_0200;
  localparam int TIMEOUT_TICKS = 7200;
  localparam int DIV_CYCLES = 17;

  // Cause bits
  localparam int C_OVERCURRENT = 0;
  localparam int C_STAGE_FAULT = 1;
  localparam int C_READY_LOST = 2;
  localparam int C_WAKE_TIMEOUT = 3;
  localparam int C_READY_STUCK = 4;
  localparam int R_OV = 0;
  localparam int R_UV = 1;
  localparam int R_VIN_UV = 2;
  localparam int R_NO_PHASE = 3;

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  function automatic bit own_test(input string name);
    case (name)
      "fault_oc", "fault_stage", "fault_ready_lost", "fault_wake_timeout", "fault_ready_stuck",
      "fault_ov", "fault_uv", "fault_vin_uv", "fault_no_phase", "overload_1mhz",
      "overload_400khz", "count_change_oc", "vin_uv_division", "shed_fast_path",
      "ramp_in_fault", "ramp_out_fault", "reset_traffic", "random_init", "fast_path_oc",
      "precharge_start", "skip_soft_start", "bank_steady_error", "imon_same_cycle":
      return 1;
      default: return 0;
    endcase
  endfunction

  // The monitors run from time zero in this module's own tests only
  bit watch = 0;
  initial begin
    string name;
    if ($value$plusargs("TEST=%s", name)) watch = own_test(name);
  end

  function automatic longint now();
    return tb.cycle;
  endfunction

  function automatic int offset_of(input int j, input int period, input int count);
    return (2 * j * period + count) / (2 * count);
  endfunction

  function automatic logic [PHASE_CAUSE_W-1:0] phase_cause_of(input int p);
    return tb.u_dut.phase_cause[p];
  endfunction

  function automatic logic [RAIL_CAUSE_W-1:0] rail_cause_now();
    return tb.u_dut.rail_cause;
  endfunction

  function automatic real limit_amps(input int p);
    return real'(int'(tb.u_dut.cfg.oc_limit[p]) - ZERO_CODE) / real'(CODES_PER_A);
  endfunction

  // Largest rise of an inductor current from one over-limit strobe to the end of its pulse
  function automatic real overshoot_bound(input real vin);
    return vin / PLANT_L / PLANT_FCLK * real'(IMON_PERIOD + OC_LAT_MAX + 1) + 0.2;
  endfunction

  // ---------------------------------------------------------------------------
  // Output monitors: reset state, faulted phases, stopped rail, held LOW
  // ---------------------------------------------------------------------------
  bit          rst_low_r = 0;
  bit          rst_seen_r = 0;
  int unsigned rst_checked = 0;
  int unsigned rst_errors = 0;
  int          high_len              [NPH];
  int          last_high_len         [NPH];
  int          cause_age             [NPH];
  bit          quiet_seen            [NPH];
  int          force_age             [NPH];
  int          rail_age = 0;
  int          phase_off_lat_max = 0;
  int          rail_off_lat_max = 0;
  int unsigned out_errors = 0;
  int unsigned force_low_cycles = 0;
  int unsigned pulse_count           [NPH];
  int unsigned start_count           [NPH];

  initial
    for (int p = 0; p < NPH; p++) begin
      high_len[p]    = 0;
      last_high_len[p] = 0;
      cause_age[p]   = 0;
      quiet_seen[p]  = 0;
      force_age[p]   = 0;
      pulse_count[p] = 0;
      start_count[p] = 0;
    end

  function automatic void out_error(input string what);
    out_errors++;
    if (out_errors <= 10) note($sformatf("output monitor: %s", what));
  endfunction

  always @(posedge i_clk) begin : output_monitor
    bit quiet;
    if (watch) begin
      // Outputs of the cycle after an edge that sampled the reset low
      if (rst_low_r) begin
        rst_checked++;
        if (tb.o_pwm !== '0 || tb.o_phase_en !== '0 || tb.o_irq !== 1'b0 ||
            tb.o_axil_bvalid !== 1'b0 || tb.o_axil_rvalid !== 1'b0) begin
          rst_errors++;
          if (rst_errors <= 5)
            note($sformatf(
                 "reset: pwm 0x%04h en 0x%02h irq %b bvalid %b rvalid %b after a reset edge",
                 tb.o_pwm,
                 tb.o_phase_en,
                 tb.o_irq,
                 tb.o_axil_bvalid,
                 tb.o_axil_rvalid
                 ));
        end
      end
      if (rst_seen_r && tb.u_dut.rst_n !== 1'b1) begin
        rst_checked++;
        if (tb.o_axil_awready !== 1'b0 || tb.o_axil_wready !== 1'b0 ||
            tb.o_axil_arready !== 1'b0) begin
          rst_errors++;
          if (rst_errors <= 5) note("reset: an AXI ready is high inside the reset");
        end
      end
      if (rst_seen_r && ($isunknown(
              tb.o_pwm
          ) || $isunknown(
              tb.o_phase_en
          ) || $isunknown(
              tb.o_irq
          ) || $isunknown(
              tb.o_axil_awready
          ) || $isunknown(
              tb.o_axil_wready
          ) || $isunknown(
              tb.o_axil_arready
          ) || $isunknown(
              tb.o_axil_bvalid
          ) || $isunknown(
              tb.o_axil_rvalid
          ))) begin
        rst_errors++;
        if (rst_errors <= 5) note("reset: a control output is unknown after the first reset edge");
      end
      rst_low_r = tb.i_rst_n !== 1'b1;
      if (rst_low_r) rst_seen_r = 1;

      // Faulted phases, the stopped rail and the overvoltage hold
      if (tb.u_dut.rst_n === 1'b1) begin
        for (int p = 0; p < NPH; p++) begin
          quiet = tb.o_pwm[p] == PWM_TRI && !tb.o_phase_en[p];
          cause_age[p] = (phase_cause_of(p) != 0) ? cause_age[p] + 1 : 0;
          if (cause_age[p] == 0) begin
            quiet_seen[p] = 0;
          end else if (quiet && !quiet_seen[p]) begin
            quiet_seen[p] = 1;
            if (cause_age[p] > phase_off_lat_max) phase_off_lat_max = cause_age[p];
          end
          if (cause_age[p] > OFF_LAT_MAX && !quiet)
            out_error($sformatf(
                      "phase %0d pwm %0d en %b with cause 0x%0h",
                      p,
                      tb.o_pwm[p],
                      tb.o_phase_en[p],
                      phase_cause_of(
                          p
                      )
                      ));
          force_age[p] = tb.u_dut.force_low[p] ? force_age[p] + 1 : 0;
          if (force_age[p] > 0) force_low_cycles++;
          if (force_age[p] > 2) begin
            if (!tb.o_phase_en[p])
              out_error($sformatf("phase %0d held LOW with its enable low", p));
            if (tb.o_pwm[p] != PWM_LOW &&
                !(tb.o_pwm[p] == PWM_HIGH && high_len[p] <= int'(tb.u_dut.cfg.min_on) + 1))
              out_error($sformatf("phase %0d pwm %0d while held LOW", p, tb.o_pwm[p]));
          end
        end
        rail_age = (rail_cause_now() != 0 && tb.u_dut.force_low == '0) ? rail_age + 1 : 0;
        if (rail_age > 0 && tb.o_pwm == '0 && tb.o_phase_en == '0 && rail_age > rail_off_lat_max &&
            rail_age <= OFF_LAT_MAX + 8)
          rail_off_lat_max = rail_age;
        if (rail_age > OFF_LAT_MAX && (tb.o_pwm != '0 || tb.o_phase_en != '0))
          out_error(
              $sformatf(
              "rail cause 0x%0h: pwm 0x%04h en 0x%02h", rail_cause_now(), tb.o_pwm, tb.o_phase_en));
      end else begin
        for (int p = 0; p < NPH; p++) begin
          cause_age[p] = 0;
          force_age[p] = 0;
        end
        rail_age = 0;
      end
    end
  end

  // Pulse lengths are counted at the falling edge, so every rising-edge block sees
  // the count that includes the cycle it samples
  always @(negedge i_clk) begin : pulse_tracker
    for (int p = 0; p < NPH; p++) begin
      last_high_len[p] = high_len[p];
      if (tb.u_dut.rst_n !== 1'b1) begin
        high_len[p] = 0;
      end else begin
        if (tb.u_dut.period_start[p]) start_count[p]++;
        if (tb.o_pwm[p] == PWM_HIGH) begin
          if (high_len[p] == 0) pulse_count[p]++;
          high_len[p]++;
        end else begin
          high_len[p] = 0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cause timing against the events one cycle earlier
  // ---------------------------------------------------------------------------
  logic        [         NPH-1:0][PHASE_CAUSE_W-1:0] pc_event_r;
  logic        [         NPH-1:0][PHASE_CAUSE_W-1:0] pc_prev_r;
  logic        [RAIL_CAUSE_W-1:0]                    rc_event_r;
  logic        [RAIL_CAUSE_W-1:0]                    rc_event_wr_r;
  logic        [RAIL_CAUSE_W-1:0]                    rc_prev_r;
  bit                                                cause_armed_r = 0;
  int unsigned                                       cause_rises = 0;
  int unsigned                                       cause_errors = 0;
  int                                                oc_run            [NPH];
  bit                                                oc_in_period      [NPH];
  int unsigned                                       oc_periods        [NPH];
  int                                                ov_run = 0;
  int                                                uv_run = 0;
  int unsigned                                       uv_blanked = 0;
  int                                                last_err = 0;
  longint                                            last_err_at = -1;

  initial
    for (int p = 0; p < NPH; p++) begin
      oc_run[p]       = 0;
      oc_in_period[p] = 0;
      oc_periods[p]   = 0;
    end

  function automatic void cause_error(input string what);
    cause_errors++;
    if (cause_errors <= 10) note($sformatf("cause monitor: %s", what));
  endfunction

  function automatic string cause_name(input bit rail, input int b);
    if (rail) begin
      case (b)
        R_OV: return "OV";
        R_UV: return "UV";
        R_VIN_UV: return "VIN_UV";
        default: return "NO_PHASE";
      endcase
    end
    case (b)
      C_OVERCURRENT: return "OVERCURRENT";
      C_STAGE_FAULT: return "STAGE_FAULT";
      C_READY_LOST: return "READY_LOST";
      C_WAKE_TIMEOUT: return "WAKE_TIMEOUT";
      default: return "READY_STUCK";
    endcase
  endfunction

  always @(posedge i_clk) begin : cause_monitor
    logic [NPH-1:0][PHASE_CAUSE_W-1:0] pc_now;
    logic [NPH-1:0][PHASE_CAUSE_W-1:0] pc_event;
    logic [RAIL_CAUSE_W-1:0] rc_now;
    logic [RAIL_CAUSE_W-1:0] rc_event;
    logic [RAIL_CAUSE_W-1:0] rc_event_wr;
    bit rail_en;
    bit rail_en_wr;
    int ov_count;
    int uv_count;

    if (!watch || tb.u_dut.rst_n !== 1'b1) begin
      cause_armed_r = 0;
      ov_run = 0;
      uv_run = 0;
      for (int p = 0; p < NPH; p++) begin
        oc_run[p]       = 0;
        oc_in_period[p] = 0;
      end
    end else begin
      for (int p = 0; p < NPH; p++) pc_now[p] = phase_cause_of(p);
      rc_now = rail_cause_now();

      // Latches against the events of the previous cycle
      if (cause_armed_r) begin
        for (int p = 0; p < NPH; p++)
        for (int b = 0; b < PHASE_CAUSE_W; b++) begin
          if (pc_now[p][b] && !pc_prev_r[p][b]) begin
            cause_rises++;
            if (!pc_event_r[p][b])
              cause_error($sformatf("phase %0d %s latched without its event", p, cause_name(0, b)));
          end
          if (pc_event_r[p][b] && !pc_now[p][b])
            cause_error($sformatf("phase %0d %s event not latched", p, cause_name(0, b)));
        end
        for (int b = 0; b < RAIL_CAUSE_W; b++) begin
          if (rc_now[b] && !rc_prev_r[b]) begin
            cause_rises++;
            if (!rc_event_wr_r[b])
              cause_error($sformatf("rail %s latched without its event", cause_name(1, b)));
          end
          if (rc_event_r[b] && !rc_now[b])
            cause_error($sformatf("rail %s event not latched", cause_name(1, b)));
        end
      end

      // Consecutive overcurrent periods of each phase
      pc_event = '0;
      for (int p = 0; p < NPH; p++) begin
        if (tb.u_dut.period_start[p]) begin
          if (!oc_in_period[p]) oc_run[p] = 0;
          oc_in_period[p] = 0;
        end
        if (tb.u_dut.truncated[p] && !oc_in_period[p]) begin
          oc_in_period[p] = 1;
          oc_periods[p]++;
          if (tb.u_dut.cfg.oc_count != 0) begin
            oc_run[p]++;
            if (oc_run[p] >= int'(tb.u_dut.cfg.oc_count)) begin
              pc_event[p][C_OVERCURRENT] = 1'b1;
              oc_run[p] = 0;
            end
          end
        end
        pc_event[p][C_STAGE_FAULT]  = tb.u_dut.fault_sync[p] && tb.u_dut.cfg.populated[p];
        pc_event[p][C_READY_LOST]   = tb.u_dut.evt_ready_lost[p];
        pc_event[p][C_WAKE_TIMEOUT] = tb.u_dut.evt_wake_timeout[p];
        pc_event[p][C_READY_STUCK]  = tb.u_dut.evt_ready_stuck[p];
      end

      // Output-voltage runs, the UV run only with the loop CLOSED
      ov_count = (tb.u_dut.cfg.ov_count == 0) ? 1 : int'(tb.u_dut.cfg.ov_count);
      uv_count = (tb.u_dut.cfg.uv_count == 0) ? 1 : int'(tb.u_dut.cfg.uv_count);
      if (tb.u_dut.err_valid) begin
        last_err    = int'(tb.u_dut.err_raw);
        last_err_at = now();
        ov_run      = (tb.u_dut.err_raw > tb.u_dut.cfg.ov_th) ? ov_run + 1 : 0;
        if (tb.u_dut.err_raw < tb.u_dut.cfg.uv_th && tb.u_dut.loop_state == LOOP_CLOSED) uv_run++;
        else uv_run = 0;
        if (tb.u_dut.err_raw < tb.u_dut.cfg.uv_th && tb.u_dut.rail_run &&
            tb.u_dut.loop_state != LOOP_CLOSED)
          uv_blanked++;
      end

      // A write that sets RAIL_EN may meet a latching cause in its own cycle
      rail_en = tb.u_dut.cfg.rail_en;
      rail_en_wr = rail_en || (tb.u_dut.wr_req && tb.u_dut.wr_addr[ADDR_W-1:2] == A_CTRL[ADDR_W-1:2]
                               && tb.u_dut.wr_strb[0] && tb.u_dut.wr_data[CTRL_RAIL_EN]);
      rc_event[R_OV] = ov_run >= ov_count;
      rc_event[R_UV] = uv_run >= uv_count;
      rc_event[R_VIN_UV] = tb.u_dut.vin_uv;
      rc_event[R_NO_PHASE] = tb.u_dut.usable == '0;
      rc_event_wr = rail_en_wr ? rc_event : '0;
      rc_event = rail_en ? rc_event : '0;

      pc_event_r = pc_event;
      rc_event_r = rc_event;
      rc_event_wr_r = rc_event_wr;
      pc_prev_r = pc_now;
      rc_prev_r = rc_now;
      cause_armed_r = 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupt as the registered OR of the enabled causes
  // ---------------------------------------------------------------------------
  data_t       irq_en_model = '0;
  int          irq_hold = 0;
  bit          irq_exp_r = 0;
  int unsigned irq_checked = 0;
  int unsigned irq_errors = 0;

  function automatic bit irq_source();
    logic [PHASE_CAUSE_W-1:0] any;
    any = '0;
    for (int p = 0; p < NPH; p++) any |= phase_cause_of(p);
    return |(rail_cause_now() & irq_en_model[IRQ_RAIL_LSB+:RAIL_CAUSE_W]) ||
        |(any & irq_en_model[IRQ_PHASE_LSB+:PHASE_CAUSE_W]) ||
        (irq_en_model[IRQ_HINT_EVENT] && tb.u_dut.hint_log_count != 0);
  endfunction

  always @(posedge i_clk) begin : irq_monitor
    if (watch) begin
      if (tb.u_dut.rst_n !== 1'b1) begin
        irq_en_model = '0;
        irq_exp_r    = 0;
      end else begin
        if (irq_hold > 0) begin
          irq_hold--;
        end else begin
          irq_checked++;
          if (tb.o_irq !== irq_exp_r) begin
            irq_errors++;
            if (irq_errors <= 5)
              note($sformatf("irq monitor: o_irq %b, expected %b", tb.o_irq, irq_exp_r));
          end
        end
        irq_exp_r = irq_source();
      end
    end
  end

  task automatic set_irq_en(input data_t value);
    irq_hold = 100000;
    tb.u_lib.wr(A_IRQ_EN, value);
    irq_en_model = value;
    irq_hold = 2;
  endtask

  // ---------------------------------------------------------------------------
  // Overcurrent truncation latency and inductor overshoot
  // ---------------------------------------------------------------------------
  longint      oc_t0             [NPH];
  int          oc_lat_max        [NPH];
  int unsigned oc_lat_count      [NPH];
  int unsigned oc_over_strobes   [NPH];
  int unsigned oc_lat_errors = 0;
  real         il_over_max       [NPH];
  real         il_peak           [NPH];
  bit          il_watch          [NPH];

  task automatic clear_oc_stats();
    for (int p = 0; p < NPH; p++) begin
      oc_t0[p]        = -1;
      oc_lat_max[p]   = 0;
      oc_lat_count[p] = 0;
      oc_over_strobes[p] = 0;
      il_over_max[p]  = -1.0e9;
      il_peak[p]      = -1.0e9;
      oc_periods[p]   = 0;
    end
    oc_lat_errors = 0;
  endtask

  initial begin
    clear_oc_stats();
    for (int p = 0; p < NPH; p++) il_watch[p] = 0;
  end

  // A strobe only counts once the pulse has lasted MIN_ON, which truncation may not cut
  always @(posedge i_clk) begin : oc_monitor
    int  lat;
    real il;
    if (watch && tb.u_dut.rst_n === 1'b1) begin
      for (int p = 0; p < NPH; p++) begin
        if (oc_t0[p] >= 0 && tb.o_pwm[p] != PWM_HIGH) begin
          lat = int'(now() - oc_t0[p]);
          oc_lat_count[p]++;
          if (lat > oc_lat_max[p]) oc_lat_max[p] = lat;
          if (lat > OC_LAT_MAX) begin
            oc_lat_errors++;
            if (oc_lat_errors <= 5)
              note($sformatf("phase %0d left HIGH %0d cycles after an over-limit strobe", p, lat));
          end
          oc_t0[p] = -1;
        end
        if (tb.i_imon_valid[p] && tb.i_imon_data[p] >= tb.u_dut.cfg.oc_limit[p] &&
            tb.o_pwm[p] == PWM_HIGH && high_len[p] >= int'(tb.u_dut.cfg.min_on)) begin
          oc_over_strobes[p]++;
          if (oc_t0[p] < 0) oc_t0[p] = now();
        end
        if (il_watch[p]) begin
          il = mrm_plant_get(tb.u_lib.il_name[p]);
          if (il > il_peak[p]) il_peak[p] = il;
          if (il - limit_amps(p) > il_over_max[p]) il_over_max[p] = il - limit_amps(p);
        end
      end
    end
  end

  task automatic report_oc(input string what, input logic [NPH-1:0] phases, input real vin,
                           input int min_count);
    real bound;
    bound = overshoot_bound(vin);
    for (int p = 0; p < NPH; p++) begin
      if (!phases[p]) continue;
      $display(
          "%s: phase %0d limit %.2f A: %0d truncations checked, latency max %0d cycles (limit %0d), peak %.2f A, overshoot %.2f A (bound %.2f A), %0d periods truncated",
          what, p, limit_amps(p), oc_lat_count[p], oc_lat_max[p], OC_LAT_MAX, il_peak[p],
          il_over_max[p], bound, oc_periods[p]);
      check(oc_lat_count[p] >= min_count, $sformatf(
            "%s: phase %0d only %0d over-limit strobes while HIGH", what, p, oc_lat_count[p]));
      check(oc_lat_max[p] <= OC_LAT_MAX, $sformatf(
            "%s: phase %0d truncation latency %0d cycles", what, p, oc_lat_max[p]));
      if (il_watch[p])
        check(il_over_max[p] <= bound, $sformatf(
              "%s: phase %0d inductor current %.2f A over its limit, bound %.2f A",
              what,
              p,
              il_over_max[p],
              bound
              ));
    end
    check(oc_lat_errors == 0, $sformatf("%s: %0d late truncations", what, oc_lat_errors));
  endtask

  // ---------------------------------------------------------------------------
  // Port events, recorded for latency figures
  // ---------------------------------------------------------------------------
  longint fault_rise_at[NPH];
  longint ready_fall_at[NPH];
  longint en_rise_at   [NPH];
  longint en_fall_at   [NPH];
  logic [NPH-1:0] fault_prev_r = '0;
  logic [NPH-1:0] ready_prev_r = '0;
  logic [NPH-1:0] en_prev_r = '0;

  initial
    for (int p = 0; p < NPH; p++) begin
      fault_rise_at[p] = -1;
      ready_fall_at[p] = -1;
      en_rise_at[p]    = -1;
      en_fall_at[p]    = -1;
    end

  always @(posedge i_clk) begin
    for (int p = 0; p < NPH; p++) begin
      if (tb.i_phase_fault[p] && !fault_prev_r[p]) fault_rise_at[p] = now();
      if (!tb.i_phase_ready[p] && ready_prev_r[p]) ready_fall_at[p] = now();
      if (tb.o_phase_en[p] && !en_prev_r[p]) en_rise_at[p] = now();
      if (!tb.o_phase_en[p] && en_prev_r[p]) en_fall_at[p] = now();
    end
    fault_prev_r = tb.i_phase_fault;
    ready_prev_r = tb.i_phase_ready;
    en_prev_r    = tb.o_phase_en;
  end

  // ---------------------------------------------------------------------------
  // Loop state, fast path and feedforward events
  // ---------------------------------------------------------------------------
  bit          saw_soft_start = 0;
  longint      fast_rise_at = -1;
  longint      fast_fall_at = -1;
  bit          fast_prev_r = 0;
  longint      uv_flag_rise_at = -1;
  longint      uv_flag_fall_at = -1;
  longint      stale_rise_at = -1;
  longint      stale_fall_at = -1;
  longint      ff_valid_at = -1;
  bit          rise_in_division = 0;
  int          ff_at_rise = 0;
  int unsigned ff_in_uv = 0;
  bit          uv_flag_prev_r = 0;
  int unsigned run_cycles = 0;
  int unsigned en_cycles = 0;
  int          ff_gap = 0;
  bit          issue_good = 0;
  bit          vinf_good_r = 0;
  bit          stale_prev_r = 0;

  always @(posedge i_clk) begin : loop_monitor
    if (tb.u_dut.rst_n === 1'b1) begin
      if (tb.u_dut.loop_state inside {LOOP_SS, LOOP_SS_CLOSED}) saw_soft_start = 1;
      if (tb.u_dut.rail_run) run_cycles++;
      if (tb.o_phase_en != '0) en_cycles++;
      if (tb.u_dut.fast && !fast_prev_r) fast_rise_at = now();
      if (!tb.u_dut.fast && fast_prev_r) fast_fall_at = now();
      if (tb.u_dut.vin_uv && !uv_flag_prev_r) begin
        uv_flag_rise_at = now();
        ff_at_rise = int'(tb.u_dut.ff);
        rise_in_division = issue_good && ff_gap <= DIV_CYCLES + 1 && now() - ff_valid_at < DIV_CYCLES;
      end
      if (!tb.u_dut.vin_uv && uv_flag_prev_r) uv_flag_fall_at = now();
      if (tb.u_dut.ff_stale && !stale_prev_r) stale_rise_at = now();
      if (!tb.u_dut.ff_stale && stale_prev_r) stale_fall_at = now();
      if (tb.u_dut.ff_valid) begin
        ff_gap      = int'(now() - ff_valid_at);
        ff_valid_at = now();
        issue_good  = vinf_good_r;
        if (tb.u_dut.vin_uv) ff_in_uv++;
      end
      if (tb.u_dut.vinf_valid) begin
        vinf_good_r = tb.u_dut.vinf >= tb.u_dut.cfg.vinuv_th && !tb.u_dut.vin_uv;
      end
    end
    fast_prev_r    = tb.u_dut.fast;
    uv_flag_prev_r = tb.u_dut.vin_uv;
    stale_prev_r   = tb.u_dut.ff_stale;
  end

  // ---------------------------------------------------------------------------
  // Shared steps
  // ---------------------------------------------------------------------------
  function automatic int arg_int(input string name, input int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  task automatic prepare(input int count, input int populated);
    tb.u_lib.set_defaults();
    tb.u_lib.n_phase   = count;
    tb.u_lib.populated = populated;
    tb.u_lib.ss_step   = SS_STEP_FAST;
  endtask

  task automatic bring_up(input real load, output bit ok);
    tb.u_lib.configure();
    rail_on(ok);
    if (!ok) return;
    if (load > 0.0) tb.u_lib.set_load(load, 20.0, 1);
    tb.u_lib.wait_us(20.0);
  endtask

  task automatic wait_fast(input bit level, input real timeout_us, output bit ok);
    longint deadline;
    deadline = now() + longint'(timeout_us * CYCLES_PER_US);
    while (tb.u_dut.fast != level && now() < deadline) @(posedge i_clk);
    ok = tb.u_dut.fast == level;
    check(ok, $sformatf("fast path not %s within %.0f us", level ? "active" : "ended", timeout_us));
  endtask

  task automatic wait_cause(input bit rail, input int p, input int b, input real timeout_us,
                            output longint at);
    longint deadline;
    logic [7:0] bits;
    deadline = now() + longint'(timeout_us * CYCLES_PER_US);
    at = -1;
    while (now() < deadline) begin
      @(posedge i_clk);
      bits = rail ? 8'(rail_cause_now()) : 8'(phase_cause_of(p));
      if (bits[b]) begin
        at = now();
        break;
      end
    end
    check(at >= 0, $sformatf(
          "%s%s not latched within %.0f us",
          rail ? "rail " : $sformatf(
              "phase %0d ", p
          ),
          cause_name(
              rail, b
          ),
          timeout_us
          ));
  endtask

  task automatic wait_switching(input logic [NPH-1:0] phases, input real timeout_us, output bit ok);
    longint deadline;
    deadline = now() + longint'(timeout_us * CYCLES_PER_US);
    ok = 0;
    while (!ok && now() < deadline) begin
      ok = tb.u_dut.switching == phases;
      for (int p = 0; p < NPH; p++) if (phases[p] && tb.u_dut.phase_state[p] != PH_ON) ok = 0;
      if (!ok) tb.u_lib.wait_cycles(100);
    end
    check(ok, $sformatf(
          "switching set 0x%02h, expected 0x%02h all ON within %.0f us",
          tb.u_dut.switching,
          phases,
          timeout_us
          ));
  endtask

  // Period starts of one master period against round(j x P / N) of each slot
  task automatic check_spacing(input string what, input logic [NPH-1:0] phases);
    longint wrap_at;
    int start[NPH];
    logic [NPH-1:0] seen;
    int period;
    int count;
    int j;
    int lag;
    bit ok;
    string text;
    count = $countones(phases);
    ok = 0;
    for (int attempt = 0; attempt < 6 && !ok; attempt++) begin
      @(posedge i_clk iff tb.u_dut.wrap);
      wrap_at = now();
      period  = int'(tb.u_dut.cfg.period);
      seen    = '0;
      do begin
        for (int p = 0; p < NPH; p++)
        if (tb.u_dut.period_start[p] && !seen[p]) begin
          seen[p]  = 1'b1;
          start[p] = int'(now() - wrap_at);
        end
        @(posedge i_clk);
      end while (!tb.u_dut.wrap);
      ok = seen == phases && tb.u_dut.switching == phases;
    end
    check(ok, $sformatf("%s: period starts of 0x%02h, expected 0x%02h", what, seen, phases));
    if (!ok) return;
    j    = 0;
    lag  = -1;
    text = "";
    for (int p = 0; p < NPH; p++) begin
      if (!phases[p]) continue;
      if (lag < 0) lag = start[p];
      check(start[p] - lag == offset_of(j, period, count), $sformatf(
            "%s: phase %0d in slot %0d starts %0d counts after slot 0, expected %0d",
            what,
            p,
            j,
            start[p] - lag,
            offset_of(
                j, period, count
            )
            ));
      check(int'(tb.u_dut.slot[p]) == j, $sformatf(
            "%s: phase %0d slot %0d, expected %0d", what, p, tb.u_dut.slot[p], j));
      text = {text, $sformatf(" %0d:%0d", p, start[p] - lag)};
      j++;
    end
    check(lag == 0 || lag == 1, $sformatf("%s: slot 0 starts %0d counts after the wrap", what, lag
          ));
    $display("%s: %0d phases re-spaced at P %0d, starts%s (slot 0 %0d after the wrap)", what,
             count, period, text, lag);
  endtask

  // A latched phase fault and what it does at the ports and in the registers
  task automatic check_phase_fault(input int p, input int b, input logic [NPH-1:0] populated,
                                   input bit irq);
    data_t data;
    tb.u_lib.wait_cycles(OFF_LAT_MAX + 2);
    check(tb.o_pwm[p] == PWM_TRI && !tb.o_phase_en[p], $sformatf(
          "phase %0d pwm %0d en %b after %s", p, tb.o_pwm[p], tb.o_phase_en[p], cause_name(0, b)));
    if (irq) check(tb.o_irq === 1'b1, $sformatf("o_irq low after %s", cause_name(0, b)));
    tb.u_lib.rd_check(A_PHASE_CAUSE_BASE + addr_t'(4 * p), data_t'(1 << b), 32'hFFFF_FFFF,
                      $sformatf("PHASE_CAUSE[%0d] %s", p, cause_name(0, b)));
    for (int q = 0; q < NPH; q++)
      if (q != p)
        tb.u_lib.rd_check(A_PHASE_CAUSE_BASE + addr_t'(4 * q), 32'h0, 32'hFFFF_FFFF, $sformatf(
                          "PHASE_CAUSE[%0d] with a fault on phase %0d", q, p));
    tb.u_lib.rd_check(A_RAIL_CAUSE, 32'h0, 32'hF, "RAIL_CAUSE after a phase fault");
    tb.u_lib.rd_check(A_IRQ_STATUS, data_t'(1 << (IRQ_PHASE_LSB + p)), 32'h0000_FF0F,
                      "IRQ_STATUS after a phase fault");
    tb.u_lib.rd_check(A_CTRL, 32'h1, 32'h1, "RAIL_EN after a phase fault");
    tb.u_lib.rd(A_STATUS, data);
    check(data[23:16] == (populated & ~(8'h1 << p)), $sformatf(
          "usable mask 0x%02h with phase %0d faulted", data[23:16], p));
    tb.u_lib.rd(A_PHASE_STATUS_BASE + addr_t'(4 * p), data);
    check(!data[8] && !data[10], $sformatf(
          "PHASE_STATUS[%0d] 0x%08h: enable or usable set with a fault", p, data));
  endtask

  task automatic clear_phase_cause(input int p, input int b);
    tb.u_lib.wr(A_PHASE_CAUSE_BASE + addr_t'(4 * p), data_t'(1 << b));
    tb.u_lib.rd_check(A_PHASE_CAUSE_BASE + addr_t'(4 * p), 32'h0, 32'hFFFF_FFFF, $sformatf(
                      "PHASE_CAUSE[%0d] after W1C", p));
    tb.u_lib.wait_cycles(3);
    check(tb.o_irq === 1'b0, $sformatf("o_irq high after %s was cleared", cause_name(0, b)));
  endtask

  // A latched rail fault and what it does at the ports and in the registers
  task automatic check_rail_fault(input int b);
    data_t data;
    tb.u_lib.wait_cycles(OFF_LAT_MAX + 2);
    check(tb.o_irq === 1'b1, $sformatf("o_irq low after %s", cause_name(1, b)));
    tb.u_lib.rd_check(A_RAIL_CAUSE, data_t'(1 << b), 32'hFFFF_FFFF, $sformatf(
                      "RAIL_CAUSE %s", cause_name(1, b)));
    tb.u_lib.rd_check(A_CTRL, 32'h0, 32'h1, $sformatf("RAIL_EN after %s", cause_name(1, b)));
    tb.u_lib.rd(A_STATUS, data);
    check(loop_state_e'(data[1:0]) == LOOP_OFF, $sformatf(
          "loop state %0d after %s", data[1:0], cause_name(1, b)));
    for (int p = 0; p < NPH; p++)
      tb.u_lib.rd_check(A_PHASE_CAUSE_BASE + addr_t'(4 * p), 32'h0, 32'hFFFF_FFFF, $sformatf(
                        "PHASE_CAUSE[%0d] after a rail fault", p));
  endtask

  task automatic write_rail_en(input bit rail);
    tb.u_lib.wr(A_CTRL, tb.u_lib.ctrl_word(rail));
  endtask

  task automatic rail_on(output bit ok);
    data_t  data;
    longint start;
    // Vin must be seen before the rail is enabled, or VIN_UV latches
    for (int k = 0; k < 100; k++) begin
      tb.u_lib.rd(A_STATUS, data);
      if (!data[4]) break;
      tb.u_lib.wait_cycles(100);
    end
    check(!data[4], "STATUS VIN_UV set before RAIL_EN");
    start = now();
    saw_soft_start = 0;
    write_rail_en(1);
    tb.u_lib.wait_loop_state(LOOP_CLOSED, RAIL_UP_US, ok);
    check(ok, "loop not CLOSED after RAIL_EN");
    if (ok)
      note($sformatf(
           "loop CLOSED %.1f us after RAIL_EN, Vout %.4f V",
           real'(now() - start) / CYCLES_PER_US,
           mrm_plant_get(
               "vout"
           )
           ));
  endtask

  // The load stays on after a trip until the output is down, as an electronic load
  // would, and is then removed before it pulls the output below ground
  task automatic discharge();
    longint deadline;
    deadline = now() + 200 * 360;
    while (mrm_plant_get("vout") > 0.05 && now() < deadline) tb.u_lib.wait_cycles(10);
    tb.u_lib.set_load(0.0, 1000.0, 0);
    tb.u_lib.wait_us(2.0);
  endtask

  task automatic recover_rail(input int b, input string what);
    bit ok;
    discharge();
    tb.u_lib.wr(A_RAIL_CAUSE, data_t'(1 << b));
    tb.u_lib.rd_check(A_RAIL_CAUSE, 32'h0, 32'hF, $sformatf("RAIL_CAUSE after W1C of %s", what));
    tb.u_lib.wait_cycles(3);
    check(tb.o_irq === 1'b0, $sformatf("o_irq high after %s was cleared", what));
    rail_on(ok);
    check(saw_soft_start, $sformatf("no soft start after %s", what));
    tb.u_lib.check_no_fault($sformatf("after recovery from %s", what));
  endtask

  task automatic report_monitors(input string what);
    $display(
        "%s: monitors: %0d causes latched, %0d reset checks, %0d irq checks, phase off %0d cycles, rail off %0d cycles, %0d cycles held LOW",
        what, cause_rises, rst_checked, irq_checked, phase_off_lat_max, rail_off_lat_max,
        force_low_cycles);
    check(cause_errors == 0, $sformatf("%s: %0d cause timing errors", what, cause_errors));
    check(out_errors == 0, $sformatf("%s: %0d output errors under a fault", what, out_errors));
    check(rst_errors == 0, $sformatf("%s: %0d output errors in reset", what, rst_errors));
    check(irq_errors == 0, $sformatf("%s: %0d o_irq mismatches", what, irq_errors));
    check(irq_checked > 0, $sformatf("%s: no o_irq check ran", what));
  endtask

  task automatic vout_window(input string what, input real low, input real high);
    real mean;
    real vmin;
    real vmax;
    tb.u_lib.meas_stop(mean, vmin, vmax);
    $display("%s: Vout %.4f..%.4f V", what, vmin, vmax);
    check(vmin >= low && vmax <= high, $sformatf(
          "%s: Vout %.4f..%.4f V outside %.3f..%.3f V", what, vmin, vmax, low, high));
  endtask

  // ---------------------------------------------------------------------------
  // fault_oc: phase overcurrent after OC_COUNT truncated periods
  // ---------------------------------------------------------------------------
  localparam int OC_COUNT_TEST = 5;

  task automatic fault_oc();
    bit ok;
    data_t data;
    int limit;
    longint set_at;
    longint latch_at;
    int starts_before;

    prepare(4, 'h1F);
    bring_up(60.0, ok);
    if (!ok) return;
    tb.u_lib.wr(A_OC_CFG, OC_COUNT_TEST);
    set_irq_en(32'h1 << (IRQ_PHASE_LSB + C_OVERCURRENT));

    // A limit 1 A over the mean ends every pulse of phase 1 near its peak
    tb.u_lib.rd(A_IMON_AVG_BASE + 12'h4, data);
    limit = int'(data[31:16]) / 16 + CODES_PER_A;
    clear_oc_stats();
    il_watch[1] = 1;
    tb.u_lib.meas_start();
    starts_before = start_count[1];
    set_at = now();
    tb.u_lib.wr(A_OCL_BASE + 12'h4, data_t'(limit));
    wait_cause(0, 1, C_OVERCURRENT, 50.0, latch_at);
    if (latch_at < 0) return;
    $display(
        "fault_oc: limit %0d codes, OVERCURRENT %.2f us after the limit write, %0d period starts, %0d truncated periods (OC_COUNT %0d)",
        limit, real'(latch_at - set_at) / CYCLES_PER_US, start_count[1] - starts_before,
        oc_periods[1], OC_COUNT_TEST);
    check(oc_periods[1] >= OC_COUNT_TEST, $sformatf(
          "OVERCURRENT after %0d truncated periods, OC_COUNT %0d", oc_periods[1], OC_COUNT_TEST));
    check_phase_fault(1, C_OVERCURRENT, 8'h1F, 1);
    report_oc("fault_oc", 8'h02, 12.0, 3);
    il_watch[1] = 0;

    // Phase 4 takes rank 1
    wait_switching(8'h1D, 60.0, ok);
    check_spacing("fault_oc", 8'h1D);
    vout_window("fault_oc: fault and re-rank", VREF_V - REGULATION_V, VREF_V + REGULATION_V);

    // Return of phase 1
    tb.u_lib.wr(A_OCL_BASE + 12'h4, 32'hFFF);
    clear_phase_cause(1, C_OVERCURRENT);
    wait_switching(8'h0F, 120.0, ok);
    check_spacing("fault_oc return", 8'h0F);
    tb.u_lib.check_no_fault("end of fault_oc");
    report_monitors("fault_oc");
  endtask

  // ---------------------------------------------------------------------------
  // fault_stage: power-stage fault line
  // ---------------------------------------------------------------------------
  task automatic fault_stage();
    bit ok;
    longint latch_at;

    prepare(4, 'h1F);
    bring_up(60.0, ok);
    if (!ok) return;
    set_irq_en(32'h1 << (IRQ_PHASE_LSB + C_STAGE_FAULT));
    tb.u_lib.meas_start();
    mrm_plant_set("stage_fault2", 1.0);
    wait_cause(0, 2, C_STAGE_FAULT, 5.0, latch_at);
    if (latch_at < 0) return;
    $display("fault_stage: STAGE_FAULT %0d cycles after the fault line rose (2 synchronizer flops)",
             latch_at - fault_rise_at[2]);
    check(latch_at - fault_rise_at[2] <= 3, $sformatf(
          "STAGE_FAULT %0d cycles after the fault line", latch_at - fault_rise_at[2]));
    check_phase_fault(2, C_STAGE_FAULT, 8'h1F, 1);
    wait_switching(8'h1B, 60.0, ok);
    check_spacing("fault_stage", 8'h1B);
    vout_window("fault_stage: fault and re-rank", VREF_V - REGULATION_V, VREF_V + REGULATION_V);

    // Held while the line stays high, cleared once it is low
    tb.u_lib.wr(A_PHASE_CAUSE_BASE + 12'h8, 32'h2);
    tb.u_lib.rd_check(A_PHASE_CAUSE_BASE + 12'h8, 32'h2, 32'hFFFF_FFFF,
                      "STAGE_FAULT after W1C with the line high");
    mrm_plant_set("stage_fault2", 0.0);
    tb.u_lib.wait_cycles(10);
    clear_phase_cause(2, C_STAGE_FAULT);
    wait_switching(8'h0F, 120.0, ok);
    check_spacing("fault_stage return", 8'h0F);
    tb.u_lib.check_no_fault("end of fault_stage");
    report_monitors("fault_stage");
  endtask

  // ---------------------------------------------------------------------------
  // fault_ready_lost: ready falls while the phase switches
  // ---------------------------------------------------------------------------
  task automatic fault_ready_lost();
    bit ok;
    longint latch_at;

    prepare(4, 'h1F);
    bring_up(60.0, ok);
    if (!ok) return;
    set_irq_en(32'h1 << (IRQ_PHASE_LSB + C_READY_LOST));
    tb.u_lib.meas_start();
    mrm_plant_set("ready_drop0", 1.0);
    wait_cause(0, 0, C_READY_LOST, 5.0, latch_at);
    if (latch_at < 0) return;
    $display("fault_ready_lost: READY_LOST %0d cycles after ready fell at the port",
             latch_at - ready_fall_at[0]);
    check(latch_at - ready_fall_at[0] <= REPORT_LAT_MAX, $sformatf(
          "READY_LOST %0d cycles after ready fell", latch_at - ready_fall_at[0]));
    check_phase_fault(0, C_READY_LOST, 8'h1F, 1);
    wait_switching(8'h1E, 60.0, ok);
    check_spacing("fault_ready_lost", 8'h1E);
    vout_window("fault_ready_lost: fault and re-rank", VREF_V - REGULATION_V,
                VREF_V + REGULATION_V);
    mrm_plant_set("ready_drop0", 0.0);
    clear_phase_cause(0, C_READY_LOST);
    wait_switching(8'h0F, 120.0, ok);
    check_spacing("fault_ready_lost return", 8'h0F);
    tb.u_lib.check_no_fault("end of fault_ready_lost");
    report_monitors("fault_ready_lost");
  endtask

  // ---------------------------------------------------------------------------
  // fault_wake_timeout: a phase that never reports ready
  // ---------------------------------------------------------------------------
  task automatic fault_wake_timeout();
    bit ok;
    longint latch_at;
    longint waited;

    prepare(3, 'h0F);
    tb.u_lib.configure();
    tb.u_lib.wr(A_WAKE_TIMEOUT, TIMEOUT_TICKS);
    rail_on(ok);
    if (!ok) return;
    tb.u_lib.set_load(45.0, 20.0, 1);
    tb.u_lib.wait_us(20.0);
    set_irq_en(32'h1 << (IRQ_PHASE_LSB + C_WAKE_TIMEOUT));
    mrm_plant_set("wake_us3", 40.0);
    tb.u_lib.meas_start();
    tb.u_lib.wr(A_PHASE_CFG, 32'h0000_0F14);
    wait_cause(0, 3, C_WAKE_TIMEOUT, 30.0, latch_at);
    if (latch_at < 0) return;
    waited = latch_at - en_rise_at[3];
    $display("fault_wake_timeout: WAKE_TIMEOUT %0d cycles after the enable rose (WAKE_TIMEOUT %0d)",
             waited, TIMEOUT_TICKS);
    check(waited >= TIMEOUT_TICKS && waited <= TIMEOUT_TICKS + 3, $sformatf(
          "WAKE_TIMEOUT %0d cycles after the enable, expected %0d", waited, TIMEOUT_TICKS));
    check_phase_fault(3, C_WAKE_TIMEOUT, 8'h0F, 1);
    wait_switching(8'h07, 20.0, ok);
    check_spacing("fault_wake_timeout", 8'h07);
    vout_window("fault_wake_timeout", VREF_V - REGULATION_V, VREF_V + REGULATION_V);
    mrm_plant_set("wake_us3", 10.0);
    clear_phase_cause(3, C_WAKE_TIMEOUT);
    wait_switching(8'h0F, 120.0, ok);
    check_spacing("fault_wake_timeout return", 8'h0F);
    tb.u_lib.check_no_fault("end of fault_wake_timeout");
    report_monitors("fault_wake_timeout");
  endtask

  // ---------------------------------------------------------------------------
  // fault_ready_stuck: ready stays high after the enable falls
  // ---------------------------------------------------------------------------
  task automatic fault_ready_stuck();
    bit ok;
    longint latch_at;
    longint waited;

    prepare(4, 'h0F);
    tb.u_lib.configure();
    tb.u_lib.wr(A_STUCK_TIMEOUT, TIMEOUT_TICKS);
    rail_on(ok);
    if (!ok) return;
    tb.u_lib.set_load(45.0, 20.0, 1);
    tb.u_lib.wait_us(20.0);
    set_irq_en(32'h1 << (IRQ_PHASE_LSB + C_READY_STUCK));
    mrm_plant_set("ready_stuck3", 1.0);
    tb.u_lib.meas_start();
    tb.u_lib.wr(A_PHASE_CFG, 32'h0000_0F13);
    wait_cause(0, 3, C_READY_STUCK, 40.0, latch_at);
    if (latch_at < 0) return;
    waited = latch_at - en_fall_at[3];
    $display("fault_ready_stuck: READY_STUCK %0d cycles after the enable fell (STUCK_TIMEOUT %0d)",
             waited, TIMEOUT_TICKS);
    check(waited >= TIMEOUT_TICKS && waited <= TIMEOUT_TICKS + 3, $sformatf(
          "READY_STUCK %0d cycles after the enable fell, expected %0d", waited, TIMEOUT_TICKS));
    check_phase_fault(3, C_READY_STUCK, 8'h0F, 1);
    wait_switching(8'h07, 20.0, ok);
    check_spacing("fault_ready_stuck", 8'h07);
    vout_window("fault_ready_stuck", VREF_V - REGULATION_V, VREF_V + REGULATION_V);
    mrm_plant_set("ready_stuck3", 0.0);
    tb.u_lib.wait_us(2.0);
    clear_phase_cause(3, C_READY_STUCK);
    tb.u_lib.wr(A_PHASE_CFG, 32'h0000_0F14);
    wait_switching(8'h0F, 120.0, ok);
    check_spacing("fault_ready_stuck return", 8'h0F);
    tb.u_lib.check_no_fault("end of fault_ready_stuck");
    report_monitors("fault_ready_stuck");
  endtask

  // ---------------------------------------------------------------------------
  // fault_ov: output overvoltage, phases held LOW while it lasts
  // ---------------------------------------------------------------------------
  task automatic fault_ov();
    bit ok;
    longint latch_at;
    longint release_at;
    longint deadline;
    logic [NPH-1:0] enabled;

    prepare(4, 'h0F);
    bring_up(60.0, ok);
    if (!ok) return;
    set_irq_en(32'h1 << (IRQ_RAIL_LSB + R_OV));

    // The error ADC reads 150 mV high against its own reference
    mrm_plant_set("vref", VREF_V - 0.15);
    wait_cause(1, 0, R_OV, 5.0, latch_at);
    if (latch_at < 0) return;
    enabled = tb.o_phase_en;
    tb.u_lib.wait_cycles(4);
    check(tb.u_dut.force_low == enabled && enabled == 8'h0F, $sformatf(
          "held LOW 0x%02h after OV, enabled 0x%02h", tb.u_dut.force_low, enabled));
    for (int p = 0; p < 4; p++)
      check(tb.o_phase_en[p], $sformatf("phase %0d enable dropped while held LOW", p));
    deadline = now() + 50 * 360;
    while (tb.u_dut.force_low != '0 && now() < deadline) @(posedge i_clk);
    release_at = now();
    check(tb.u_dut.force_low == '0, "phases still held LOW 50 us after OV");
    $display(
        "fault_ov: phases held LOW for %.2f us until an error sample of %0d (OV_TH %0d) %0d cycles before the release, Vout %.4f V",
        real'(release_at - latch_at) / CYCLES_PER_US, last_err, int'(tb.u_dut.cfg.ov_th),
        release_at - last_err_at, mrm_plant_get("vout"));
    check(last_err <= int'(tb.u_dut.cfg.ov_th) && release_at - last_err_at <= 2, $sformatf(
          "LOW hold ended %0d cycles after a sample of %0d", release_at - last_err_at, last_err));
    tb.u_lib.wait_cycles(OFF_LAT_MAX + 1);
    check(tb.o_pwm == '0 && tb.o_phase_en == '0, $sformatf(
          "pwm 0x%04h en 0x%02h after the LOW hold", tb.o_pwm, tb.o_phase_en));
    check_rail_fault(R_OV);
    mrm_plant_set("vref", VREF_V);
    tb.u_lib.wait_us(5.0);
    recover_rail(R_OV, "OV");
    report_monitors("fault_ov");
  endtask

  // ---------------------------------------------------------------------------
  // fault_uv: output undervoltage, blanked until the loop closes
  // ---------------------------------------------------------------------------
  task automatic fault_uv();
    bit ok;
    longint latch_at;

    prepare(4, 'h0F);
    uv_blanked = 0;
    bring_up(60.0, ok);
    if (!ok) return;
    $display("fault_uv: %0d samples below UV_TH before the loop closed, no UV", uv_blanked);
    check(uv_blanked > 4, $sformatf("only %0d samples below UV_TH in the soft start", uv_blanked));
    set_irq_en(32'h1 << (IRQ_RAIL_LSB + R_UV));
    mrm_plant_set("vref", VREF_V + 0.15);
    wait_cause(1, 0, R_UV, 5.0, latch_at);
    if (latch_at < 0) return;
    check(tb.u_dut.force_low == '0, "phases held LOW after UV");
    check_rail_fault(R_UV);
    $display("fault_uv: rail off %0d cycles after UV", rail_off_lat_max);
    mrm_plant_set("vref", VREF_V);
    tb.u_lib.wait_us(5.0);
    uv_blanked = 0;
    recover_rail(R_UV, "UV");
    check(uv_blanked > 4, $sformatf(
          "only %0d samples below UV_TH in the second soft start", uv_blanked));
    report_monitors("fault_uv");
  endtask

  // ---------------------------------------------------------------------------
  // fault_vin_uv: input undervoltage with hysteresis and a stale FF
  // ---------------------------------------------------------------------------
  localparam int VINUV_TH = 28800;
  localparam int VINUV_HYST = 1600;

  task automatic fault_vin_uv();
    bit ok;
    data_t data;
    longint latch_at;
    longint deadline;
    int ff_held;
    int vinf_now;

    prepare(4, 'h0F);
    bring_up(60.0, ok);
    if (!ok) return;
    set_irq_en(32'h1 << (IRQ_RAIL_LSB + R_VIN_UV));
    ff_in_uv = 0;

    // Below the threshold
    mrm_plant_set("vin", 8.8);
    wait_cause(1, 0, R_VIN_UV, 20.0, latch_at);
    if (latch_at < 0) return;
    ff_held = ff_at_rise;
    $display("fault_vin_uv: VIN_UV with VIN_FILT %0d (threshold %0d), flag to cause %0d cycles",
             tb.u_dut.vinf, VINUV_TH, latch_at - uv_flag_rise_at);
    check_rail_fault(R_VIN_UV);
    check(stale_rise_at - uv_flag_rise_at == 1, $sformatf(
          "FF_STALE rose %0d cycles after the flag", stale_rise_at - uv_flag_rise_at));
    tb.u_lib.rd_check(A_STATUS, 32'h18, 32'h18, "STATUS VIN_UV and FF_STALE");

    // Inside the hysteresis band the flag stays high
    mrm_plant_set("vin", 9.3);
    tb.u_lib.wait_us(20.0);
    tb.u_lib.rd(A_VIN_FILT, data);
    vinf_now = int'(data[15:0]);
    $display("fault_vin_uv: VIN_FILT %0d inside the band %0d..%0d", vinf_now, VINUV_TH,
             VINUV_TH + VINUV_HYST);
    check(vinf_now >= VINUV_TH && vinf_now < VINUV_TH + VINUV_HYST, $sformatf(
          "VIN_FILT %0d outside the hysteresis band", vinf_now));
    tb.u_lib.rd_check(A_STATUS, 32'h18, 32'h18, "STATUS VIN_UV and FF_STALE in the band");
    tb.u_lib.wr(A_RAIL_CAUSE, 32'h1 << R_VIN_UV);
    tb.u_lib.rd_check(A_RAIL_CAUSE, 32'h0, 32'hF, "VIN_UV cleared with RAIL_EN clear");
    run_cycles = 0;
    en_cycles  = 0;
    write_rail_en(1);
    tb.u_lib.wait_cycles(20);
    $display("fault_vin_uv: RAIL_EN inside the band: rail ran %0d cycles, %0d enable cycles",
             run_cycles, en_cycles);
    check(en_cycles == 0, $sformatf(
          "%0d phase enable cycles after RAIL_EN with the Vin flag high", en_cycles));
    tb.u_lib.rd_check(A_RAIL_CAUSE, 32'h1 << R_VIN_UV, 32'hF, "VIN_UV at RAIL_EN inside the band");
    tb.u_lib.rd_check(A_CTRL, 32'h0, 32'h1, "RAIL_EN cleared by VIN_UV inside the band");
    check(int'(tb.u_dut.ff) == ff_held && ff_in_uv == 0, $sformatf(
          "FF 0x%06h changed from 0x%06h, %0d FF results while the flag was high",
          tb.u_dut.ff,
          ff_held,
          ff_in_uv
          ));

    // Above the band the flag falls and a new division ends the stale FF
    mrm_plant_set("vin", 9.8);
    deadline = now() + 40 * 360;
    while (tb.u_dut.vin_uv && now() < deadline) @(posedge i_clk);
    check(!tb.u_dut.vin_uv, "Vin flag still high above the hysteresis band");
    check(tb.u_dut.ff_stale, "FF_STALE low before a new division");
    deadline = now() + 2000;
    while (tb.u_dut.ff_stale && now() < deadline) @(posedge i_clk);
    tb.u_lib.wait_cycles(2);
    $display(
        "fault_vin_uv: flag fell with VIN_FILT %0d, FF 0x%06h %0d cycles later, FF_STALE fell %0d cycles after it",
        tb.u_dut.vinf, tb.u_dut.ff, ff_valid_at - uv_flag_fall_at, stale_fall_at - ff_valid_at);
    check(
        ff_valid_at > uv_flag_fall_at && stale_fall_at >= ff_valid_at &&
          stale_fall_at <= ff_valid_at + 1,
        $sformatf(
        "FF_STALE fell at %0d, new FF at %0d, flag fell at %0d",
        stale_fall_at,
        ff_valid_at,
        uv_flag_fall_at
        ));
    check(ff_in_uv == 0, $sformatf("%0d FF results while the flag was high", ff_in_uv));
    mrm_plant_set("vin", 12.0);
    tb.u_lib.wait_us(10.0);
    recover_rail(R_VIN_UV, "VIN_UV");
    check(tb.u_dut.u_checker.ff_checked > 0, "no FF result was checked against the model");
    report_monitors("fault_vin_uv");
  endtask

  // ---------------------------------------------------------------------------
  // fault_no_phase: the usable set becomes empty
  // ---------------------------------------------------------------------------
  task automatic fault_no_phase();
    bit ok;
    longint latch_at;

    prepare(4, 'h0F);
    bring_up(60.0, ok);
    if (!ok) return;
    set_irq_en(32'h1 << (IRQ_RAIL_LSB + R_NO_PHASE));
    tb.u_lib.wr(A_PHASE_CFG, 32'h0000_0014);
    wait_cause(1, 0, R_NO_PHASE, 2.0, latch_at);
    if (latch_at < 0) return;
    check_rail_fault(R_NO_PHASE);
    tb.u_lib.rd_check(A_STATUS, 32'h0, 32'hFFFF_0F00, "STATUS masks with nothing populated");
    tb.u_lib.wr(A_PHASE_CFG, 32'h0000_0F14);
    tb.u_lib.wait_us(15.0);
    recover_rail(R_NO_PHASE, "NO_PHASE");
    wait_switching(8'h0F, 60.0, ok);
    report_monitors("fault_no_phase");
  endtask

  // ---------------------------------------------------------------------------
  // overload: current limit of every phase at two switching frequencies
  // ---------------------------------------------------------------------------
  localparam int OVERLOAD_LIMIT = ZERO_CODE + 35 * CODES_PER_A;
  localparam real OVERLOAD_US = 15.0;

  task automatic overload(input string what, input int period);
    bit  ok;
    real mean;
    real vmin;
    real vmax;

    prepare(4, 'h0F);
    tb.u_lib.period = period;
    tb.u_lib.uv_cfg = UV_OFF;
    bring_up(40.0, ok);
    if (!ok) return;
    tb.u_lib.wr(A_OC_CFG, 32'd0);
    for (int p = 0; p < 4; p++) tb.u_lib.wr(A_OCL_BASE + addr_t'(4 * p), OVERLOAD_LIMIT);
    tb.u_lib.wait_us(5.0);
    clear_oc_stats();
    for (int p = 0; p < 4; p++) il_watch[p] = 1;
    tb.u_lib.meas_start();
    tb.u_lib.set_load(150.0, 50.0, 0);
    tb.u_lib.wait_us(OVERLOAD_US);
    tb.u_lib.meas_stop(mean, vmin, vmax);
    for (int p = 0; p < 4; p++) il_watch[p] = 0;
    $display("%s: P %0d, 150 A against 4 x %.1f A limits: Vout down to %.4f V", what, period,
             limit_amps(0), vmin);
    report_oc(what, 8'h0F, 12.0, int'(OVERLOAD_US * 360.0) / period / 2);

    // Back to a normal load
    tb.u_lib.meas_start();
    tb.u_lib.set_load(40.0, 50.0, 1);
    tb.u_lib.wait_us(60.0);
    tb.u_lib.meas_stop(mean, vmin, vmax);
    $display("%s: Vout up to %.4f V on the return to 40 A", what, vmax);
    tb.u_lib.measure(20.0, mean, vmin, vmax);
    $display("%s: 60 us after the overload Vout %.4f..%.4f V", what, vmin, vmax);
    tb.u_lib.check_no_fault($sformatf("end of %s", what));
    report_monitors(what);
  endtask

  // ---------------------------------------------------------------------------
  // count_change_oc: phase-count changes with one phase in overcurrent
  // ---------------------------------------------------------------------------
  // An IMON offset of 30 A against a 25 A limit holds phase 1 over its limit at every
  // strobe, so every one of its periods is skipped for overcurrent. Skip mode keeps the
  // skipped periods TRI, so the phase carries no current and stays in this state.
  localparam real OC_OFFSET_A = 30.0;
  localparam int OC_HELD_LIMIT = ZERO_CODE + 25 * CODES_PER_A;

  task automatic count_change_oc();
    bit ok;
    longint latch_at;
    longint seg_start;
    int pulses_before;
    int starts_before;
    bit turned_back;

    prepare(4, 'h3F);
    tb.u_lib.skip_en = 1;
    bring_up(60.0, ok);
    if (!ok) return;
    tb.u_lib.wr(A_OC_CFG, 32'd0);
    tb.u_lib.wr(A_OCL_BASE + 12'h4, OC_HELD_LIMIT);
    mrm_plant_set("offset1", OC_OFFSET_A);
    tb.u_lib.wait_us(5.0);
    clear_oc_stats();
    pulses_before = pulse_count[1];
    starts_before = start_count[1];
    tb.u_lib.meas_start();

    // 4 to 2 and 2 to 6 phases with phase 1 held
    tb.u_lib.wr(A_PHASE_CFG, 32'h0000_3F12);
    wait_switching(8'h03, 60.0, ok);
    check_spacing("count_change_oc 2 phases", 8'h03);
    tb.u_lib.wr(A_PHASE_CFG, 32'h0000_3F16);
    wait_switching(8'h3F, 80.0, ok);
    check_spacing("count_change_oc 6 phases", 8'h3F);
    vout_window("count_change_oc: changes with phase 1 held", VREF_V - REGULATION_V,
                VREF_V + REGULATION_V);
    $display("count_change_oc: phase 1: %0d period starts, %0d skipped for overcurrent, %0d pulses",
             start_count[1] - starts_before, oc_periods[1], pulse_count[1] - pulses_before);
    check(pulse_count[1] == pulses_before, $sformatf(
          "phase 1 drove %0d pulses while held", pulse_count[1] - pulses_before));
    check(oc_periods[1] + 2 >= start_count[1] - starts_before && oc_periods[1] > 25, $sformatf(
          "%0d overcurrent periods of %0d period starts",
          oc_periods[1],
          start_count[1] - starts_before
          ));
    tb.u_lib.rd_check(A_PHASE_CAUSE_BASE + 12'h4, 32'h0, 32'hFFFF_FFFF,
                      "PHASE_CAUSE[1] with OC_COUNT zero");

    // The count restarts after periods without overcurrent, then the fault latches while
    // phases 3 to 5 ramp out and phase 3 becomes rank 2 again
    mrm_plant_set("offset1", 0.0);
    tb.u_lib.wait_us(4.0);
    tb.u_lib.wr(A_OC_CFG, 32'd4);
    tb.u_lib.meas_start();
    tb.u_lib.wr(A_PHASE_CFG, 32'h0000_3F13);
    mrm_plant_set("offset1", OC_OFFSET_A);
    seg_start = now();
    wait_cause(0, 1, C_OVERCURRENT, 20.0, latch_at);
    if (latch_at < 0) return;
    $display(
        "count_change_oc: OVERCURRENT %.2f us into the ramp-out, phase 3 in state %0d weight %0d",
        real'(latch_at - seg_start) / CYCLES_PER_US, tb.u_dut.phase_state[3], tb.u_dut.weight[3]);
    check(tb.u_dut.phase_state[3] == PH_RAMP_OUT || tb.u_dut.phase_state[3] == PH_RAMP_IN,
          "phase 3 not ramping when phase 1 latched its fault");
    turned_back = 0;
    for (int k = 0; k < 30 * 360; k++) begin
      @(posedge i_clk);
      if (tb.u_dut.phase_state[3] == PH_RAMP_IN) turned_back = 1;
    end
    check(turned_back && tb.u_dut.phase_state[3] == PH_ON, $sformatf(
          "phase 3 in state %0d after it became rank 2, turned back %b",
          tb.u_dut.phase_state[3],
          turned_back
          ));
    check_phase_fault(1, C_OVERCURRENT, 8'h3F, 0);
    wait_switching(8'h0D, 60.0, ok);
    check_spacing("count_change_oc after the fault", 8'h0D);
    vout_window("count_change_oc: fault during the ramp-out", VREF_V - REGULATION_V,
                VREF_V + REGULATION_V);
    mrm_plant_set("offset1", 0.0);
    report_monitors("count_change_oc");
  endtask

  // ---------------------------------------------------------------------------
  // vin_uv_division: Vin crosses its threshold while an FF division runs
  // ---------------------------------------------------------------------------
  task automatic vin_uv_division();
    int mid_division;
    longint deadline;

    prepare(4, 'h0F);
    tb.u_lib.sense_cfg = 'h06;
    mrm_plant_set("vin_period", 8.0);
    mrm_plant_set("vin_noise", 0.0);
    tb.u_lib.vin = 9.7;
    tb.u_lib.configure();
    tb.u_lib.wait_us(2.0);
    mid_division = 0;
    for (int k = 0; k < 8; k++) begin
      @(posedge i_clk iff tb.u_dut.vinf_valid);
      tb.u_lib.wait_cycles(k);
      ff_in_uv = 0;
      mrm_plant_set("vin", 8.8);
      deadline = now() + 200;
      while (!tb.u_dut.vin_uv && now() < deadline) @(posedge i_clk);
      check(tb.u_dut.vin_uv, "Vin flag did not rise");
      if (rise_in_division) mid_division++;
      tb.u_lib.wait_cycles(60);
      check(stale_rise_at == uv_flag_rise_at + 1, $sformatf(
            "crossing %0d: FF_STALE rose %0d cycles after the flag",
            k,
            stale_rise_at - uv_flag_rise_at
            ));
      check(int'(tb.u_dut.ff) == ff_at_rise && ff_in_uv == 0, $sformatf(
            "crossing %0d: FF 0x%06h, 0x%06h when the flag rose, %0d results under the flag",
            k,
            tb.u_dut.ff,
            ff_at_rise,
            ff_in_uv
            ));

      // A new division after the flag falls ends the stale FF
      mrm_plant_set("vin", 9.7);
      deadline = now() + 400;
      while ((tb.u_dut.vin_uv || tb.u_dut.ff_stale) && now() < deadline) @(posedge i_clk);
      tb.u_lib.wait_cycles(2);
      check(
          !tb.u_dut.ff_stale && ff_valid_at > uv_flag_fall_at && stale_fall_at >= ff_valid_at &&
            stale_fall_at <= ff_valid_at + 1,
          $sformatf(
          "crossing %0d: FF_STALE fell at %0d, new FF at %0d, flag fell at %0d",
          k,
          stale_fall_at,
          ff_valid_at,
          uv_flag_fall_at
          ));
      tb.u_lib.wait_cycles(40);
    end
    $display("vin_uv_division: %0d of 8 crossings met an FF division in flight", mid_division);
    check(mid_division > 0, "no crossing met a division in flight");
    check(tb.u_dut.u_checker.ff_checked > 0, "no FF result was checked against the model");
    report_monitors("vin_uv_division");
  endtask

  // ---------------------------------------------------------------------------
  // shed_fast_path: a shed decision that meets the fast path
  // ---------------------------------------------------------------------------
  localparam int SHED_DWELL = 7200;
  localparam int SHED_TH = 300 * 64;

  task automatic shed_fast_path();
    bit ok;
    longint write_at;
    longint shed_at;
    longint earliest;
    int period;

    prepare(4, 'h0F);
    tb.u_lib.auto_mode = 1;
    tb.u_lib.fp_exit   = FP_EXIT_NEVER;
    tb.u_lib.fp_time   = FP_ONE_SHOT | 30;
    tb.u_lib.configure();
    tb.u_lib.wr(A_EST_CFG, 32'd6);
    tb.u_lib.wr(A_HYST, 32'd128);
    tb.u_lib.wr(A_DWELL, SHED_DWELL);
    tb.u_lib.wr(A_ADD_TH_BASE + 12'h0, data_t'((40 * 64) << 16 | (20 * 64)));
    tb.u_lib.wr(A_ADD_TH_BASE + 12'h4, 32'hFFFF_0000 | (60 * 64));
    tb.u_lib.wr(A_ADD_TH_BASE + 12'h8, 32'hFFFF_FFFF);
    tb.u_lib.wr(A_ADD_TH_BASE + 12'hC, 32'h0000_FFFF);
    tb.u_lib.wr(A_OC_CFG, 32'd0);
    for (int p = 0; p < 4; p++) tb.u_lib.wr(A_OCL_BASE + addr_t'(4 * p), ZERO_CODE + 32 * 16);
    rail_on(ok);
    if (!ok) return;
    tb.u_lib.set_load(70.0, 20.0, 1);
    wait_switching(8'h0F, 80.0, ok);
    tb.u_lib.wait_us(30.0);
    check(tb.u_dut.n_target == 4, $sformatf("target count %0d at 70 A", tb.u_dut.n_target));
    period = int'(tb.u_dut.cfg.period);

    // Fast path for 30 updates, with the shed threshold raised over the estimate inside it
    tb.u_lib.wr(A_FP_ENTRY, FP_ENTRY_20MV);
    mrm_plant_set("vref", VREF_V + 0.025);
    wait_fast(1, 5.0, ok);
    if (!ok) return;
    tb.u_lib.wait_cycles(100);
    write_at = now();
    tb.u_lib.wr(A_ADD_TH_BASE + 12'h4, 32'hFFFF_0000 | SHED_TH);
    check(tb.u_dut.fast, "fast path ended before the threshold write");
    $display("shed_fast_path: threshold raised %0d cycles into the fast path, estimate %.2f A",
             write_at - fast_rise_at, real'(tb.u_dut.est) / 64.0);
    wait_fast(0, 10.0, ok);
    mrm_plant_set("vref", VREF_V);
    if (!ok) return;
    tb.u_lib.wr(A_FP_ENTRY, 32'hFFFF);
    $display("shed_fast_path: fast path active %.2f us",
             real'(fast_fall_at - fast_rise_at) / CYCLES_PER_US);
    shed_at = -1;
    for (int k = 0; k < SHED_DWELL + 4 * period - 20 && shed_at < 0; k++) begin
      @(posedge i_clk);
      if (tb.u_dut.n_target != 4) shed_at = now();
    end
    earliest = fast_fall_at - 1 + SHED_DWELL;
    $display(
        "shed_fast_path: shed %0d cycles after the fast path ended (DWELL %0d, estimate update every %0d), estimate %.2f A",
        shed_at - fast_fall_at, SHED_DWELL, period, real'(tb.u_dut.est) / 64.0);
    check(shed_at >= earliest, $sformatf(
          "shed %0d cycles after the fast path, DWELL %0d", shed_at - fast_fall_at, SHED_DWELL));
    check(shed_at >= 0 && shed_at <= earliest + period + 8, $sformatf(
          "no shed within one estimate update of DWELL after the fast path (%0d)", shed_at));
    wait_switching(8'h07, 40.0, ok);
    tb.u_lib.check_no_fault("end of shed_fast_path");
    report_monitors("shed_fast_path");
  endtask

  // ---------------------------------------------------------------------------
  // ramp_in_fault and ramp_out_fault: phase faults during a ramp
  // ---------------------------------------------------------------------------
  task automatic wait_weight(input int p, input int state, input int weight, input real timeout_us,
                             output bit ok);
    longint deadline;
    deadline = now() + longint'(timeout_us * CYCLES_PER_US);
    ok = 0;
    while (!ok && now() < deadline) begin
      @(posedge i_clk);
      ok = tb.u_dut.phase_state[p] == state && int'(tb.u_dut.weight[p]) == weight;
    end
    check(ok, $sformatf(
          "phase %0d not in state %0d at weight %0d (state %0d weight %0d)",
          p,
          state,
          weight,
          tb.u_dut.phase_state[p],
          tb.u_dut.weight[p]
          ));
  endtask

  // Weight steps of a ramping phase through a fault elsewhere, one per own period start
  task automatic follow_ramp(input int p, input real timeout_us, output int steps,
                             output bit monotonic, output int state_change);
    int last_weight;
    int last_state;
    bit start_prev;
    longint deadline;
    deadline = now() + longint'(timeout_us * CYCLES_PER_US);
    last_weight = int'(tb.u_dut.weight[p]);
    last_state = int'(tb.u_dut.phase_state[p]);
    steps = 0;
    monotonic = 1;
    state_change = 0;
    start_prev = 0;
    while (tb.u_dut.phase_state[p] != PH_ON && now() < deadline) begin
      @(posedge i_clk);
      if (int'(tb.u_dut.phase_state[p]) != last_state) begin
        state_change++;
        last_state = int'(tb.u_dut.phase_state[p]);
      end
      if (int'(tb.u_dut.weight[p]) != last_weight) begin
        if (int'(tb.u_dut.weight[p]) != last_weight + 1 || !(tb.u_dut.period_start[p] || start_prev))
          monotonic = 0;
        last_weight = int'(tb.u_dut.weight[p]);
        steps++;
      end
      start_prev = tb.u_dut.period_start[p];
    end
  endtask

  task automatic ramp_in_fault();
    bit ok;
    bit monotonic;
    int steps;
    int changes;
    longint latch_at;
    int weight;

    prepare(3, 'h0F);
    bring_up(45.0, ok);
    if (!ok) return;
    set_irq_en(32'h1 << (IRQ_PHASE_LSB + C_STAGE_FAULT));
    tb.u_lib.meas_start();

    // Fault on the phase that ramps in
    tb.u_lib.wr(A_PHASE_CFG, 32'h0000_0F14);
    wait_weight(3, PH_RAMP_IN, 3, 40.0, ok);
    if (!ok) return;
    mrm_plant_set("stage_fault3", 1.0);
    wait_cause(0, 3, C_STAGE_FAULT, 2.0, latch_at);
    tb.u_lib.wait_cycles(4);
    check(!tb.u_dut.switching[3] && tb.u_dut.phase_state[3] != PH_RAMP_IN, $sformatf(
          "phase 3 still switching in state %0d after its fault", tb.u_dut.phase_state[3]));
    check_phase_fault(3, C_STAGE_FAULT, 8'h0F, 1);
    wait_switching(8'h07, 20.0, ok);
    check_spacing("ramp_in_fault: own fault", 8'h07);
    mrm_plant_set("stage_fault3", 0.0);
    tb.u_lib.wait_cycles(10);
    clear_phase_cause(3, C_STAGE_FAULT);

    // Fault on phase 0 while phase 3 ramps in again, which keeps rank 2 and its weight
    wait_weight(3, PH_RAMP_IN, 3, 60.0, ok);
    if (!ok) return;
    mrm_plant_set("stage_fault0", 1.0);
    wait_cause(0, 0, C_STAGE_FAULT, 2.0, latch_at);
    weight = int'(tb.u_dut.weight[3]);
    follow_ramp(3, 20.0, steps, monotonic, changes);
    $display("ramp_in_fault: phase 0 faulted with phase 3 at weight %0d, then %0d steps to ON",
             weight, steps);
    check(tb.u_dut.phase_state[3] == PH_ON && monotonic && changes == 1 && steps == 8 - weight,
          $sformatf(
          "phase 3 ramp after the fault: state %0d, %0d steps from %0d, monotonic %b, %0d state changes",
          tb.u_dut.phase_state[3],
          steps,
          weight,
          monotonic,
          changes
          ));
    check_phase_fault(0, C_STAGE_FAULT, 8'h0F, 1);
    wait_switching(8'h0E, 20.0, ok);
    check_spacing("ramp_in_fault: fault beside the ramp", 8'h0E);
    vout_window("ramp_in_fault", VREF_V - REGULATION_V, VREF_V + REGULATION_V);
    mrm_plant_set("stage_fault0", 0.0);
    tb.u_lib.wait_cycles(10);
    clear_phase_cause(0, C_STAGE_FAULT);
    wait_switching(8'h0F, 80.0, ok);
    tb.u_lib.check_no_fault("end of ramp_in_fault");
    report_monitors("ramp_in_fault");
  endtask

  task automatic ramp_out_fault();
    bit ok;
    bit monotonic;
    int steps;
    int changes;
    longint latch_at;
    int weight;
    int weight_after;

    prepare(4, 'h0F);
    bring_up(45.0, ok);
    if (!ok) return;
    set_irq_en(32'h1 << (IRQ_PHASE_LSB + C_STAGE_FAULT));
    tb.u_lib.meas_start();

    // Fault on the phase that ramps out
    tb.u_lib.wr(A_PHASE_CFG, 32'h0000_0F13);
    wait_weight(3, PH_RAMP_OUT, 5, 20.0, ok);
    if (!ok) return;
    mrm_plant_set("stage_fault3", 1.0);
    wait_cause(0, 3, C_STAGE_FAULT, 2.0, latch_at);
    tb.u_lib.wait_cycles(4);
    check(!tb.u_dut.switching[3], "phase 3 still switching after its fault in the ramp-out");
    check_phase_fault(3, C_STAGE_FAULT, 8'h0F, 1);
    wait_switching(8'h07, 20.0, ok);
    check_spacing("ramp_out_fault: own fault", 8'h07);
    mrm_plant_set("stage_fault3", 0.0);
    tb.u_lib.wait_cycles(10);
    clear_phase_cause(3, C_STAGE_FAULT);
    tb.u_lib.wr(A_PHASE_CFG, 32'h0000_0F14);
    wait_switching(8'h0F, 80.0, ok);

    // Fault on phase 0 during the ramp-out of phase 3, which is then wanted again
    tb.u_lib.wr(A_PHASE_CFG, 32'h0000_0F13);
    wait_weight(3, PH_RAMP_OUT, 5, 20.0, ok);
    if (!ok) return;
    mrm_plant_set("stage_fault0", 1.0);
    wait_cause(0, 0, C_STAGE_FAULT, 2.0, latch_at);
    weight = int'(tb.u_dut.weight[3]);
    for (int k = 0; k < 6 && tb.u_dut.phase_state[3] == PH_RAMP_OUT; k++) @(posedge i_clk);
    weight_after = int'(tb.u_dut.weight[3]);
    check(tb.u_dut.phase_state[3] == PH_RAMP_IN && weight_after == weight, $sformatf(
          "phase 3 in state %0d weight %0d after rank 2 was wanted again at weight %0d",
          tb.u_dut.phase_state[3],
          weight_after,
          weight
          ));
    follow_ramp(3, 20.0, steps, monotonic, changes);
    $display("ramp_out_fault: phase 3 turned back at weight %0d, %0d steps to ON", weight, steps);
    check(tb.u_dut.phase_state[3] == PH_ON && monotonic && changes == 1 && steps == 8 - weight,
          $sformatf(
          "phase 3 after turning back: state %0d, %0d steps from %0d, monotonic %b, %0d state changes",
          tb.u_dut.phase_state[3],
          steps,
          weight,
          monotonic,
          changes
          ));
    check_phase_fault(0, C_STAGE_FAULT, 8'h0F, 1);
    wait_switching(8'h0E, 20.0, ok);
    check_spacing("ramp_out_fault: fault beside the ramp", 8'h0E);
    vout_window("ramp_out_fault", VREF_V - REGULATION_V, VREF_V + REGULATION_V);
    mrm_plant_set("stage_fault0", 0.0);
    tb.u_lib.wait_cycles(10);
    clear_phase_cause(0, C_STAGE_FAULT);
    wait_switching(8'h07, 80.0, ok);
    tb.u_lib.check_no_fault("end of ramp_out_fault");
    report_monitors("ramp_out_fault");
  endtask

  // ---------------------------------------------------------------------------
  // Bus and converter inputs driven directly while the AXI master is parked
  // ---------------------------------------------------------------------------
  logic                  drv_awvalid = 0;
  addr_t                 drv_awaddr = '0;
  logic                  drv_wvalid = 0;
  data_t                 drv_wdata = '0;
  logic                  drv_bready = 0;
  logic                  drv_arvalid = 0;
  addr_t                 drv_araddr = '0;
  logic                  drv_rready = 0;
  logic                  drv_verr_valid = 0;
  verr_t                 drv_verr_data = '0;
  logic                  drv_vin_valid = 0;
  vin_t                  drv_vin_data = '0;
  logic        [NPH-1:0] drv_imon_valid = '0;
  imon_t       [NPH-1:0] drv_imon_data = '0;

  longint                aw_at = -1;
  longint                w_at = -1;
  longint                ar_at = -1;
  int unsigned           b_count = 0;
  int unsigned           r_count = 0;
  data_t                 r_data;
  logic        [    1:0] r_resp;
  logic        [    1:0] b_resp;
  longint                release_at = -1;

  always @(posedge i_clk) begin : handshakes
    if (tb.u_dut.rst_n === 1'b1 && release_at < 0) release_at = now();
    if (tb.i_axil_awvalid && tb.o_axil_awready) aw_at = now();
    if (tb.i_axil_wvalid && tb.o_axil_wready) w_at = now();
    if (tb.i_axil_arvalid && tb.o_axil_arready) ar_at = now();
    if (tb.o_axil_bvalid && tb.i_axil_bready) begin
      b_count++;
      b_resp = tb.o_axil_bresp;
    end
    if (tb.o_axil_rvalid && tb.i_axil_rready) begin
      r_count++;
      r_data = tb.o_axil_rdata;
      r_resp = tb.o_axil_rresp;
    end
  end

  task automatic take_bus();
    force tb.u_axi.o_awvalid = drv_awvalid;
    force tb.u_axi.o_awaddr = drv_awaddr;
    force tb.u_axi.o_awprot = 3'b000;
    force tb.u_axi.o_wvalid = drv_wvalid;
    force tb.u_axi.o_wdata = drv_wdata;
    force tb.u_axi.o_wstrb = 4'hF;
    force tb.u_axi.o_bready = drv_bready;
    force tb.u_axi.o_arvalid = drv_arvalid;
    force tb.u_axi.o_araddr = drv_araddr;
    force tb.u_axi.o_arprot = 3'b000;
    force tb.u_axi.o_rready = drv_rready;
  endtask

  task automatic give_bus();
    release tb.u_axi.o_awvalid;
    release tb.u_axi.o_awaddr;
    release tb.u_axi.o_awprot;
    release tb.u_axi.o_wvalid;
    release tb.u_axi.o_wdata;
    release tb.u_axi.o_wstrb;
    release tb.u_axi.o_bready;
    release tb.u_axi.o_arvalid;
    release tb.u_axi.o_araddr;
    release tb.u_axi.o_arprot;
    release tb.u_axi.o_rready;
  endtask

  task automatic take_converters();
    force tb.i_verr_valid = drv_verr_valid;
    force tb.i_verr_data = drv_verr_data;
    force tb.i_vin_valid = drv_vin_valid;
    force tb.i_vin_data = drv_vin_data;
    force tb.i_imon_valid = drv_imon_valid;
    force tb.i_imon_data = drv_imon_data;
  endtask

  task automatic give_converters();
    release tb.i_verr_valid;
    release tb.i_verr_data;
    release tb.i_vin_valid;
    release tb.i_vin_data;
    release tb.i_imon_valid;
    release tb.i_imon_data;
  endtask

  task automatic read_time(output longint value);
    data_t low;
    data_t high;
    tb.u_lib.rd(A_TIME_LO, low);
    tb.u_lib.rd(A_TIME_HI, high);
    value = longint'({high[15:0], low});
  endtask

  task automatic push_hint(input longint ts, input int tag, input int result);
    tb.u_lib.wr(A_HINT_TS_LO, data_t'(ts[31:0]));
    tb.u_lib.wr(A_HINT_TS_HI, data_t'(ts[47:32]));
    tb.u_lib.wr(A_HINT_CMD, data_t'((4 << 16) | (40 << 6) | tag));
    tb.u_lib.rd_check(A_HINT_CMD, data_t'(result), 32'h7, $sformatf("push of hint %0d", tag));
  endtask

  // ---------------------------------------------------------------------------
  // reset_traffic: reset in mid-traffic, then access and samples at release
  // ---------------------------------------------------------------------------
  localparam int RESET_VERR = -37;
  localparam int RESET_VIN = 2401;
  localparam int RESET_IMON = 2048 + 16 * 12;
  localparam int RESET_PHASE = 2;

  task automatic reset_traffic();
    bit ok;
    data_t data;
    longint time_now;
    longint first_at;
    longint cal_at;
    logic [NPH-1:0] active;
    int b_before;
    int r_before;

    prepare(4, 'h0F);
    bring_up(40.0, ok);
    if (!ok) return;

    // Hints in the table and an event in the log, with its interrupt
    tb.u_lib.wr(A_CTRL, tb.u_lib.ctrl_word(1) | (32'h1 << CTRL_PREFETCH_EN));
    read_time(time_now);
    push_hint(time_now + 64'd3_600_000, 1, HPUSH_OK);
    push_hint(time_now + 64'd4_000_000, 2, HPUSH_OK);
    push_hint(time_now - 64'd100_000, 3, HPUSH_EXPIRED);
    tb.u_lib.rd(A_HINT_STATUS, data);
    check(data[4:0] == 5'd2 && data[13:8] == 6'd1, $sformatf(
          "HINT_STATUS 0x%08h before the reset, expected 2 live and 1 logged", data));
    set_irq_en(32'h1 << IRQ_HINT_EVENT);
    tb.u_lib.wait_cycles(3);
    check(tb.o_irq === 1'b1, "o_irq low with an event logged");

    // Write and read responses left pending, another write address offered
    take_bus();
    @(negedge i_clk);
    drv_awvalid = 1;
    drv_awaddr  = A_DWELL;
    drv_wvalid  = 1;
    drv_wdata   = 32'd4321;
    drv_arvalid = 1;
    drv_araddr  = A_ID;
    for (int k = 0; k < 20 && !(tb.o_axil_bvalid && tb.o_axil_rvalid); k++) begin
      @(negedge i_clk);
      if (aw_at >= now() - 1) drv_awvalid = 0;
      if (w_at >= now() - 1) drv_wvalid = 0;
      if (ar_at >= now() - 1) drv_arvalid = 0;
    end
    check(tb.o_axil_bvalid && tb.o_axil_rvalid, "no pending responses before the reset");
    drv_awvalid = 1;
    drv_awaddr = A_HYST;
    drv_arvalid = 1;
    drv_araddr = A_DWELL;
    active = '0;
    for (int k = 0; k < 400; k++) begin
      @(negedge i_clk);
      for (int p = 0; p < NPH; p++) if (tb.o_pwm[p] != PWM_TRI) active[p] = 1'b1;
    end
    check(active == 8'h0F && tb.o_phase_en == 8'h0F, $sformatf(
          "phases 0x%02h switching, enables 0x%02h before the reset", active, tb.o_phase_en));
    b_before = b_count;
    r_before = r_count;

    // Reset alone, then a request of each kind and a sample of each ADC at release
    tb.u_lib.hold_reset();
    release_at = -1;
    tb.u_lib.wait_cycles(6);
    @(negedge i_clk);
    drv_awvalid = 1;
    drv_awaddr  = A_VREF;
    drv_wvalid  = 1;
    drv_wdata   = 32'd9601;
    drv_bready  = 1;
    drv_arvalid = 1;
    drv_araddr  = A_ID;
    drv_rready  = 1;
    take_converters();
    tb.u_lib.release_reset();
    @(negedge i_clk iff tb.u_dut.rst_n === 1'b1);
    drv_verr_valid = 1;
    drv_verr_data = verr_t'(RESET_VERR);
    drv_vin_valid = 1;
    drv_vin_data = vin_t'(RESET_VIN);
    drv_imon_valid = 8'h1 << RESET_PHASE;
    drv_imon_data[RESET_PHASE] = imon_t'(RESET_IMON);
    @(posedge i_clk);
    first_at = now();
    @(negedge i_clk);
    drv_verr_valid = 0;
    drv_vin_valid  = 0;
    drv_imon_valid = '0;
    if (aw_at == first_at) drv_awvalid = 0;
    if (w_at == first_at) drv_wvalid = 0;
    if (ar_at == first_at) drv_arvalid = 0;

    // Sample outputs one cycle after the strobe, calibration within 8 + 3
    @(posedge i_clk);
    check(tb.u_dut.err_valid && int'(tb.u_dut.err_raw) == RESET_VERR, $sformatf(
          "error sample at release: valid %b value %0d", tb.u_dut.err_valid, tb.u_dut.err_raw));
    check(tb.u_dut.vinf_valid && int'(tb.u_dut.vinf) == RESET_VIN * 16, $sformatf(
          "Vin sample at release: valid %b VIN_FILT %0d, expected %0d",
          tb.u_dut.vinf_valid,
          tb.u_dut.vinf,
          RESET_VIN * 16
          ));
    cal_at = -1;
    for (int k = 0; k < 12 && cal_at < 0; k++) begin
      if (tb.u_dut.cal_valid && tb.u_dut.cal_phase == RESET_PHASE) begin
        cal_at = now();
        check(int'(tb.u_dut.cal_data) == (RESET_IMON - ZERO_CODE) * 4, $sformatf(
              "calibrated sample %0d at release, expected %0d",
              tb.u_dut.cal_data,
              (RESET_IMON - ZERO_CODE) * 4
              ));
      end
      if (cal_at < 0) @(posedge i_clk);
    end
    check(cal_at >= 0 && cal_at - first_at <= 11, $sformatf(
          "IMON sample at release calibrated after %0d cycles", cal_at - first_at));
    for (int k = 0; k < 20 && (b_count == b_before || r_count == r_before); k++) @(posedge i_clk);

    // The plant takes the converters back 16 cycles after the forced strobe, so no
    // IMON channel strobes twice within 8 cycles
    while (now() < first_at + 16) @(posedge i_clk);
    give_converters();
    $display(
        "reset_traffic: internal reset released at %0d, AW %0d W %0d AR %0d, sample calibrated %0d cycles after its strobe",
        first_at, aw_at, w_at, ar_at, cal_at - first_at);
    check(aw_at == first_at && w_at == first_at && ar_at == first_at, $sformatf(
          "requests at release taken at AW %0d W %0d AR %0d, first cycle %0d",
          aw_at,
          w_at,
          ar_at,
          first_at
          ));
    check(b_count == b_before + 1 && b_resp == RESP_OKAY, $sformatf(
          "%0d write responses after the reset, resp %0d", b_count - b_before, b_resp));
    check(r_count == r_before + 1 && r_resp == RESP_OKAY && r_data == ID_VALUE, $sformatf(
          "%0d read responses after the reset, data 0x%08h", r_count - r_before, r_data));
    drv_bready  = 0;
    drv_rready  = 0;
    drv_awvalid = 0;
    drv_wvalid  = 0;
    drv_arvalid = 0;
    @(negedge i_clk);
    give_bus();

    // State after the reset
    tb.u_lib.rd_check(A_VREF, 32'd9601, 32'hFFFF_FFFF, "VREF written at release");
    tb.u_lib.rd_check(A_DWELL, 32'd36000, 32'hFFFF_FFFF, "DWELL at its reset value");
    tb.u_lib.rd_check(A_HYST, 32'h0, 32'hFFFF_FFFF, "HYST at its reset value");
    tb.u_lib.rd_check(A_CTRL, 32'h0, 32'hFFFF_FFFF, "CTRL after the reset");
    tb.u_lib.rd_check(A_IRQ_EN, 32'h0, 32'hFFFF_FFFF, "IRQ_EN after the reset");
    tb.u_lib.rd_check(A_HINT_STATUS, 32'h0, 32'hFFFF_FFFF, "hint table and log after the reset");
    tb.u_lib.rd_check(A_HINT_EVENT, 32'h0, 32'hFFFF_FFFF, "event log after the reset");
    tb.u_lib.rd_check(A_RAIL_CAUSE, 32'h0, 32'hFFFF_FFFF, "RAIL_CAUSE after the reset");
    tb.u_lib.rd_check(A_STATUS, 32'h0, 32'h0000_0F07, "loop and switching after the reset");
    read_time(time_now);
    check(time_now > 0 && time_now < 20000, $sformatf("time base %0d after the reset", time_now));
    tb.u_lib.wr(A_VREF, 32'd9600);
    report_monitors("reset_traffic");
  endtask

  // ---------------------------------------------------------------------------
  // random_init: every flop of the block starts from a random value
  // ---------------------------------------------------------------------------
  bit init_random = 0;
  string init_text = "";

  initial begin
    @(posedge i_clk);
    init_random = !$isunknown(tb.u_dut.time_now) && !$isunknown(tb.u_dut.cfg) &&
        (tb.u_dut.time_now != '0 || tb.u_dut.cfg.period != RST_PERIOD ||
         tb.u_dut.cfg.vref != RST_VREF);
    init_text = $sformatf(
        "time 0x%012h PERIOD %0d VREF %0d pwm 0x%04h en 0x%02h irq %b before the first edge",
        tb.u_dut.time_now,
        tb.u_dut.cfg.period,
        tb.u_dut.cfg.vref,
        tb.o_pwm,
        tb.o_phase_en,
        tb.o_irq
    );
  end

  task automatic random_init();
    bit ok;
    note($sformatf("random_init: %s", init_text));
    check(init_random, "flops did not start from random values; +random_init not in effect");
    check(!$isunknown(tb.o_pwm) && tb.o_pwm == '0 && tb.o_phase_en == '0 && tb.o_irq == 1'b0,
          $sformatf(
          "outputs after reset: pwm 0x%04h en 0x%02h irq %b", tb.o_pwm, tb.o_phase_en, tb.o_irq));
    check(
        !$isunknown(
        {tb.o_axil_awready, tb.o_axil_wready, tb.o_axil_arready, tb.o_axil_bvalid, tb.o_axil_rvalid}
        ) && !tb.o_axil_bvalid && !tb.o_axil_rvalid, "AXI outputs after reset");
    tb.u_lib.rd_check(A_CTRL, 32'h0, 32'hFFFF_FFFF, "CTRL after reset");
    tb.u_lib.rd_check(A_PERIOD, 32'd360, 32'hFFFF_FFFF, "PERIOD after reset");
    tb.u_lib.rd_check(A_RAIL_CAUSE, 32'h0, 32'hFFFF_FFFF, "RAIL_CAUSE after reset");
    tb.u_lib.rd_check(A_IRQ_STATUS, 32'h0, 32'hFFFF_FFFF, "IRQ_STATUS after reset");
    tb.u_lib.rd_check(A_HINT_STATUS, 32'h0, 32'hFFFF_FFFF, "HINT_STATUS after reset");
    tb.u_lib.rd_check(A_DROP_COUNT, 32'h0, 32'hFFFF_FFFF, "DROP_COUNT after reset");
    for (int p = 0; p < NPH; p++)
      tb.u_lib.rd_check(A_PHASE_CAUSE_BASE + addr_t'(4 * p), 32'h0, 32'hFFFF_FFFF, $sformatf(
                        "PHASE_CAUSE[%0d] after reset", p));
    tb.u_lib.rd_check(A_STATUS, 32'h00FF_0000, 32'hFFFF_0F07, "STATUS after reset");

    // The rail still comes up as from a clean start
    prepare(2, 'h03);
    bring_up(10.0, ok);
    tb.u_lib.check_no_fault("end of random_init");
    report_monitors("random_init");
  endtask

  // ---------------------------------------------------------------------------
  // fast_path_oc: a truncated phase stays off under the fast-path override
  // ---------------------------------------------------------------------------
  localparam int FP_SHOTS = 5;

  int unsigned fp_truncations = 0;
  int unsigned fp_rehigh = 0;
  bit          fp_watch = 0;
  bit          fp_after_trunc = 0;
  int          fp_phase = 1;
  int          fp_since = 0;

  // A pulse of the watched phase that ends within 5 cycles of an over-limit strobe
  always @(posedge i_clk) begin : fast_trunc_monitor
    if (fp_watch && tb.u_dut.rst_n === 1'b1) begin
      if (tb.i_imon_valid[fp_phase] && tb.i_imon_data[fp_phase] >= tb.u_dut.cfg.oc_limit[fp_phase])
        fp_since = 0;
      else if (fp_since < 1000) fp_since++;
      if (tb.u_dut.period_start[fp_phase]) fp_after_trunc = 0;
      if (fp_after_trunc && tb.o_pwm[fp_phase] == PWM_HIGH) begin
        fp_rehigh++;
        fp_after_trunc = 0;
      end
      if (high_len[fp_phase] == 0 && last_high_len[fp_phase] > 0 && tb.u_dut.fast &&
          fp_since <= OC_LAT_MAX + 1 &&
          tb.u_dut.truncate[fp_phase] && !fp_after_trunc && !tb.u_dut.period_start[fp_phase]) begin
        fp_truncations++;
        fp_after_trunc = 1;
      end
    end
  end

  task automatic fast_path_oc();
    bit ok;
    data_t data;
    int limit;

    prepare(4, 'h0F);
    tb.u_lib.fp_exit = FP_EXIT_NEVER;
    tb.u_lib.fp_time = (100 << 16) | 10;
    bring_up(60.0, ok);
    if (!ok) return;
    tb.u_lib.wr(A_OC_CFG, 32'd0);
    tb.u_lib.rd(A_IMON_AVG_BASE + 12'h4, data);
    limit = int'(data[31:16]) / 16 + 2 * CODES_PER_A;
    for (int p = 0; p < 4; p++)
      tb.u_lib.wr(A_OCL_BASE + addr_t'(4 * p), (p == 1) ? limit : ZERO_CODE + 40 * CODES_PER_A);
    tb.u_lib.wait_us(5.0);
    clear_oc_stats();
    il_watch[1] = 1;
    fp_phase = 1;
    fp_watch = 1;
    tb.u_lib.meas_start();
    for (int shot = 0; shot < FP_SHOTS; shot++) begin
      tb.u_lib.wr(A_FP_ENTRY, FP_ENTRY_20MV);
      mrm_plant_set("vref", VREF_V + 0.025);
      wait_fast(1, 5.0, ok);
      if (ok) wait_fast(0, 10.0, ok);
      mrm_plant_set("vref", VREF_V);
      if (!ok) break;
      tb.u_lib.wr(A_FP_ENTRY, 32'hFFFF);
      $display("fast_path_oc: shot %0d active %.2f us, %0d truncations so far", shot,
               real'(fast_fall_at - fast_rise_at) / CYCLES_PER_US, fp_truncations);
      tb.u_lib.wait_us(20.0);
    end
    fp_watch = 0;
    $display(
        "fast_path_oc: %0d truncations of phase 1 under the override, %0d HIGH again in the same period",
        fp_truncations, fp_rehigh);
    check(fp_truncations >= FP_SHOTS, $sformatf(
          "only %0d truncations of phase 1 under the override", fp_truncations));
    check(fp_rehigh == 0, $sformatf(
          "phase 1 driven HIGH %0d times after truncation in the same period", fp_rehigh));
    report_oc("fast_path_oc", 8'h02, 12.0, 3);
    il_watch[1] = 0;
    vout_window("fast_path_oc", VREF_V - 0.08, VREF_V + 0.08);
    tb.u_lib.check_no_fault("end of fast_path_oc");
    report_monitors("fast_path_oc");
  endtask

  // ---------------------------------------------------------------------------
  // precharge_start: soft start into a pre-charged output with SKIP_EN clear
  // ---------------------------------------------------------------------------
  localparam real PRECHARGE_V = 0.70;
  localparam real REVERSE_LIMIT_A = 3.0;

  bit     ss_track = 0;
  real    ss_il_min;
  real    ss_vout_min;
  real    ss_vout_max;
  real    closed_vout_max;
  longint closed_at;
  longint closed_peak_at;

  always @(posedge i_clk) begin : soft_start_tracker
    real value;
    if (ss_track && tb.u_dut.rail_run && tb.u_dut.loop_state != LOOP_CLOSED) begin
      for (int p = 0; p < NPH; p++) begin
        value = mrm_plant_get(tb.u_lib.il_name[p]);
        if (value < ss_il_min) ss_il_min = value;
      end
      value = mrm_plant_get("vout");
      if (value < ss_vout_min) ss_vout_min = value;
      if (value > ss_vout_max) ss_vout_max = value;
      closed_at = -1;
    end else if (ss_track && tb.u_dut.loop_state == LOOP_CLOSED) begin
      if (closed_at < 0) closed_at = now();
      value = mrm_plant_get("vout");
      if (value > closed_vout_max) begin
        closed_vout_max = value;
        closed_peak_at  = now();
      end
    end
  end

  task automatic precharge_start();
    bit ok;
    real mean;
    real vmin;
    real vmax;
    longint deadline;

    prepare(4, 'h0F);
    bring_up(0.0, ok);
    if (!ok) return;

    // Rail off, then the load takes the output down to 0.70 V
    tb.u_lib.wr(A_CTRL, tb.u_lib.ctrl_word(0));
    tb.u_lib.wait_us(15.0);
    tb.u_lib.set_load(10.0, 100.0, 0);
    deadline = now() + 100 * 360;
    while (mrm_plant_get("vout") > PRECHARGE_V && now() < deadline) tb.u_lib.wait_cycles(10);
    tb.u_lib.set_load(0.0, 100.0, 0);
    tb.u_lib.wait_us(15.0);
    $display("precharge_start: output pre-charged to %.4f V", mrm_plant_get("vout"));
    check(mrm_plant_get("vout") > PRECHARGE_V - 0.01, "pre-charge below 0.69 V");

    // Soft start in diode emulation
    tb.u_lib.meas_start();
    saw_soft_start = 0;
    ss_il_min = 1.0e9;
    ss_vout_min = 1.0e9;
    ss_track = 1;
    rail_on(ok);
    ss_track = 0;
    tb.u_lib.meas_stop(mean, vmin, vmax);
    $display(
        "precharge_start: soft start from %.3f V: Vout %.4f V lowest before the close, %.4f V highest, lowest inductor current %.3f A",
        PRECHARGE_V, ss_vout_min, vmax, ss_il_min);
    check(saw_soft_start, "no soft start from the pre-charged output");
    check(ss_il_min > -REVERSE_LIMIT_A, $sformatf(
          "reverse inductor current %.3f A in the soft start", ss_il_min));
    check(ss_vout_min > PRECHARGE_V - 0.01, $sformatf(
          "pre-charged output sunk to %.4f V", ss_vout_min));
    tb.u_lib.check_no_fault("end of precharge_start");
    report_monitors("precharge_start");
  endtask

  // ---------------------------------------------------------------------------
  // skip_soft_start: soft start in skip mode, one phase at 400 kHz, 5 A
  // ---------------------------------------------------------------------------
  task automatic skip_soft_start();
    bit  ok;
    real vmax;

    prepare(1, 'h01);
    tb.u_lib.period  = 900;
    tb.u_lib.skip_en = 1;
    tb.u_lib.ss_step = arg_int("SS_STEP", 64);
    tb.u_lib.configure();
    ss_il_min       = 1.0e9;
    ss_vout_min     = 1.0e9;
    ss_vout_max     = -1.0e9;
    closed_vout_max = -1.0e9;
    closed_at       = -1;
    ss_track        = 1;
    fork
      rail_on(ok);
      begin
        while (mrm_plant_get(
            "vout"
        ) < 0.2 && tb.u_dut.loop_state != LOOP_CLOSED)
        tb.u_lib.wait_cycles(10);
        tb.u_lib.set_load(5.0, 100.0, 0);
      end
    join
    tb.u_lib.wait_us(100.0);
    ss_track = 0;
    vmax = (ss_vout_max > closed_vout_max) ? ss_vout_max : closed_vout_max;
    $display(
        "skip_soft_start: SS_STEP %0d, 1 phase, P 900, 5 A: Vout peak %.4f V in the soft start, %.4f V %.1f us after the close (Vref + %.2f mV)",
        tb.u_lib.ss_step, ss_vout_max, closed_vout_max,
        real'(closed_peak_at - closed_at) / CYCLES_PER_US, (vmax - VREF_V) * 1.0e3);
    check(ss_vout_max < VREF_V + 0.010, $sformatf(
          "Vout %.4f V in the skip-mode soft start, over Vref + 10 mV", ss_vout_max));
    check(closed_vout_max < VREF_V + 0.010, $sformatf(
          "Vout %.4f V in the 100 us after the skip-mode soft start closed, over Vref + 10 mV",
          closed_vout_max
          ));
    tb.u_lib.check_no_fault("end of skip_soft_start");
    report_monitors("skip_soft_start");
  endtask

  // ---------------------------------------------------------------------------
  // bank_steady_error: bank change during a load ramp with the load line on
  // ---------------------------------------------------------------------------
  localparam int STEADY_WINDOW = 8;
  localparam int STEP_LSB = 4;
  localparam real RAMP_A_PER_US = 10.0;

  typedef struct {
    int     duty;
    int     model_duty;
    longint e;
    longint p;
    longint integ;
    longint u;
    longint i36;
    int     bank;
    int     shift;
  } update_rec_t;

  update_rec_t updates            [$];
  bit          record_updates = 0;

  always @(posedge i_clk) begin : update_recorder
    update_rec_t rec;
    if (record_updates && tb.u_dut.duty_valid && tb.u_dut.loop_state == LOOP_CLOSED) begin
      rec.duty       = int'(tb.u_dut.duty);
      rec.model_duty = int'(mrm_ref_comp_get("duty"));
      rec.e          = mrm_ref_comp_get("e");
      rec.p          = mrm_ref_comp_get("p");
      rec.integ      = mrm_ref_comp_get("i");
      rec.u          = mrm_ref_comp_get("u");
      rec.i36        = mrm_ref_comp_get("i36");
      rec.bank       = int'(mrm_ref_comp_get("bank"));
      rec.shift      = int'(mrm_ref_comp_get("shift"));
      updates.push_back(rec);
    end
  end

  function automatic longint term(input longint c, input longint x, input int s);
    return (c * x + (64'sd1 <<< (s - 1))) >>> s;
  endfunction

  function automatic longint sat24(input longint x);
    return (x > 8388607) ? 8388607 : (x < -8388608) ? -8388608 : x;
  endfunction

  function automatic int duty_of(input longint u, input longint ff, input int duty_max);
    longint onepu;
    longint draw;
    onepu = (64'sd1 <<< 22) + u;
    if (onepu <= 0) return 0;
    draw = (ff * onepu + (64'sd1 <<< 29)) >>> 30;
    if (draw > 65535) draw = 65535;
    return (draw > duty_max) ? duty_max : int'(draw);
  endfunction

  function automatic longint sat_bits(input longint x, input int bits);
    longint hi;
    hi = (64'sd1 <<< (bits - 1)) - 1;
    return (x > hi) ? hi : (x < -hi - 1) ? -hi - 1 : x;
  endfunction

  // The update n at whose end the bank changes shifts the DC part of P into
  // the new bank (Block Specification, section 5.8): both P taps move by
  // d = term(g_new - g_old, e[n], 4) and I by -(d << 4), unless a freeze rule
  // withholds the shift. The transient part of P stays and decays with the new
  // poles, so the loop's own motion at n + 1 is the new law run from the
  // shifted state, with no integrator freeze at n + 1.
  task automatic bank_steady_error();
    bit ok;
    int ki, b0, b1, b2, a1, a2, g;
    int ki_old, b0_old, b1_old, b2_old, a1_old, a2_old, g_old;
    longint d;
    longint p0;
    longint p1;
    longint i_shift;
    longint p_next;
    int n;
    int duty_max;
    int own_duty;
    int naive_duty;
    int residual;
    int naive_residual;
    longint ff;
    longint own_u;
    longint e_min;
    longint e_max;
    longint p_naive;
    longint i_naive;
    real e_mean;

    prepare(8, 'hFF);
    tb.u_lib.ll_en = 1;
    tb.u_lib.rll = 205;
    tb.u_lib.design_count[0] = 8;
    tb.u_lib.design_count[1] = 4;
    bring_up(40.0, ok);
    if (!ok) return;
    mrm_ref_design(4, 360, 12.0, ki, b0, b1, b2, a1, a2, g);
    mrm_ref_design(8, 360, 12.0, ki_old, b0_old, b1_old, b2_old, a1_old, a2_old, g_old);

    // Ramp at 10 A/us, then bank 1 for eight phases 12 us into it
    tb.u_lib.set_load(240.0, RAMP_A_PER_US, 0);
    tb.u_lib.wait_us(9.0);
    updates.delete();
    record_updates = 1;
    tb.u_lib.wait_us(3.0);
    tb.u_lib.wr(A_BANK_MAP, 32'h1 << 14);
    tb.u_lib.wait_us(3.0);
    record_updates = 0;

    n = -1;
    foreach (updates[k]) if (updates[k].bank != updates[0].bank && n < 0) n = k;
    check(n >= STEADY_WINDOW && n + 1 < updates.size(), $sformatf(
          "bank change at update %0d of %0d recorded", n, updates.size()));
    if (n < STEADY_WINDOW || n + 1 >= updates.size()) return;

    // Error over the updates before the change
    e_min  = updates[n].e;
    e_max  = updates[n].e;
    e_mean = 0.0;
    for (int k = n - STEADY_WINDOW + 1; k <= n; k++) begin
      if (updates[k].e < e_min) e_min = updates[k].e;
      if (updates[k].e > e_max) e_max = updates[k].e;
      e_mean += real'(updates[k].e) / real'(STEADY_WINDOW);
    end

    // Expected duty from the update before the change and the new law's own motion
    ff = longint'(tb.u_dut.ff);
    duty_max = int'(tb.u_dut.cfg.duty_max);
    d = term(longint'(g - g_old), updates[n].e, 4);
    if (updates[n].shift != 0) begin
      p0      = updates[n].p + d;
      p1      = updates[n-1].p + d;
      i_shift = updates[n].i36 - (d <<< 4);
    end else begin
      p0      = updates[n].p;
      p1      = updates[n-1].p;
      i_shift = updates[n].i36;
    end
    p_next = sat_bits(term(b0, updates[n+1].e, 4) + term(b1, updates[n].e, 4) +
                          term(b2, updates[n-1].e, 4) - term(a1, p0, 22) - term(a2, p1, 22), 32);
    own_u = sat24(term(sat_bits(i_shift + longint'(ki) * updates[n+1].e, 36) + (p_next <<< 4), 1, 12));
    own_duty = duty_of(own_u, ff, duty_max);
    residual = updates[n+1].duty - own_duty;

    // The same update with the new coefficients and no re-initialization
    p_naive = sat24(
        term(
            b0, updates[n+1].e, 12
        ) + term(
            b1, updates[n].e, 12
        ) + term(
            b2, updates[n-1].e, 12
        ) - term(
            a1, updates[n].p, 22
        ) - term(
            a2, updates[n-1].p, 22)
    );
    i_naive = sat24(updates[n].integ + term(ki, updates[n+1].e, 12));
    naive_duty = duty_of(sat24(i_naive + p_naive), ff, duty_max);
    naive_residual = naive_duty - own_duty;
    $display(
        "bank_steady_error: e %0d..%0d (mean %.1f, %.2f mV) before the change, duty %0d -> %0d -> %0d, own motion to %0d, step %0d LSB, %0d without the shift (shift %0d, d %0d)",
        e_min, e_max, e_mean, e_mean / 128.0, updates[n-1].duty, updates[n].duty,
        updates[n+1].duty, own_duty, residual, naive_residual, updates[n].shift, d);
    check(e_mean > 128.0 || e_mean < -128.0, $sformatf(
          "error %.1f before the change is too close to zero", e_mean));
    check(e_max - e_min <= 4 * 64, $sformatf(
          "error %0d..%0d not steady before the change", e_min, e_max));
    check(updates[n].duty == updates[n].model_duty && updates[n+1].duty == updates[n+1].model_duty,
          "duty around the bank change differs from the reference model");
    check(residual <= STEP_LSB && residual >= -STEP_LSB, $sformatf(
          "duty steps %0d LSB at the bank change beyond the loop's own motion", residual));
    check(naive_residual > STEP_LSB || naive_residual < -STEP_LSB, $sformatf(
          "a plain coefficient swap steps only %0d LSB, the case cannot tell", naive_residual));
    tb.u_lib.wait_us(60.0);
    tb.u_lib.check_no_fault("end of bank_steady_error");
    report_monitors("bank_steady_error");
  endtask

  // ---------------------------------------------------------------------------
  // imon_same_cycle: all eight channels strobe together
  // ---------------------------------------------------------------------------
  // How many strobes land over the limit depends on where the plant's samples
  // fall on the ripple, so the expected count is taken from those samples
  // A strobe whose pulse is still HIGH at the end of the window is not counted.
  task automatic check_strobe_count(input string what, input logic [NPH-1:0] phases);
    int expected;
    for (int p = 0; p < NPH; p++) begin
      if (!phases[p]) continue;
      expected = int'(oc_over_strobes[p]) - ((oc_t0[p] >= 0) ? 1 : 0);
      $display("figure: %s: phase %0d: %0d strobes over the limit while HIGH, %0d truncations seen",
               what, p, expected, oc_lat_count[p]);
      check(expected > 0, $sformatf("%s: phase %0d: no strobe over the limit", what, p));
      check(int'(oc_lat_count[p]) == expected, $sformatf(
            "%s: phase %0d: %0d truncations for %0d strobes over the limit",
            what,
            p,
            oc_lat_count[p],
            expected
            ));
    end
  endtask

  task automatic imon_same_cycle();
    bit ok;
    data_t data;
    int limit;

    // The strobe slots move, so the change is made under reset to keep 8 cycles between strobes
    prepare(8, 'hFF);
    tb.u_lib.hold_reset();
    mrm_plant_set("imon_stagger", 0.0);
    tb.u_lib.reset_dut(8);
    bring_up(120.0, ok);
    if (!ok) return;
    tb.u_lib.wr(A_OC_CFG, 32'd0);

    // Phase 7 alone over its limit, set at its average less an optional margin
    tb.u_lib.rd(A_IMON_AVG_BASE + 12'h1C, data);
    limit = int'(data[31:16]) / 16 - tb.u_loop.arg_int("OC_MARGIN_CODES", 0);
    clear_oc_stats();
    il_watch[7] = 1;
    tb.u_lib.wr(A_OCL_BASE + 12'h1C, data_t'(limit));
    tb.u_lib.wait_us(30.0);
    report_oc("imon_same_cycle phase 7", 8'h80, 12.0, 1);
    check_strobe_count("imon_same_cycle phase 7", 8'h80);
    for (int p = 0; p < 7; p++)
      check(oc_periods[p] == 0, $sformatf("phase %0d truncated with only phase 7 limited", p));
    il_watch[7] = 0;

    // Every phase over its limit
    for (int p = 0; p < NPH; p++) begin
      tb.u_lib.rd(A_IMON_AVG_BASE + addr_t'(4 * p), data);
      tb.u_lib.wr(A_OCL_BASE + addr_t'(4 * p), data_t'(int'(data[31:16]) / 16 + 2 * CODES_PER_A));
    end
    clear_oc_stats();
    for (int p = 0; p < NPH; p++) il_watch[p] = 1;
    tb.u_lib.meas_start();
    tb.u_lib.wait_us(30.0);
    for (int p = 0; p < NPH; p++) il_watch[p] = 0;
    report_oc("imon_same_cycle all phases", 8'hFF, 12.0, 1);
    check_strobe_count("imon_same_cycle all phases", 8'hFF);
    vout_window("imon_same_cycle", VREF_V - 0.05, VREF_V + 0.05);
    for (int p = 0; p < NPH; p++) tb.u_lib.wr(A_OCL_BASE + addr_t'(4 * p), 32'hFFF);
    tb.u_lib.wait_us(20.0);
    tb.u_lib.check_no_fault("end of imon_same_cycle");
    report_monitors("imon_same_cycle");
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  task automatic run(input string name);
    case (name)
      "fault_oc":           fault_oc();
      "fault_stage":        fault_stage();
      "fault_ready_lost":   fault_ready_lost();
      "fault_wake_timeout": fault_wake_timeout();
      "fault_ready_stuck":  fault_ready_stuck();
      "fault_ov":           fault_ov();
      "fault_uv":           fault_uv();
      "fault_vin_uv":       fault_vin_uv();
      "fault_no_phase":     fault_no_phase();
      "overload_1mhz":      overload("overload_1mhz", 360);
      "overload_400khz":    overload("overload_400khz", 900);
      "count_change_oc":    count_change_oc();
      "vin_uv_division":    vin_uv_division();
      "shed_fast_path":     shed_fast_path();
      "ramp_in_fault":      ramp_in_fault();
      "ramp_out_fault":     ramp_out_fault();
      "reset_traffic":      reset_traffic();
      "random_init":        random_init();
      "fast_path_oc":       fast_path_oc();
      "precharge_start":    precharge_start();
      "skip_soft_start":    skip_soft_start();
      "bank_steady_error":  bank_steady_error();
      "imon_same_cycle":    imon_same_cycle();
      default:              check(0, $sformatf("unknown protection test %s", name));
    endcase
  endtask

endmodule
