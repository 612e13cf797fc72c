// =============================================================================
// tb_sense_volt.sv : unit testbench of the error filter and Vin filter
// =============================================================================

`timescale 1ns / 1ps

module tb_sense_volt;
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
  import mrm_dpi_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int SHIFT_MAX = 15;
  localparam int SEGMENTS = 64;
  localparam int PRINT_LIMIT = 30;

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  logic   clk;
  logic   rst_n;
  cfg_t   cfg;
  logic   verr_valid;
  verr_t  verr_data;
  logic   vin_valid;
  vin_t   vin_data;
  logic   err_valid;
  verr_t  err_raw;
  verrf_t err_filt;
  logic   vinf_valid;
  vinf_t  vinf;

  mrm_sense_volt dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_cfg       (cfg),
      .i_verr_valid(verr_valid),
      .i_verr_data (verr_data),
      .i_vin_valid (vin_valid),
      .i_vin_data  (vin_data),
      .o_err_valid (err_valid),
      .o_err_raw   (err_raw),
      .o_err_filt  (err_filt),
      .o_vinf_valid(vinf_valid),
      .o_vinf      (vinf)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------
  int     passed;
  int     failed;
  longint cycle;

  // Model state and the outputs expected in the next cycle
  int     err_acc;
  int     vin_acc;
  bit     vin_first;
  bit     expect_err_valid;
  int     expect_err_raw;
  int     expect_err_filt;
  bit     expect_vinf_valid;
  int     expect_vinf;
  string  err_case;
  string  vin_case;

  // Traffic
  int     err_gap_max;
  int     vin_gap_max;
  int     err_gap;
  int     vin_gap;
  int     err_hold;
  int     vin_hold;
  int     shift_rate;
  int     next_err_shift;
  int     next_vin_shift;
  bit     reset_request;
  bit     steady;

  // Counters
  int     err_samples;
  int     vin_samples;
  int     first_loads;
  int     resets;
  int     back_to_back;
  int     together;
  int     err_shift_seen    [SHIFT_MAX+1];
  int     vin_shift_seen    [SHIFT_MAX+1];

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

  function automatic int pick(int lo, int hi);
    return int'($urandom_range(hi - lo, 0)) + lo;
  endfunction

  function automatic int error_sample();
    if (steady) return err_hold;
    case (pick(
        0, 7
    ))
      0:       return -512;
      1:       return 511;
      2:       return err_hold;
      3:       return err_hold;
      default: return pick(-512, 511);
    endcase
  endfunction

  function automatic int vin_sample();
    if (steady) return vin_hold;
    case (pick(
        0, 7
    ))
      0:       return 0;
      1:       return 4095;
      2:       return vin_hold;
      3:       return vin_hold;
      default: return pick(0, 4095);
    endcase
  endfunction

  function automatic int spacing(int gap_max);
    return pick(0, 3) == 0 ? 0 : pick(0, gap_max);
  endfunction

  // ---------------------------------------------------------------------------
  // Per cycle: compare the outputs of the strobes of the previous cycle
  // ---------------------------------------------------------------------------
  task automatic observe();
    check(err_valid === expect_err_valid, $sformatf(
          "o_err_valid %b, expected %b", err_valid, expect_err_valid));
    if (expect_err_valid && err_valid === 1'b1) begin
      check(err_raw === verr_t'(expect_err_raw), $sformatf(
            "o_err_raw expected %0d seen %0d (%s)", expect_err_raw, $signed(err_raw), err_case));
      check(err_filt === verrf_t'(expect_err_filt), $sformatf(
            "o_err_filt expected %0d seen %0d (%s)", expect_err_filt, $signed(err_filt), err_case));
    end

    check(vinf_valid === expect_vinf_valid, $sformatf(
          "o_vinf_valid %b, expected %b", vinf_valid, expect_vinf_valid));
    check(vinf === vinf_t'(expect_vinf), $sformatf(
          "o_vinf expected %0d seen %0d (%s)", expect_vinf, vinf, vin_case));
  endtask

  // ---------------------------------------------------------------------------
  // Per cycle: drive the strobes and run the model on them
  // ---------------------------------------------------------------------------
  task automatic drive();
    int err_shift;
    int vin_shift;
    rst_n = !reset_request;

    // Shift changes may land in any cycle, strobes included
    if (shift_rate > 0 && pick(1, shift_rate) == 1) begin
      next_err_shift = pick(0, SHIFT_MAX);
      next_vin_shift = pick(0, SHIFT_MAX);
    end
    cfg.err_shift = 4'(next_err_shift);
    cfg.vin_shift = 4'(next_vin_shift);
    err_shift = int'(cfg.err_shift);
    vin_shift = int'(cfg.vin_shift);

    // Error strobes
    if (err_gap > 0) begin
      err_gap--;
      verr_valid = 1'b0;
    end else begin
      if (verr_valid) back_to_back++;
      err_hold   = error_sample();
      verr_valid = 1'b1;
      verr_data  = verr_t'(err_hold);
      err_gap    = spacing(err_gap_max);
    end

    // Vin strobes
    if (vin_gap > 0) begin
      vin_gap--;
      vin_valid = 1'b0;
    end else begin
      if (vin_valid) back_to_back++;
      vin_hold  = vin_sample();
      vin_valid = 1'b1;
      vin_data  = vin_t'(vin_hold);
      vin_gap   = spacing(vin_gap_max);
    end
    if (verr_valid && vin_valid) together++;

    // Strobes in reset are ignored and the filters restart
    if (!rst_n) begin
      err_acc           = 0;
      vin_acc           = 0;
      vin_first         = 1'b1;
      expect_err_valid  = 1'b0;
      expect_vinf_valid = 1'b0;
      expect_vinf       = 0;
      return;
    end

    expect_err_valid = verr_valid;
    if (verr_valid) begin
      err_case        = $sformatf("verr=%0d k=%0d acc before %0d", err_hold, err_shift, err_acc);
      err_acc         = mrm_ref_err_acc(err_acc, err_hold, err_shift);
      expect_err_raw  = err_hold;
      expect_err_filt = err_acc;
      err_samples++;
      err_shift_seen[err_shift]++;
    end

    expect_vinf_valid = vin_valid;
    if (vin_valid) begin
      vin_case = $sformatf("vin=%0d k=%0d first=%0d acc before %0d", vin_hold, vin_shift, vin_first,
                           vin_acc);
      vin_acc = mrm_ref_vin_acc(vin_acc, vin_hold, vin_shift, int'(vin_first));
      if (vin_first) first_loads++;
      vin_first   = 1'b0;
      expect_vinf = vin_acc >> 8;
      vin_samples++;
      vin_shift_seen[vin_shift]++;
    end
  endtask

  task automatic tick();
    @(negedge clk);
    cycle++;
    observe();
    drive();
  endtask

  task automatic ticks(input int n);
    repeat (n) tick();
  endtask

  // Reset at a random point of the traffic, strobes keep coming
  task automatic reset_pulse(input int length);
    reset_request = 1'b1;
    ticks(length);
    reset_request = 1'b0;
    resets++;
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    rst_n             = 1'b0;
    reset_request     = 1'b1;
    passed            = 0;
    failed            = 0;
    cycle             = 0;
    cfg               = '0;
    verr_valid        = 1'b0;
    verr_data         = '0;
    vin_valid         = 1'b0;
    vin_data          = '0;
    err_acc           = 0;
    vin_acc           = 0;
    vin_first         = 1'b1;
    expect_err_valid  = 1'b0;
    expect_err_raw    = 0;
    expect_err_filt   = 0;
    expect_vinf_valid = 1'b0;
    expect_vinf       = 0;
    err_gap           = 4;
    vin_gap           = 9;
    err_gap_max       = 40;
    vin_gap_max       = 40;
    err_hold          = 0;
    vin_hold          = 2400;
    shift_rate        = 0;
    next_err_shift    = 0;
    next_vin_shift    = 0;
    steady            = 1'b0;
    err_samples       = 0;
    vin_samples       = 0;
    first_loads       = 0;
    resets            = 0;
    back_to_back      = 0;
    together          = 0;
    for (int k = 0; k <= SHIFT_MAX; k++) begin
      err_shift_seen[k] = 0;
      vin_shift_seen[k] = 0;
    end

    // Reset with strobes present
    reset_pulse(6);

    // Every pair of shifts, held for a run of samples
    for (int k = 0; k <= SHIFT_MAX; k++) begin
      next_err_shift = k;
      next_vin_shift = SHIFT_MAX - k;
      ticks(3000);
    end

    // Random spacing, shifts changing at any cycle, resets in mid-traffic
    for (int n = 0; n < SEGMENTS; n++) begin
      err_gap_max = pick(0, 3) == 0 ? 2 : pick(1, 200);
      vin_gap_max = pick(0, 3) == 0 ? 2 : pick(1, 200);
      shift_rate = pick(0, 2) == 0 ? 0 : pick(1, 400);
      next_err_shift = pick(0, SHIFT_MAX);
      next_vin_shift = pick(0, SHIFT_MAX);
      ticks(pick(500, 6000));
      if (pick(0, 2) == 0) reset_pulse(pick(1, 6));
    end

    // Largest shifts with full-scale steps
    steady         = 1'b1;
    shift_rate     = 0;
    next_err_shift = SHIFT_MAX;
    next_vin_shift = SHIFT_MAX;
    err_gap_max    = 3;
    vin_gap_max    = 3;
    err_hold       = 511;
    vin_hold       = 4095;
    ticks(20000);
    err_hold = -512;
    vin_hold = 0;
    ticks(20000);
    reset_pulse(1);
    ticks(200);
    @(negedge clk);

    // Coverage of the cases above
    $display("error samples %0d, Vin samples %0d, first loads %0d, resets %0d", err_samples,
             vin_samples, first_loads, resets);
    $display("back-to-back strobes %0d, error and Vin together %0d", back_to_back, together);
    for (int k = 0; k <= SHIFT_MAX; k++)
    check(err_shift_seen[k] > 0 && vin_shift_seen[k] > 0, $sformatf(
          "coverage: shift %0d not used", k));
    check(first_loads == resets && resets > 10, "coverage: first Vin loads after reset");
    check(back_to_back > 0 && together > 0, "coverage: strobe spacing");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_sense_volt failed");
    $finish;
  end

endmodule
