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

  localparam int HALF_W = TIME_W / 2;

  typedef logic [HALF_W-1:0] half_t;

  localparam half_t HALF_MAX = '1;
  localparam half_t HALF_PRE_MAX = HALF_MAX - half_t'(1);

  half_t low_r;
  half_t high_r;
  logic  low_max_r;

  // ---------------------------------------------------------------------------
  // Counter halves
  // ---------------------------------------------------------------------------
  // The carry into the high half is decided one cycle early, from a flag that
  // marks a low half of all ones, so that neither half sees a 48-bit chain.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_r     <= '0;
      high_r    <= '0;
      low_max_r <= 1'b0;
    end else if (i_load) begin
      low_r     <= i_load_value[HALF_W-1:0];
      high_r    <= i_load_value[TIME_W-1:HALF_W];
      low_max_r <= (i_load_value[HALF_W-1:0] == HALF_MAX);
    end else begin
      low_r     <= low_r + half_t'(1);
      high_r    <= high_r + half_t'(low_max_r);
      low_max_r <= (low_r == HALF_PRE_MAX);
    end
  end

  assign o_time = {high_r, low_r};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_carry_flag :
  assert property (low_max_r == (low_r == HALF_MAX));
  a_counts :
  assert property (i_rst_n && !i_load |=> o_time == $past(o_time) + time_t'(1));
  a_loads :
  assert property (i_load |=> o_time == $past(i_load_value));
`endif

endmodule
