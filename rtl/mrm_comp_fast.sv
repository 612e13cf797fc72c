// =============================================================================
// mrm_comp_fast.sv : fast-path state machine of the voltage loop
// =============================================================================

module mrm_comp_fast
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_clear,
    input  logic i_eval,
    input  err_t i_e,
    input  err_t i_e_prev,
    input  logic i_slope_en,
    input  u16_t i_entry,
    input  s16_t i_exit,
    input  u16_t i_slope,
    input  u16_t i_max_on,
    input  u16_t i_holdoff,
    output logic o_active,
    output logic o_next_active
);

  localparam int COMPARE_W = E_W + 2;
  localparam int THRESHOLD_W = $bits(u16_t);

  typedef enum logic [1:0] {
    FP_IDLE    = 2'd0,
    FP_ACTIVE  = 2'd1,
    FP_HOLDOFF = 2'd2
  } fp_state_e;

  fp_state_e                   state_r;
  fp_state_e                   state_nxt;
  u16_t                        count_r;
  u16_t                        count_nxt;

  // ---------------------------------------------------------------------------
  // Entry and exit tests
  // ---------------------------------------------------------------------------
  logic signed [COMPARE_W-1:0] e_wide;
  logic signed [COMPARE_W-1:0] slope;
  logic                        entry_hit;
  logic                        exit_hit;
  logic                        trip;
  logic                        count_last;

  assign e_wide = COMPARE_W'(i_e);
  assign slope = e_wide - COMPARE_W'(i_e_prev);
  assign entry_hit = e_wide > $signed({{(COMPARE_W - THRESHOLD_W) {1'b0}}, i_entry});
  assign exit_hit = e_wide < COMPARE_W'(i_exit);
  assign trip = entry_hit || (i_slope_en && (slope > $signed(
      {{(COMPARE_W - THRESHOLD_W) {1'b0}}, i_slope}
  )));
  assign count_last = (count_r <= 16'd1);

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
      state_r <= FP_IDLE;
      count_r <= '0;
    end else if (i_clear) begin
      state_r <= FP_IDLE;
      count_r <= '0;
    end else if (i_eval) begin
      state_r <= state_nxt;
      count_r <= count_nxt;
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
`endif

endmodule
