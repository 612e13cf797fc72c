// =============================================================================
// mrm_bench_pkg.sv : check counters and random streams of both benches
// =============================================================================

package mrm_bench_pkg;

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

  function automatic void pass_n(input int unsigned count);
    pass_count += count;
  endfunction

  function automatic void note(input string what);
    $display("%0d NOTE %s", cycle_now, what);
  endfunction

  // Figures are printed in one form so that the README can quote them
  function automatic void figure(input string test, input string name, input string value);
    $display("FIGURE %s %s %s", test, name, value);
  endfunction

  // ---------------------------------------------------------------------------
  // Run control
  // ---------------------------------------------------------------------------
  // The seed of a run comes from +SEED alone, so that every run can be repeated
  function automatic bit read_seed(output int seed);
    if ($value$plusargs("SEED=%d", seed)) return 1;
    check(0, "no +SEED given, the run has no seed to repeat");
    return 0;
  endfunction

  // Summary line read by the test runners, and the exit status
  function automatic void end_run(input string test_name);
    $display("%0d passed, %0d failed", pass_count, fail_count);
    if (fail_count != 0 || pass_count == 0) $fatal(1, "test %s failed", test_name);
    $finish;
  endfunction

  // ---------------------------------------------------------------------------
  // Random streams
  // ---------------------------------------------------------------------------
  // Private xorshift generators keep runs identical across simulators. Streams
  // of their own keep the bus timing, the stimulus and the plant apart, so that
  // a change in one does not shift the draws of the others.
  typedef enum int {
    STREAM_STIM = 0,
    STREAM_BUS  = 1,
    STREAM_AUX  = 2
  } stream_e;

  localparam int NSTREAM = 3;

  int unsigned rng_state[NSTREAM] = '{32'h1234_5678, 32'h2345_6789, 32'h3456_789A};

  function automatic void seed_stream(input stream_e stream, input int unsigned state);
    rng_state[stream] = (state == 0) ? 32'h1234_5678 + stream : state;
    repeat (4) void'(random32(stream));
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

  function automatic real random_real(input real low, input real high);
    return low + (high - low) * (real'(random32()) / 4294967296.0);
  endfunction

endpackage
