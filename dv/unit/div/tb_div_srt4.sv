// =============================================================================
// tb_div_srt4.sv : self-checking unit testbench of the SRT divider
// =============================================================================

module tb_div_srt4;

  // ---------------------------------------------------------------------------
  // Parameter sets
  // ---------------------------------------------------------------------------
  // A zero count runs every operand pair. Any other count runs the edge
  // pairs, then random pairs up to that count.
  localparam int NCFG = 6;
  localparam int CFG_DVD[NCFG] = '{10, 10, 9, 12, 40, 33};
  localparam int CFG_DVS[NCFG] = '{10, 6, 3, 4, 16, 17};
  localparam int CFG_Q[NCFG] = '{10, 6, 5, 13, 24, 17};
  localparam int CFG_COUNT[NCFG] = '{0, 0, 0, 0, 200_000, 20_000};

  localparam longint unsigned SEED = 64'h4D52_4D31_0000_0D1F;
  localparam int SHOW_MAX = 10;

  logic clk;

  initial clk = 1'b0;
  always #1 clk = !clk;

  int passed = 0;
  int failed = 0;
  int finished = 0;

  for (genvar c = 0; c < NCFG; c++) begin : g_cfg
    localparam int DVD_W = CFG_DVD[c];
    localparam int DVS_W = CFG_DVS[c];
    localparam int Q_W = CFG_Q[c];
    localparam int COUNT = CFG_COUNT[c];
    // Start to done, one cycle per digit pair and four more
    localparam int LATENCY = (Q_W + 3) / 2 + 4;

    localparam longint unsigned DVD_MASK = (64'd1 << DVD_W) - 1;
    localparam longint unsigned DVS_MASK = (64'd1 << DVS_W) - 1;
    localparam longint unsigned Q_MAX = (64'd1 << Q_W) - 1;

    logic                        rst_n;
    logic                        start;
    logic            [DVD_W-1:0] dividend;
    logic            [DVS_W-1:0] divisor;
    logic                        busy;
    logic                        done;
    logic            [  Q_W-1:0] quot;
    logic            [DVS_W-1:0] rem;
    logic            [  Q_W-1:0] quot_rnd;
    logic                        div_zero;
    logic                        overflow;

    longint unsigned             rng;
    int                          cfg_pass;
    int                          cfg_fail;

    // splitmix64, so that both simulators see the same operands
    function automatic longint unsigned next_rand();
      longint unsigned z;
      rng = rng + 64'h9E37_79B9_7F4A_7C15;
      z   = rng;
      z   = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z   = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      return z ^ (z >> 31);
    endfunction

    mrm_div_srt4 #(
        .DVD_W(DVD_W),
        .DVS_W(DVS_W),
        .Q_W  (Q_W)
    ) u_dut (
        .i_clk     (clk),
        .i_rst_n   (rst_n),
        .i_start   (start),
        .i_dividend(dividend),
        .i_divisor (divisor),
        .o_busy    (busy),
        .o_done    (done),
        .o_quot    (quot),
        .o_rem     (rem),
        .o_quot_rnd(quot_rnd),
        .o_div_zero(div_zero),
        .o_overflow(overflow)
    );

    // -------------------------------------------------------------------------
    // Checking
    // -------------------------------------------------------------------------
    task automatic report(input string what, input longint unsigned a, input longint unsigned d);
      cfg_fail++;
      if (cfg_fail <= SHOW_MAX) begin
        $display("FAIL %0d/%0d/%0d %s: a=%0d d=%0d -> q=%0d r=%0d q_rnd=%0d dz=%0b ovf=%0b", DVD_W,
                 DVS_W, Q_W, what, a, d, quot, rem, quot_rnd, div_zero, overflow);
      end
    endtask

    task automatic check_result(input longint unsigned a, input longint unsigned d);
      longint unsigned q;
      longint unsigned r;
      longint unsigned q_rnd;
      logic            exp_zero;
      logic            exp_ovf;
      longint unsigned exp_q;
      longint unsigned exp_r;
      longint unsigned exp_q_rnd;

      exp_zero = (d == 0);
      q        = exp_zero ? 0 : a / d;
      r        = exp_zero ? 0 : a % d;
      q_rnd    = q + ((2 * r >= d) ? 1 : 0);
      exp_ovf  = !exp_zero && (q_rnd > Q_MAX);
      if (exp_zero || exp_ovf) begin
        exp_q     = Q_MAX;
        exp_r     = 0;
        exp_q_rnd = Q_MAX;
      end else begin
        exp_q     = q;
        exp_r     = r;
        exp_q_rnd = q_rnd;
      end

      if ((div_zero !== exp_zero) || (overflow !== exp_ovf) || (longint'(quot) !== exp_q) ||
          (longint'(rem) !== exp_r) || (longint'(quot_rnd) !== exp_q_rnd)) begin
        report($sformatf(
               "expected q=%0d r=%0d q_rnd=%0d dz=%0b ovf=%0b",
               exp_q,
               exp_r,
               exp_q_rnd,
               exp_zero,
               exp_ovf
               ), a, d);
      end else if (!div_zero && !overflow &&
                   ((longint'(quot) * d + longint'(rem) != a) || (longint'(rem) >= d))) begin
        report("identity q*d + r = a, r < d broken", a, d);
      end else begin
        cfg_pass++;
      end
    endtask

    // -------------------------------------------------------------------------
    // One division
    // -------------------------------------------------------------------------
    // Called at a falling edge with the divider idle. Starts that arrive while
    // the divider is busy carry other operands and must be ignored.
    task automatic divide(input longint unsigned a, input longint unsigned d, input int gap);
      logic timing_ok;

      timing_ok = !busy;
      start     = 1'b1;
      dividend  = DVD_W'(a);
      divisor   = DVS_W'(d);
      @(negedge clk);

      for (int k = 1; k < LATENCY; k++) begin
        timing_ok = timing_ok && busy && !done;
        start     = (next_rand() % 4) == 0;
        dividend  = DVD_W'(next_rand());
        divisor   = DVS_W'(next_rand());
        @(negedge clk);
      end

      start     = 1'b0;
      timing_ok = timing_ok && done && !busy;
      if (!timing_ok) begin
        report($sformatf("latency other than %0d cycles or o_busy wrong", LATENCY), a, d);
      end else begin
        check_result(a, d);
      end

      for (int k = 0; k < gap; k++) begin
        @(negedge clk);
        if (busy || done) begin
          report("o_busy or o_done while idle", a, d);
        end
      end
    endtask

    // -------------------------------------------------------------------------
    // Operand sets
    // -------------------------------------------------------------------------
    task automatic run_exhaustive();
      for (longint unsigned d = 0; d <= DVS_MASK; d++) begin
        for (longint unsigned a = 0; a <= DVD_MASK; a++) begin
          divide(a, d, 0);
        end
      end
    endtask

    // Quotients just inside and outside the range, round-up boundaries,
    // exact multiples and ties, on divisors of every normalization
    task automatic run_edges(output int count);
      longint unsigned divs[$];
      longint unsigned d;
      longint unsigned q;
      longint unsigned top;
      longint unsigned half_up;

      count = 0;
      divs  = '{0, 1, 2, 3, 5, 7, DVS_MASK, DVS_MASK - 1, DVS_MASK >> 1, (DVS_MASK >> 1) + 1};
      for (int s = 0; s < DVS_W; s++) begin
        divs.push_back(DVS_MASK >> s);
        divs.push_back((DVS_MASK >> s) ^ (DVS_MASK >> (s + 1)));
        divs.push_back(((DVS_MASK >> s) ^ (DVS_MASK >> (s + 1))) + 1);
      end

      for (int i = 0; i < divs.size(); i++) begin
        d = divs[i] & DVS_MASK;
        top = (d << Q_W) & DVD_MASK;
        half_up = top - (d + 1) / 2;
        for (int j = 0; j < divs.size(); j++) begin
          q = next_rand() & Q_MAX;
          divide(0, d, 0);
          divide(1, d, 0);
          divide((d - 1) & DVD_MASK, d, 0);
          divide(d, d, 0);
          divide((d + 1) & DVD_MASK, d, 0);
          divide((top - 1) & DVD_MASK, d, 0);
          divide(top, d, 0);
          divide((half_up - 1) & DVD_MASK, d, 0);
          divide(half_up & DVD_MASK, d, 0);
          divide((half_up + 1) & DVD_MASK, d, 0);
          divide(DVD_MASK, d, 0);
          divide((q * d) & DVD_MASK, d, 0);
          divide((q * d + d / 2) & DVD_MASK, d, 0);
          divide((q * d + (d - 1) / 2) & DVD_MASK, d, 0);
          divide((q * d + d - 1) & DVD_MASK, d, 0);
          count += 15;
        end
      end
    endtask

    task automatic run_random(input int total);
      int              done_count;
      longint unsigned a;
      longint unsigned d;
      longint unsigned q;
      int              kind;
      int              gap;

      run_edges(done_count);
      while (done_count < total) begin
        kind = int'(next_rand() % 8);
        d = next_rand() & DVS_MASK;
        d = d >> (next_rand() % 64'(DVS_W));
        q = next_rand() & Q_MAX;
        unique case (kind)
          0: begin
            a = next_rand() & DVD_MASK;
            d = next_rand() & DVS_MASK;
          end
          1: a = q * d + ((d == 0) ? 0 : next_rand() % d);
          2: begin
            d = d & ~64'd1;
            a = q * d + d / 2;
          end
          3: a = q * d;
          4: a = (d << Q_W) - d / 2 + (next_rand() % 7) - 3;
          5: a = next_rand() & DVS_MASK;
          6: begin
            d = (next_rand() % 3 == 0) ? 0 : ((next_rand() % 2 == 0) ? 1 : DVS_MASK);
            a = next_rand() & DVD_MASK;
          end
          default: begin
            q = Q_MAX - (next_rand() % 16);
            a = q * d + ((d == 0) ? 0 : next_rand() % d);
          end
        endcase
        gap = ((next_rand() % 16) == 0) ? int'(next_rand() % 3) + 1 : 0;
        divide(a & DVD_MASK, d, gap);
        done_count++;
      end
    endtask

    // A reset in the middle of a division must leave the divider idle
    task automatic run_reset();
      start    = 1'b1;
      dividend = '1;
      divisor  = DVS_W'(3);
      @(negedge clk);
      start = 1'b0;
      repeat (LATENCY / 2) @(negedge clk);
      rst_n = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
      for (int k = 0; k < 2 * LATENCY; k++) begin
        if (busy || done) begin
          report("division survived a reset", '1, 3);
          break;
        end
        @(negedge clk);
      end
      if (quot != '0 || rem != '0 || quot_rnd != '0 || div_zero || overflow) begin
        report("outputs not cleared by reset", '1, 3);
      end else begin
        cfg_pass++;
      end
      divide(DVD_MASK >> 1, 3, 0);
    endtask

    initial begin
      int list_seed;
      if (!$value$plusargs("SEED=%d", list_seed)) list_seed = 1;
      rng      = SEED + 64'(c) + (64'(list_seed - 1) << 32);
      cfg_pass = 0;
      cfg_fail = 0;
      rst_n    = 1'b0;
      start    = 1'b0;
      dividend = '0;
      divisor  = '0;
      repeat (4) @(negedge clk);
      rst_n = 1'b1;
      @(negedge clk);

      if (COUNT == 0) begin
        run_exhaustive();
      end else begin
        run_random(COUNT);
        run_reset();
      end

      $display("divider %0d/%0d/%0d, latency %0d: %0d passed, %0d failed", DVD_W, DVS_W, Q_W,
               LATENCY, cfg_pass, cfg_fail);
      passed += cfg_pass;
      failed += cfg_fail;
      finished++;
    end
  end

  // ---------------------------------------------------------------------------
  // Summary
  // ---------------------------------------------------------------------------
  initial begin
    wait (finished == NCFG);
    if (failed != 0 || passed == 0) begin
      $fatal(1, "%0d passed, %0d failed", passed, failed);
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish(0);
  end

endmodule
