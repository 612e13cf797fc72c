// =============================================================================
// mrm_tb_pkg.sv : testbench check counters and random source
// =============================================================================

package mrm_tb_pkg;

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

  // ---------------------------------------------------------------------------
  // Random source
  // ---------------------------------------------------------------------------
  // A private xorshift generator keeps runs identical across simulators.
  int unsigned rng_state = 32'h1234_5678;

  function automatic void seed_random(input int unsigned seed);
    rng_state = seed ^ 32'h9E37_79B9;
    if (rng_state == 0) rng_state = 32'h1234_5678;
    repeat (4) void'(random32());
  endfunction

  function automatic int unsigned random32();
    int unsigned x;
    x = rng_state;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    rng_state = x;
    return x;
  endfunction

  function automatic int unsigned random_below(input int unsigned limit);
    if (limit == 0) return 0;
    return random32() % limit;
  endfunction

  function automatic real random_real(input real low, input real high);
    return low + (high - low) * (real'(random32()) / 4294967296.0);
  endfunction

endpackage
