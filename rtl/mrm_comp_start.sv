// =============================================================================
// mrm_comp_start.sv : loop state, soft-start ramp and skip
// =============================================================================

module mrm_comp_start
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_rail_run,
    input  logic                     i_phases_ready,
    input  logic                     i_ff_valid,
    input  logic                     i_ff_stale,
    input  u16_t                     i_ss_step,
    // Update sequencer
    input  logic                     i_accept,
    input  verr_t                    i_err_raw,
    input  logic                     i_busy,
    input  logic                     i_update_done,
    // Loop state now, of the next sample and of the update in flight
    output loop_state_e              o_state,
    output loop_state_e              o_mode_new,
    output loop_state_e              o_mode,
    output logic        [RAMP_W-1:0] o_ramp,
    output logic                     o_clear,
    output logic                     o_ss_skip
);

  localparam int RAMP_ONE = 1 << 16;

  loop_state_e state_r;
  loop_state_e state_nxt;

  // ---------------------------------------------------------------------------
  // Feedforward validity
  // ---------------------------------------------------------------------------
  logic        ff_seen_r;
  logic        ff_stale_d_r;

  // Soft start needs an FF accepted since FF last went stale
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ff_seen_r    <= 1'b0;
      ff_stale_d_r <= 1'b1;
    end else begin
      ff_stale_d_r <= i_ff_stale;
      if (i_ff_valid) begin
        ff_seen_r <= 1'b1;
      end
      if (i_ff_stale && !ff_stale_d_r) begin
        ff_seen_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Mode and ramp of the next update
  // ---------------------------------------------------------------------------
  loop_state_e              mode_new;
  logic                     start_ok;
  logic        [  RAMP_W:0] ramp_sum;
  logic        [RAMP_W-1:0] ramp_new;
  logic        [RAMP_W-1:0] ramp_r;

  assign start_ok = i_phases_ready && ff_seen_r && !i_ff_stale;

  always_comb begin
    case (state_r)
      LOOP_WAIT: mode_new = start_ok ? LOOP_SS : LOOP_WAIT;
      default:   mode_new = state_r;
    endcase
  end

  assign ramp_sum = ((state_r == LOOP_SS) ? {1'b0, ramp_r} : '0) + (RAMP_W + 1)'(i_ss_step);
  assign ramp_new = (ramp_sum >= (RAMP_W + 1)'(RAMP_ONE)) ? RAMP_W'(RAMP_ONE) : ramp_sum[RAMP_W-1:0];

  // Update capture
  loop_state_e              mode_r;
  logic        [RAMP_W-1:0] ramp_used_r;
  logic                     raw_nonneg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r       <= LOOP_OFF;
      ramp_used_r  <= '0;
      raw_nonneg_r <= 1'b0;
    end else if (i_accept) begin
      mode_r       <= mode_new;
      ramp_used_r  <= ramp_new;
      raw_nonneg_r <= !i_err_raw[VERR_W-1];
    end
  end

  assign o_mode_new = mode_new;
  assign o_mode     = mode_r;
  assign o_ramp     = ramp_used_r;

  // ---------------------------------------------------------------------------
  // Clear on OFF and the ramp
  // ---------------------------------------------------------------------------
  // OFF clears the loop state only once no update is in flight. An update
  // accepted before the rail stopped still reads the state it began with, and
  // closed_ok blocks its writes.
  logic clear_pending_r;
  logic clear_now;

  assign clear_now = ((state_r == LOOP_OFF) || clear_pending_r) && !i_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_pending_r <= 1'b0;
      ramp_r          <= '0;
    end else begin
      clear_pending_r <= (state_r == LOOP_OFF) || (clear_pending_r && !clear_now);

      if (clear_now) begin
        ramp_r <= '0;
      end
      if (i_accept && (mode_new == LOOP_SS)) begin
        ramp_r <= ramp_new;
      end
    end
  end

  assign o_clear = clear_now;

  // ---------------------------------------------------------------------------
  // Loop state and soft-start skip
  // ---------------------------------------------------------------------------
  logic ss_skip_r;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      LOOP_OFF:  state_nxt = LOOP_WAIT;
      LOOP_WAIT: if (i_accept && (mode_new == LOOP_SS)) state_nxt = LOOP_SS;
      LOOP_SS: begin
        if (i_update_done && (mode_r == LOOP_SS) && (ramp_used_r == RAMP_W'(RAMP_ONE))) begin
          state_nxt = LOOP_CLOSED;
        end
      end
      default:   ;
    endcase
    if (!i_rail_run) begin
      state_nxt = LOOP_OFF;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= LOOP_OFF;
      ss_skip_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (state_nxt != LOOP_SS) begin
        ss_skip_r <= 1'b0;
      end else if (i_update_done && (mode_r == LOOP_SS)) begin
        ss_skip_r <= raw_nonneg_r;
      end
    end
  end

  assign o_state   = state_r;
  assign o_ss_skip = ss_skip_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  logic in_wait;
  logic in_ss;
  logic in_closed;

  assign in_wait   = (state_r == LOOP_WAIT);
  assign in_ss     = (state_r == LOOP_SS);
  assign in_closed = (state_r == LOOP_CLOSED);

  // Loop states
  a_closed_from_ss :
  assert property ($rose(in_closed) |-> $past(in_ss));
  a_ss_from_wait :
  assert property ($rose(in_ss) |-> $past(in_wait));
  a_skip_in_ss :
  assert property (o_ss_skip |-> in_ss);

  // Ramp
  a_ramp_cleared :
  assert property (clear_now && !(i_accept && (mode_new == LOOP_SS)) |=> (ramp_r == '0));
  a_ramp_cleared_in_wait :
  assert property (in_wait && !i_busy && !clear_pending_r |-> (ramp_r == '0));
  a_ramp_limit :
  assert property (ramp_r <= RAMP_W'(RAMP_ONE));
`endif

endmodule
