// =============================================================================
// mrm_test_lib.sv : register access, rail set-up and measurements for tests
// =============================================================================

module mrm_test_lib
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
  import mrm_dpi_pkg::*;
  import mrm_tb_pkg::*;
(
    input  logic i_clk,
    output logic o_rst_n
);

  localparam real CYCLES_PER_US = 360.0;
  localparam real VREF_V = 0.75;
  localparam int FP_OFF = 'hFFFF;

  longint cycle_r = 0;
  always @(posedge i_clk) cycle_r <= cycle_r + 1;

  initial o_rst_n = 1'b0;

  // ---------------------------------------------------------------------------
  // Time and reset
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(input longint count);
    repeat (count) @(posedge i_clk);
  endtask

  task automatic wait_us(input real us);
    wait_cycles(longint'(us * CYCLES_PER_US));
  endtask

  task automatic hold_reset();
    @(posedge i_clk);
    o_rst_n <= 1'b0;
  endtask

  task automatic release_reset();
    @(posedge i_clk);
    o_rst_n <= 1'b1;
  endtask

  task automatic reset_dut(input int cycles = 8);
    @(posedge i_clk);
    o_rst_n <= 1'b0;
    wait_cycles(cycles);
    o_rst_n <= 1'b1;
    wait_cycles(4);
  endtask

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  task automatic wr(input addr_t addr, input data_t data);
    tb.u_axi.write(addr, data, 4'hF, RESP_OKAY);
  endtask

  task automatic wr_expect(input addr_t addr, input data_t data, input logic [3:0] strb,
                           input logic [1:0] resp);
    tb.u_axi.write(addr, data, strb, resp);
  endtask

  task automatic rd(input addr_t addr, output data_t data);
    tb.u_axi.read(addr, RESP_OKAY, data);
  endtask

  task automatic rd_expect(input addr_t addr, input logic [1:0] resp, output data_t data);
    tb.u_axi.read(addr, resp, data);
  endtask

  task automatic rd_check(input addr_t addr, input data_t expected, input data_t mask,
                          input string what);
    data_t data;
    tb.u_axi.read(addr, RESP_OKAY, data);
    check((data & mask) == (expected & mask), $sformatf(
          "%s (0x%03h) read 0x%08h, expected 0x%08h mask 0x%08h", what, addr, data, expected, mask
          ));
  endtask

  // ---------------------------------------------------------------------------
  // Plant
  // ---------------------------------------------------------------------------
  string il_name[NPH];
  initial for (int p = 0; p < NPH; p++) il_name[p] = $sformatf("il%0d", p);

  function automatic void plant(input string name, input real value);
    mrm_plant_set(name, value);
  endfunction

  function automatic real plant_get(input string name);
    return mrm_plant_get(name);
  endfunction

  // Target load with a slew in A/us, waiting for the ramp when asked
  task automatic set_load(input real amps, input real slew_a_per_us, input bit wait_ramp);
    real from;
    from = mrm_plant_get("iload");
    mrm_plant_set("slew", slew_a_per_us * 1.0e-3);
    mrm_plant_set("iload", amps);
    if (wait_ramp && slew_a_per_us > 0.0)
      wait_us(((amps > from) ? amps - from : from - amps) / slew_a_per_us + 1.0);
  endtask

  // ---------------------------------------------------------------------------
  // Output measurement
  // ---------------------------------------------------------------------------
  bit     meas_on = 0;
  real    meas_sum;
  real    meas_min;
  real    meas_max;
  real    meas_iload_sum;
  real    meas_il_min;
  longint meas_count;
  int     meas_il_phases = 0;

  always @(posedge i_clk) begin
    real v;
    real il;
    if (meas_on) begin
      v = mrm_plant_get("vout");
      meas_sum += v;
      meas_iload_sum += mrm_plant_get("iload");
      if (v < meas_min) meas_min = v;
      if (v > meas_max) meas_max = v;
      for (int p = 0; p < meas_il_phases; p++) begin
        il = mrm_plant_get(il_name[p]);
        if (il < meas_il_min) meas_il_min = il;
      end
      meas_count++;
    end
  end

  task automatic meas_start();
    meas_sum       = 0.0;
    meas_iload_sum = 0.0;
    meas_min       = 1.0e9;
    meas_max       = -1.0e9;
    meas_il_min    = 1.0e9;
    meas_count     = 0;
    meas_on        = 1;
  endtask

  task automatic meas_stop(output real mean, output real vmin, output real vmax);
    meas_on = 0;
    mean    = (meas_count > 0) ? meas_sum / real'(meas_count) : 0.0;
    vmin    = meas_min;
    vmax    = meas_max;
  endtask

  task automatic measure(input real us, output real mean, output real vmin, output real vmax);
    meas_start();
    wait_us(us);
    meas_stop(mean, vmin, vmax);
  endtask

  function automatic real mean_iload();
    return (meas_count > 0) ? meas_iload_sum / real'(meas_count) : 0.0;
  endfunction

  // ---------------------------------------------------------------------------
  // Rail set-up knobs
  // ---------------------------------------------------------------------------
  int  n_phase;
  int  n_min;
  int  populated;
  int  period;
  real vin;
  bit  ll_en;
  bit  skip_en;
  bit  auto_mode;
  bit  slope_en;
  int  rll;
  int  ss_step;
  int  fp_entry;
  int  fp_exit;
  int  fp_slope;
  int  fp_time;
  int  fp_settle;
  int  min_time;
  int  duty_lim;
  int  zc_th;
  int  bal_gain;
  int  bal_lim;
  int  sense_cfg;
  int  ov_cfg;
  int  uv_cfg;
  int  design_count[NBANK];
  int  count_bank  [1:NPH];

  task automatic set_defaults();
    n_phase   = 8;
    n_min     = 1;
    populated = 'hFF;
    period    = 360;
    vin       = 12.0;
    ll_en     = 0;
    skip_en   = 0;
    auto_mode = 0;
    slope_en  = 0;
    rll       = 0;
    ss_step   = 64;
    fp_entry  = FP_OFF;
    fp_exit   = 0;
    fp_slope  = FP_OFF;
    fp_time   = 'h0040_0040;
    fp_settle = {8'h0, RST_SETTLE_COUNT, 4'h0, RST_SETTLE_BAND};
    min_time  = 'h120B;
    duty_lim  = 'h4000_0000;
    zc_th     = 0;
    bal_gain  = 0;
    bal_lim   = 0;
    sense_cfg = 'h26;
    ov_cfg    = 'h0004_00C8;
    uv_cfg    = 'h0004_0338;
    for (int b = 0; b < NBANK; b++) design_count[b] = 0;
    for (int n = 1; n <= NPH; n++) count_bank[n] = 0;
  endtask

  function automatic data_t ctrl_word(input bit rail);
    return data_t'({slope_en, 1'b0, ll_en, skip_en, auto_mode, rail});
  endfunction

  function automatic real rll_ohm();
    return real'(rll & 'hFFFF) / 1024.0 * 1.0e-3;
  endfunction

  function automatic real setpoint(input real iload);
    return VREF_V - (ll_en ? rll_ohm() * iload : 0.0);
  endfunction

  // ---------------------------------------------------------------------------
  // Coefficient banks
  // ---------------------------------------------------------------------------
  task automatic write_coefs(input int ki, input int b0, input int b1, input int b2, input int a1,
                             input int a2, input int g);
    wr(A_COEF_BASE + 12'h00, data_t'(ki) & 32'h00FF_FFFF);
    wr(A_COEF_BASE + 12'h04, data_t'(b0) & 32'h00FF_FFFF);
    wr(A_COEF_BASE + 12'h08, data_t'(b1) & 32'h00FF_FFFF);
    wr(A_COEF_BASE + 12'h0C, data_t'(b2) & 32'h00FF_FFFF);
    wr(A_COEF_BASE + 12'h10, data_t'(a1) & 32'h00FF_FFFF);
    wr(A_COEF_BASE + 12'h14, data_t'(a2) & 32'h00FF_FFFF);
    wr(A_COEF_BASE + 12'h18, data_t'(g) & 32'h00FF_FFFF);
  endtask

  task automatic wait_commit_done();
    data_t data;
    int polls;
    polls = 0;
    do begin
      rd(A_COEF_COMMIT, data);
      polls++;
    end while (data[8] && polls < 200);
    check(!data[8], "COEF_COMMIT still pending after 200 reads");
  endtask

  task automatic commit_bank(input int bank);
    wr(A_COEF_COMMIT, data_t'(bank));
    wait_commit_done();
  endtask

  task automatic load_design(input int bank, input int count, input int per, input real volts);
    int ki, b0, b1, b2, a1, a2, g;
    mrm_ref_design(count, per, volts, ki, b0, b1, b2, a1, a2, g);
    note($sformatf(
         "bank %0d for %0d phases, P %0d, Vin %.2f: ki %0d b %0d %0d %0d a %0d %0d g %0d",
         bank,
         count,
         per,
         volts,
         ki,
         b0,
         b1,
         b2,
         a1,
         a2,
         g
         ));
    write_coefs(ki, b0, b1, b2, a1, a2, g);
    commit_bank(bank);
  endtask

  // ---------------------------------------------------------------------------
  // Configuration and start-up
  // ---------------------------------------------------------------------------
  task automatic configure();
    data_t bank_map;
    if (design_count[0] == 0) design_count[0] = n_phase;
    mrm_plant_set("vin", vin);
    wr(A_PHASE_CFG, data_t'((populated << 8) | (n_min << 4) | n_phase));
    wr(A_PERIOD, data_t'(period));
    wr(A_MIN_TIME, data_t'(min_time));
    wr(A_DUTY_LIM, data_t'(duty_lim));
    wr(A_SS_STEP, {RST_SS_TIMEOUT, 16'(ss_step)});
    wr(A_RLL, data_t'(rll));
    wr(A_FP_ENTRY, data_t'(fp_entry));
    wr(A_FP_EXIT, data_t'(fp_exit) & 32'hFFFF);
    wr(A_FP_SLOPE, data_t'(fp_slope));
    wr(A_FP_TIME, data_t'(fp_time));
    // Written only when changed, so that the bus timing draws of older tests stay as they were
    if (fp_settle != {8'h0, RST_SETTLE_COUNT, 4'h0, RST_SETTLE_BAND}) wr(A_FP_SETTLE, data_t'(fp_settle));
    wr(A_ZC_TH, data_t'(zc_th) & 32'hFFFF);
    wr(A_BAL_GAIN, data_t'(bal_gain));
    wr(A_BAL_LIM, data_t'(bal_lim));
    wr(A_SENSE_CFG, data_t'(sense_cfg));
    wr(A_OV_CFG, data_t'(ov_cfg));
    wr(A_UV_CFG, data_t'(uv_cfg));
    bank_map = '0;
    for (int n = 1; n <= NPH; n++) bank_map[2*n-2+:2] = 2'(count_bank[n]);
    wr(A_BANK_MAP, bank_map);
    for (int b = 0; b < NBANK; b++)
      if (design_count[b] > 0) load_design(b, design_count[b], period, vin);
    wr(A_CTRL, ctrl_word(0));
  endtask

  task automatic wait_loop_state(input loop_state_e state, input real timeout_us, output bit ok);
    data_t  data;
    longint deadline;
    deadline = cycle_r + longint'(timeout_us * CYCLES_PER_US);
    ok = 0;
    while (!ok && cycle_r < deadline) begin
      rd(A_STATUS, data);
      if (loop_state_e'(data[1:0]) == state) ok = 1;
      else wait_cycles(200);
    end
  endtask

  task automatic dump_status();
    data_t data;
    rd(A_STATUS, data);
    note($sformatf("STATUS 0x%08h, Vout %.4f V", data, mrm_plant_get("vout")));
    rd(A_RAIL_CAUSE, data);
    note($sformatf("RAIL_CAUSE 0x%08h", data));
    for (int p = 0; p < n_phase; p++) begin
      rd(A_PHASE_STATUS_BASE + addr_t'(4 * p), data);
      note($sformatf("PHASE_STATUS[%0d] 0x%08h", p, data));
      rd(A_PHASE_CAUSE_BASE + addr_t'(4 * p), data);
      note($sformatf("PHASE_CAUSE[%0d] 0x%08h", p, data));
    end
  endtask

  task automatic rail_up(input real timeout_us, output bit ok);
    longint start;
    data_t data;
    int polls;

    // Vin must be seen before the rail is enabled, or VIN_UV latches
    polls = 0;
    do begin
      rd(A_STATUS, data);
      if (data[4]) wait_cycles(100);
      polls++;
    end while (data[4] && polls < 100);
    check(!data[4], "STATUS VIN_UV still set before RAIL_EN");
    start = cycle_r;
    wr(A_CTRL, ctrl_word(1));
    wait_loop_state(LOOP_CLOSED, timeout_us, ok);
    check(ok, $sformatf("loop not CLOSED within %.0f us of RAIL_EN", timeout_us));
    if (!ok) dump_status();
    if (ok)
      note($sformatf(
           "loop CLOSED %.1f us after RAIL_EN, Vout %.4f V",
           real'(cycle_r - start) / CYCLES_PER_US,
           mrm_plant_get(
               "vout"
           )
           ));
  endtask

  task automatic check_no_fault(input string where);
    data_t data;
    rd(A_RAIL_CAUSE, data);
    check(data == 0, $sformatf("%s: RAIL_CAUSE 0x%0h", where, data));
    for (int p = 0; p < NPH; p++) begin
      rd(A_PHASE_CAUSE_BASE + addr_t'(4 * p), data);
      check(data == 0, $sformatf("%s: PHASE_CAUSE[%0d] 0x%0h", where, p, data));
    end
    rd(A_CTRL, data);
    check(data[CTRL_RAIL_EN], $sformatf("%s: RAIL_EN cleared", where));
  endtask

  // ---------------------------------------------------------------------------
  // IMON errors and their calibration
  // ---------------------------------------------------------------------------
  task automatic set_imon_errors();
    real gain_error;
    real offset_error;
    for (int p = 0; p < NPH; p++) begin
      gain_error   = random_real(-0.06, 0.06);
      offset_error = random_real(-2.0, 2.0);
      mrm_plant_set($sformatf("gain_err%0d", p), gain_error);
      mrm_plant_set($sformatf("offset%0d", p), offset_error);
      note($sformatf("phase %0d IMON gain error %.4f offset %.3f A", p, gain_error, offset_error));
    end
  endtask

  bit cal_on = 0;
  real cal_il_sum[NPH];
  longint cal_count;

  always @(posedge i_clk) begin
    if (cal_on) begin
      for (int p = 0; p < NPH; p++) cal_il_sum[p] += mrm_plant_get(il_name[p]);
      cal_count++;
    end
  end

  // Mean raw code (IMON_AVG reads) and true current of each phase over a window
  task automatic cal_point(input real us, output real raw_mean[NPH], output real il_mean[NPH]);
    data_t data;
    real raw_sum[NPH];
    int reads;
    longint deadline;
    for (int p = 0; p < NPH; p++) begin
      raw_sum[p]    = 0.0;
      cal_il_sum[p] = 0.0;
    end
    cal_count = 0;
    reads = 0;
    cal_on = 1;
    deadline = cycle_r + longint'(us * CYCLES_PER_US);
    while (cycle_r < deadline) begin
      for (int p = 0; p < n_phase; p++) begin
        rd(A_IMON_AVG_BASE + addr_t'(4 * p), data);
        raw_sum[p] += real'(data[31:16]) / 16.0;
      end
      reads++;
      wait_cycles(100);
    end
    cal_on = 0;
    for (int p = 0; p < NPH; p++) begin
      raw_mean[p] = (reads > 0) ? raw_sum[p] / real'(reads) : 0.0;
      il_mean[p]  = (cal_count > 0) ? cal_il_sum[p] / real'(cal_count) : 0.0;
    end
  endtask

  // Two load points per phase, as a production test would take them
  task automatic calibrate_imon(input real low_amps, input real high_amps);
    real raw_low[NPH];
    real il_low[NPH];
    real raw_high[NPH];
    real il_high[NPH];
    real slope;
    real zero_code;
    int gain;
    int offset;
    set_load(low_amps, 5.0, 1);
    wait_us(60.0);
    cal_point(60.0, raw_low, il_low);
    set_load(high_amps, 5.0, 1);
    wait_us(60.0);
    cal_point(60.0, raw_high, il_high);
    for (int p = 0; p < n_phase; p++) begin
      slope = (raw_high[p] - raw_low[p]) / (il_high[p] - il_low[p]);
      zero_code = raw_low[p] - slope * il_low[p];
      gain = int'(262144.0 / slope);
      offset = int'(zero_code);
      check(gain > 0 && gain < 65536 && offset >= 0 && offset < 4096, $sformatf(
            "phase %0d calibration out of range: gain %0d offset %0d", p, gain, offset));
      note($sformatf(
           "phase %0d CAL: %.3f codes/A, zero %.2f, GAIN 0x%04h OFFSET %0d (%.2f A/%.2f A)",
           p,
           slope,
           zero_code,
           gain,
           offset,
           il_low[p],
           il_high[p]
           ));
      wr(A_CAL_BASE + addr_t'(4 * p), data_t'((offset << 16) | (gain & 'hFFFF)));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Duty shifts around coefficient events
  // ---------------------------------------------------------------------------
  // The duty is noisy from update to update, so a step is judged on the mean
  // of 8 closed-loop updates after an event against the mean of the 8 before.
  // Steady-state shifts of the same measure give the noise floor.
  localparam int STEP_WINDOW = 8;

  int duty_ring[2*STEP_WINDOW];
  int duty_count = 0;
  int quiet_step_max = 0;
  int event_step_max = 0;
  int event_wait = -1;
  int event_before = 0;
  int quiet_hold = 0;
  bit watch_banks = 0;

  function automatic int ring_mean(input int first, input int count);
    int sum;
    sum = 0;
    for (int k = first; k < first + count; k++) sum += duty_ring[k];
    return sum / count;
  endfunction

`ifndef GATE_LEVEL
  always @(posedge i_clk) begin
    int shift;
    if (tb.u_dut.duty_valid && tb.u_dut.loop_state == LOOP_CLOSED) begin
      for (int k = 2 * STEP_WINDOW - 1; k > 0; k--) duty_ring[k] = duty_ring[k-1];
      duty_ring[0] = int'(tb.u_dut.duty);
      duty_count++;
      if (event_wait > 0) begin
        event_wait--;
        if (event_wait == 0) begin
          shift = ring_mean(0, STEP_WINDOW) - event_before;
          if (shift < 0) shift = -shift;
          if (shift > event_step_max) event_step_max = shift;
          event_wait = -1;
        end
      end else if (quiet_hold > 0) begin
        quiet_hold--;
      end else if (duty_count >= 2 * STEP_WINDOW) begin
        shift = ring_mean(0, STEP_WINDOW) - ring_mean(STEP_WINDOW, STEP_WINDOW);
        if (shift < 0) shift = -shift;
        if (shift > quiet_step_max) quiet_step_max = shift;
      end
    end else if (tb.u_dut.loop_state != LOOP_CLOSED) begin
      duty_count = 0;
    end
    if (watch_banks && tb.u_dut.bank_change) watch_event();
  end
`endif

  function automatic void reset_steps();
    quiet_step_max = 0;
    event_step_max = 0;
    event_wait = -1;
  endfunction

  // The event update itself is skipped, then the next window is compared
  function automatic void watch_event();
    event_before = (duty_count >= STEP_WINDOW) ? ring_mean(0, STEP_WINDOW) : duty_ring[0];
    event_wait   = STEP_WINDOW + 1;
    quiet_hold   = 3 * STEP_WINDOW;
  endfunction

endmodule
