// =============================================================================
// mrm_dpc_tb_pkg.sv : DPC testbench checks and random source
// =============================================================================

package mrm_dpc_tb_pkg;

  // ---------------------------------------------------------------------------
  // Check counters
  // ---------------------------------------------------------------------------
  int unsigned pass_count = 0;
  int unsigned fail_count = 0;
  int unsigned fail_print_limit = 40;
  longint cycle_now = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      pass_count++;
    end else begin
      fail_count++;
      if (fail_count <= fail_print_limit) $display("%0d FAIL %s", cycle_now, what);
    end
  endfunction

  function automatic void note(input string what);
    $display("%0d NOTE %s", cycle_now, what);
  endfunction

  // Figures are printed in one form so that the README can quote them
  function automatic void figure(input string test, input string name, input string value);
    $display("FIGURE %s %s %s", test, name, value);
  endfunction

  // ---------------------------------------------------------------------------
  // Random source
  // ---------------------------------------------------------------------------
  // Streams of their own keep the bus timing, the stimulus and the plant
  // apart, so that a change in one does not shift the draws of the others.
  typedef enum int {
    STREAM_STIM = 0,
    STREAM_BUS  = 1,
    STREAM_AUX  = 2
  } stream_e;

  localparam int NSTREAM = 3;

  int unsigned rng_state[NSTREAM] = '{32'h1234_5678, 32'h2345_6789, 32'h3456_789A};

  function automatic void seed_random(input int unsigned seed);
    for (int s = 0; s < NSTREAM; s++) begin
      rng_state[s] = (seed * 32'h9E37_79B9) ^ (32'h85EB_CA6B * (s + 1));
      if (rng_state[s] == 0) rng_state[s] = 32'h1234_5678 + s;
      repeat (4) void'(random32(stream_e'(s)));
    end
  endfunction

  function automatic int unsigned random32(input stream_e stream = STREAM_STIM);
    int unsigned x;
    x = rng_state[stream];
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    rng_state[stream] = x;
    return x;
  endfunction

  function automatic int unsigned random_below(input int unsigned limit,
                                               input stream_e stream = STREAM_STIM);
    if (limit == 0) return 0;
    return random32(stream) % limit;
  endfunction

  function automatic int random_range(input int low, input int high,
                                      input stream_e stream = STREAM_STIM);
    return low + int'(random_below($unsigned(high - low + 1), stream));
  endfunction

endpackage
