// =============================================================================
// mrm_tb_pkg.sv : regulator testbench checks and random source
// =============================================================================

package mrm_tb_pkg;

  import mrm_bench_pkg::*;

  // Checks
  export mrm_bench_pkg::pass_count;
  export mrm_bench_pkg::fail_count;
  export mrm_bench_pkg::fail_print_limit;
  export mrm_bench_pkg::cycle_now;
  export mrm_bench_pkg::check;
  export mrm_bench_pkg::pass_n;
  export mrm_bench_pkg::note;

  // Random source
  export mrm_bench_pkg::random32;
  export mrm_bench_pkg::random_below;
  export mrm_bench_pkg::random_real;

  // The regulator bench draws everything from one stream
  function automatic void seed_random(input int unsigned seed);
    seed_stream(STREAM_STIM, seed ^ 32'h9E37_79B9);
  endfunction

endpackage
