// =============================================================================
// mrm_timebase.sv : free-running 48-bit time base
// =============================================================================

module mrm_timebase
  import mrm_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_load,
    input  time_t i_load_value,
    output time_t o_time
);

endmodule
