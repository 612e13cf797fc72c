// =============================================================================
// mrm_comp_fast.sv : fast-path state machine of the voltage loop
// =============================================================================

module mrm_comp_fast
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_clear,
    input  logic          i_eval,
    input  err_t          i_e,
    input  verr_t         i_err_raw,
    input  logic          i_slope_en,
    input  u16_t          i_entry,
    input  s16_t          i_exit,
    input  u16_t          i_slope,
    input  u16_t          i_max_on,
    input  u16_t          i_holdoff,
    input  settle_band_t  i_settle_band,
    input  settle_count_t i_settle_count,
    output logic          o_active,
    output logic          o_next_active
);

  localparam int COMPARE_W = E_W + 2;
  localparam int THRESHOLD_W = $bits(u16_t);
  localparam int RAW_DIFF_W = VERR_W + 1;
  localparam int SLOPE_W = RAW_DIFF_W + VERRF_FRAC;

  typedef enum logic [1:0] {
    FP_IDLE    = 2'd0,
    FP_ACTIVE  = 2'd1,
    FP_HOLDOFF = 2'd2
  } fp_state_e;

  fp_state_e                     state_r;
  fp_state_e                     state_nxt;
  u16_t                          count_r;
  u16_t                          count_nxt;
  settle_count_t                 settle_r;
  settle_count_t                 settle_nxt;
  verr_t                         raw_prev_r;

  // ---------------------------------------------------------------------------
  // Level and exit tests
  // ---------------------------------------------------------------------------
  logic signed   [COMPARE_W-1:0] e_wide;
  logic                          entry_hit;
  logic                          exit_hit;
  logic                          count_last;

  assign e_wide = COMPARE_W'(i_e);
  assign entry_hit = e_wide > $signed({{(COMPARE_W - THRESHOLD_W) {1'b0}}, i_entry});
  assign exit_hit = e_wide < COMPARE_W'(i_exit);
  assign count_last = (count_r <= 16'd1);

  // ---------------------------------------------------------------------------
  // Slope test and settle count
  // ---------------------------------------------------------------------------
  logic signed [RAW_DIFF_W-1:0] raw_fall;
  logic signed [   SLOPE_W-1:0] slope;
  logic                         slope_hit;
  logic signed [ COMPARE_W-1:0] band;
  logic                         in_band;
  logic                         armed;
  logic                         trip;

  // A falling output gives a positive slope, as e is positive when Vout is low
  assign raw_fall = RAW_DIFF_W'(raw_prev_r) - RAW_DIFF_W'(i_err_raw);
  assign slope = SLOPE_W'(raw_fall) <<< VERRF_FRAC;
  assign slope_hit = COMPARE_W'(slope) > $signed({{(COMPARE_W - THRESHOLD_W) {1'b0}}, i_slope});

  assign band = $signed({{(COMPARE_W - SETTLE_BAND_W) {1'b0}}, i_settle_band});
  assign in_band = (e_wide <= band) && (e_wide >= -band);
  assign settle_nxt = !in_band ? '0 : (settle_r == '1) ? settle_r : settle_r + 1'b1;

  // Armed by the updates before this one, so the first sample of a step can trip
  assign armed = (settle_r >= i_settle_count);
  assign trip = entry_hit || (i_slope_en && armed && slope_hit);

  // ---------------------------------------------------------------------------
  // State, counted in updates
  // ---------------------------------------------------------------------------
  always_comb begin
    state_nxt = state_r;
    count_nxt = count_r;
    case (state_r)
      FP_IDLE: begin
        if (trip) begin
          state_nxt = FP_ACTIVE;
          count_nxt = (i_max_on == '0) ? 16'd1 : i_max_on;
        end
      end
      FP_ACTIVE: begin
        count_nxt = count_r - 16'd1;
        if (exit_hit || count_last) begin
          state_nxt = (i_holdoff == '0) ? FP_IDLE : FP_HOLDOFF;
          count_nxt = i_holdoff;
        end
      end
      FP_HOLDOFF: begin
        count_nxt = count_r - 16'd1;
        if (count_last) begin
          state_nxt = FP_IDLE;
          count_nxt = '0;
        end
      end
      default: begin
        state_nxt = FP_IDLE;
        count_nxt = '0;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= FP_IDLE;
      count_r    <= '0;
      settle_r   <= '0;
      raw_prev_r <= '0;
    end else if (i_clear) begin
      state_r    <= FP_IDLE;
      count_r    <= '0;
      settle_r   <= '0;
      raw_prev_r <= '0;
    end else if (i_eval) begin
      state_r    <= state_nxt;
      count_r    <= count_nxt;
      settle_r   <= settle_nxt;
      raw_prev_r <= i_err_raw;
    end
  end

  assign o_active      = (state_r == FP_ACTIVE);
  assign o_next_active = (state_nxt == FP_ACTIVE);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // State and count
  a_state_legal :
  assert property (state_r inside {FP_IDLE, FP_ACTIVE, FP_HOLDOFF});
  a_count_live :
  assert property (state_r != FP_IDLE |-> count_r != '0);
  a_idle_when_cleared :
  assert property (i_clear |=> !o_active);
  a_moves_at_update :
  assert property (!i_eval && !i_clear |=> $stable(state_r));

  // Settle count
  a_settle_cleared :
  assert property (i_clear |=> settle_r == '0);
  a_settle_held :
  assert property (!i_eval && !i_clear |=> $stable(settle_r) && $stable(raw_prev_r));
  a_settle_out_of_band :
  assert property (i_eval && !i_clear && !in_band |=> settle_r == '0);
  a_settle_counts :
  assert property (i_eval && !i_clear && in_band && (settle_r != '1) |=> settle_r == $past(
      settle_r
  ) + 1'b1);
  a_settle_saturates :
  assert property (i_eval && !i_clear && in_band && (settle_r == '1) |=> settle_r == '1);
  a_raw_prev_tracks :
  assert property (i_eval && !i_clear |=> raw_prev_r == $past(i_err_raw));

  // Entry only on a trigger, the slope only when armed
  a_entry_needs_trigger :
  assert property (i_eval && !i_clear && (state_r == FP_IDLE) && !entry_hit &&
      !(i_slope_en && armed && slope_hit) |=> state_r == FP_IDLE);
  a_unarmed_slope_quiet :
  assert property (i_eval && !i_clear && (state_r == FP_IDLE) && !entry_hit &&
      (settle_r < i_settle_count) |=> state_r == FP_IDLE);
  a_level_always_armed :
  assert property (i_eval && !i_clear && (state_r == FP_IDLE) && entry_hit |=>
      state_r == FP_ACTIVE);
`endif

endmodule
