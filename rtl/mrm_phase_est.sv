// =============================================================================
// mrm_phase_est.sv : peak-following decaying load estimate
// =============================================================================

module mrm_phase_est
  import mrm_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic  [4:0] i_est_k,
    input  logic        i_itot_valid,
    input  itot_t       i_itot,
    output logic        o_est_valid,
    output itot_t       o_est
);

  localparam int DIFF_W = EST_ACC_W + 1;

  typedef logic signed [EST_ACC_W-1:0] acc_t;
  typedef logic signed [DIFF_W-1:0] diff_t;

  acc_t        acc_r;
  diff_t       diff_r;
  itot_t       itot_r;
  logic        rise_r;
  logic  [4:0] shift_r;
  logic        step_r;
  logic        valid_r;

  logic  [4:0] shift;
  acc_t        itot_wide;
  acc_t        acc_nxt;

  // ---------------------------------------------------------------------------
  // Stage 1: difference and peak test
  // ---------------------------------------------------------------------------
  always_comb begin
    if (i_est_k < 5'(EST_K_MIN)) begin
      shift = 5'(EST_K_MIN);
    end else if (i_est_k > 5'(EST_K_MAX)) begin
      shift = 5'(EST_K_MAX);
    end else begin
      shift = i_est_k;
    end
  end

  assign itot_wide = {i_itot, {EST_FRAC{1'b0}}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      diff_r  <= '0;
      itot_r  <= '0;
      rise_r  <= 1'b0;
      shift_r <= 5'(EST_K_MIN);
      step_r  <= 1'b0;
    end else begin
      step_r <= i_itot_valid;
      if (i_itot_valid) begin
        diff_r  <= diff_t'(itot_wide) - diff_t'(acc_r);
        itot_r  <= i_itot;
        rise_r  <= i_itot > $signed(acc_r[EST_ACC_W-1:EST_FRAC]);
        shift_r <= shift;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: follow or decay
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rise_r) begin
      acc_nxt = {itot_r, {EST_FRAC{1'b0}}};
    end else begin
      acc_nxt = acc_r + acc_t'(diff_r >>> shift_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r   <= '0;
      valid_r <= 1'b0;
    end else begin
      valid_r <= step_r;
      if (step_r) begin
        acc_r <= acc_nxt;
      end
    end
  end

  assign o_est_valid = valid_r;
  assign o_est       = acc_r[EST_ACC_W-1:EST_FRAC];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      shift_r >= 5'(EST_K_MIN) && shift_r <= 5'(EST_K_MAX));
  a_not_below_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r |-> $signed(
      o_est
  ) >= $signed(
      itot_r
  ));
  a_update_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_itot_valid |=> !i_itot_valid);
`endif

endmodule
