// =============================================================================
// sim_div_srt4.sv : divider properties under random stimulus
// =============================================================================

module sim_div_srt4;

  localparam int CYCLES = 200_000;
  localparam int NPROP = 3;
  localparam int NSIZE = 4;
  localparam string PROP_NAME[NPROP] = '{"a_done_latency", "a_busy_window", "a_result"};
  localparam string SIZE_NAME[NSIZE] = '{"6/6/6", "8/4/5", "7/3/4", "40/16/24"};

  logic        clk;
  logic        rst_n;
  logic        start;
  logic [63:0] dividend;
  logic [63:0] divisor;

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // Sizes of the proof and of the block
  // ---------------------------------------------------------------------------
  fv_div_srt4 #(
      .DVD_W(6),
      .DVS_W(6),
      .Q_W  (6)
  ) u_w6 (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_start   (start),
      .i_dividend(dividend[5:0]),
      .i_divisor (divisor[5:0])
  );

  fv_div_srt4 #(
      .DVD_W(8),
      .DVS_W(4),
      .Q_W  (5)
  ) u_w8_q5 (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_start   (start),
      .i_dividend(dividend[7:0]),
      .i_divisor (divisor[3:0])
  );

  fv_div_srt4 #(
      .DVD_W(7),
      .DVS_W(3),
      .Q_W  (4)
  ) u_w7_d3 (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_start   (start),
      .i_dividend(dividend[6:0]),
      .i_divisor (divisor[2:0])
  );

  fv_div_srt4 #(
      .DVD_W(40),
      .DVS_W(16),
      .Q_W  (24)
  ) u_block (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_start   (start),
      .i_dividend(dividend[39:0]),
      .i_divisor (divisor[15:0])
  );

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Divisors are shortened at random so that every normalization and the
  // overflow boundary are reached at the block size too.
  function automatic logic [63:0] operand();
    logic [63:0] value;
    value = {$urandom, $urandom};
    return value >> ($urandom % 64);
  endfunction

  initial begin
    rst_n    = 1'b0;
    start    = 1'b0;
    dividend = '0;
    divisor  = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      start    = ($urandom % 3) != 0;
      dividend = operand();
      divisor  = operand();
      rst_n    = ($urandom % 1000) != 0;
      @(negedge clk);
    end
    rst_n = 1'b1;
    start = 1'b0;
    repeat (40) @(negedge clk);
    report();
  end

  // ---------------------------------------------------------------------------
  // Summary
  // ---------------------------------------------------------------------------
  task automatic report();
    int unsigned fails  [NSIZE][NPROP];
    int unsigned hits   [NSIZE][NPROP];
    int          passed;
    int          failed;

    for (int k = 0; k < NPROP; k++) begin
      fails[0][k] = u_w6.fails[k];
      hits[0][k]  = u_w6.hits[k];
      fails[1][k] = u_w8_q5.fails[k];
      hits[1][k]  = u_w8_q5.hits[k];
      fails[2][k] = u_w7_d3.fails[k];
      hits[2][k]  = u_w7_d3.hits[k];
      fails[3][k] = u_block.fails[k];
      hits[3][k]  = u_block.hits[k];
    end

    passed = 0;
    failed = 0;
    for (int s = 0; s < NSIZE; s++) begin
      for (int k = 0; k < NPROP; k++) begin
        if (fails[s][k] == 0 && hits[s][k] != 0) begin
          passed++;
          $display("PASS %s %s %0d attempts", SIZE_NAME[s], PROP_NAME[k], hits[s][k]);
        end else begin
          failed++;
          $display("FAIL %s %s %0d attempts, %0d failures", SIZE_NAME[s], PROP_NAME[k], hits[s][k],
                   fails[s][k]);
        end
      end
    end

    if (failed != 0) begin
      $fatal(1, "%0d passed, %0d failed", passed, failed);
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish(0);
  endtask

endmodule
