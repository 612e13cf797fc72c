// =============================================================================
// mrm_dpc_tb_pkg.sv : DPC testbench checks and random streams
// =============================================================================

package mrm_dpc_tb_pkg;

  import mrm_bench_pkg::*;

  // Checks
  export mrm_bench_pkg::pass_count;
  export mrm_bench_pkg::fail_count;
  export mrm_bench_pkg::fail_print_limit;
  export mrm_bench_pkg::cycle_now;
  export mrm_bench_pkg::check;
  export mrm_bench_pkg::note;
  export mrm_bench_pkg::figure;

  // Random streams
  export mrm_bench_pkg::stream_e;
  export mrm_bench_pkg::STREAM_STIM;
  export mrm_bench_pkg::STREAM_BUS;
  export mrm_bench_pkg::STREAM_AUX;
  export mrm_bench_pkg::NSTREAM;
  export mrm_bench_pkg::random32;
  export mrm_bench_pkg::random_below;
  export mrm_bench_pkg::random_range;

  function automatic void seed_random(input int unsigned seed);
    for (int s = 0; s < NSTREAM; s++) begin
      seed_stream(stream_e'(s), (seed * 32'h9E37_79B9) ^ (32'h85EB_CA6B * (s + 1)));
    end
  endfunction

endpackage
