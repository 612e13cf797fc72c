// =============================================================================
// tb_phase_est.sv : unit testbench of the load estimate
// =============================================================================

`timescale 1ns / 1ps

module tb_phase_est;
  import mrm_pkg::*;

  localparam int ITOT_MAX = (1 << (ITOT_W - 1)) - 1;
  localparam int ITOT_MIN = -(1 << (ITOT_W - 1));

  logic         clk;
  logic         rst_n;
  logic   [4:0] est_k;
  logic         itot_valid;
  itot_t        itot;
  logic         est_valid;
  itot_t        est;

  int           passed;
  int           failed;
  longint       model_acc;
  int           strobes;
  int           updates;

  mrm_phase_est dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_est_k     (est_k),
      .i_itot_valid(itot_valid),
      .i_itot      (itot),
      .o_est_valid (est_valid),
      .o_est       (est)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  always @(posedge clk) begin
    if (est_valid) strobes++;
  end

  // ---------------------------------------------------------------------------
  // Reference, written from the formula in 64-bit arithmetic
  // ---------------------------------------------------------------------------
  function automatic longint model_step(longint acc, longint sample, int k);
    if (sample > (acc >>> 16)) begin
      return sample <<< 16;
    end
    return acc + (((sample <<< 16) - acc) >>> k);
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endtask

  // One update: strobe, wait for the result and compare
  task automatic update(input int sample, input int k);
    int     waited;
    longint expect_est;
    est_k      <= 5'(k);
    itot       <= itot_t'(sample);
    itot_valid <= 1'b1;
    @(posedge clk);
    itot_valid <= 1'b0;
    updates++;
    model_acc  = model_step(model_acc, longint'(sample), k);
    expect_est = model_acc >>> 16;
    waited     = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!est_valid && waited < 8);
    check(est_valid && waited == 2, $sformatf("estimate strobe missing or late (%0d)", waited));
    check(longint'(est) == expect_est, $sformatf(
          "k=%0d itot=%0d est=%0d expected %0d", k, sample, est, expect_est));
    // Keep the strobe spacing that one master period gives
    repeat ($urandom_range(0, 3)) @(posedge clk);
  endtask

  task automatic reset_dut();
    rst_n      <= 1'b0;
    itot_valid <= 1'b0;
    itot       <= '0;
    est_k      <= 5'd10;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    model_acc = 0;
    check(est == '0, "estimate not zero after reset");
  endtask

  function automatic int random_sample();
    return int'($urandom_range(0, (1 << ITOT_W) - 1)) + ITOT_MIN;
  endfunction

  initial begin
    int seed;
    passed  = 0;
    failed  = 0;
    strobes = 0;
    updates = 0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    reset_dut();

    // Peak follow and decay at every k
    for (int k = EST_K_MIN; k <= EST_K_MAX; k++) begin
      update(20000, k);
      for (int n = 0; n < 40; n++) update(1000, k);
      update(30000, k);
      for (int n = 0; n < 40; n++) update(-5000, k);
    end

    // Full-scale swings at both ends of the range
    for (int k = EST_K_MIN; k <= EST_K_MAX; k += EST_K_MAX - EST_K_MIN) begin
      update(ITOT_MAX, k);
      for (int n = 0; n < 64; n++) update(ITOT_MIN, k);
      update(ITOT_MAX, k);
      update(ITOT_MAX, k);
      update(ITOT_MIN, k);
    end

    // Slow k = 16 decay, including the last LSBs of the floor
    update(7, EST_K_MAX);
    for (int n = 0; n < 600; n++) update(6, EST_K_MAX);
    update(ITOT_MAX, EST_K_MAX);
    for (int n = 0; n < 300; n++) update(ITOT_MAX - 1, EST_K_MAX);

    // Short decay to an equal sample converges on it
    update(100, EST_K_MIN);
    for (int n = 0; n < 3000; n++) update(99, EST_K_MIN);
    check(est == itot_t'(99), "decay did not settle on the sample");

    // Random samples and k
    for (int n = 0; n < 4000; n++) begin
      int sample;
      if ($urandom_range(0, 3) == 0) sample = random_sample();
      else sample = int'(est) + int'($urandom_range(0, 400)) - 300;
      if (sample > ITOT_MAX) sample = ITOT_MAX;
      if (sample < ITOT_MIN) sample = ITOT_MIN;
      update(sample, int'($urandom_range(EST_K_MIN, EST_K_MAX)));
    end

    // Reset clears the accumulator
    reset_dut();
    update(-10, EST_K_MIN);

    @(negedge clk);
    check(strobes == updates, $sformatf("%0d strobes for %0d updates", strobes, updates));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_phase_est failed");
    $finish;
  end

endmodule
