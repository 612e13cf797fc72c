// =============================================================================
// mrm_comp_start.sv : loop state, soft-start ramps and target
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
    input  logic                     i_rv_ok,
    input  u16_t                     i_ss_step,
    input  u16_t                     i_ss_timeout,
    input  logic                     i_skip_en,
    input  margin_t                  i_skip_margin,
    input  skip_k_t                  i_skip_k,
    input  period_t                  i_period,
    input  logic                     i_share_valid,
    input  share_t                   i_share,
    // Update sequencer
    input  logic                     i_accept,
    input  verr_t                    i_err_raw,
    input  logic                     i_busy,
    input  comp_step_t               i_step,
    input  err_t                     i_ed,
    input  droop_t                   i_droop,
    input  logic                     i_trunc,
    input  logic                     i_tstep_load,
    input  tstep_t                   i_tstep,
    // Loop state now, of the next sample and of the update in flight
    output loop_state_e              o_state,
    output loop_state_e              o_mode,
    output logic        [RAMP_W-1:0] o_ramp,
    output logic                     o_handover,
    output logic                     o_last,
    output logic                     o_stopped,
    output err_t                     o_e,
    output logic                     o_clear,
    output logic                     o_ss_skip,
    output logic                     o_ss_timeout
);

  localparam int RAMP_ONE = 1 << 16;
  localparam int LAG_W = TSTEP_W + 6;
  localparam int BAND_MIN = 1024;
  localparam int BAND_SHIFT = 4;
  localparam int SS_COUNT_W = 24;
  localparam int DIFF_W = E_W + 1;
  localparam int WINDOW_MAX = -ERR_WINDOW_MIN - 1;
  localparam logic signed [DIFF_W-1:0] E_MAX = DIFF_W'((1 << (E_W - 1)) - 1);
  localparam logic signed [DIFF_W-1:0] E_MIN = -DIFF_W'(1 << (E_W - 1));

  typedef logic signed [LAG_W-1:0] lag_t;

  function automatic err_t sat_e(input logic signed [DIFF_W-1:0] x);
    if (x > E_MAX) begin
      return err_t'(E_MAX);
    end else if (x < E_MIN) begin
      return err_t'(E_MIN);
    end
    return err_t'(x);
  endfunction

  loop_state_e state_r;
  loop_state_e state_nxt;
  logic        update_done;
  logic        flag_now;

  assign update_done = (i_step == comp_step_t'(COMP_STEP_DUTY));

  // ---------------------------------------------------------------------------
  // Feedforward validity
  // ---------------------------------------------------------------------------
  logic ff_seen_r;
  logic ff_stale_d_r;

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
  // Mode, ramp and hand-over of the next update
  // ---------------------------------------------------------------------------
  loop_state_e              mode_new;
  logic                     start_ok;
  logic        [  RAMP_W:0] step_add;
  logic        [  RAMP_W:0] ramp_sum;
  logic        [RAMP_W-1:0] ramp_new;
  logic        [RAMP_W-1:0] ramp_r;
  logic                     in_window;
  logic                     handover_new;

  assign start_ok = i_phases_ready && ff_seen_r && !i_ff_stale && i_rv_ok;

  always_comb begin
    case (state_r)
      LOOP_WAIT: mode_new = start_ok ? LOOP_SS : LOOP_WAIT;
      default:   mode_new = state_r;
    endcase
  end

  assign step_add = (i_ss_step == '0) ? (RAMP_W + 1)'(1) : (RAMP_W + 1)'(i_ss_step);
  assign ramp_sum = ((state_r == LOOP_SS) ? {1'b0, ramp_r} : '0) + step_add;
  assign ramp_new = (ramp_sum >= (RAMP_W + 1)'(RAMP_ONE)) ? RAMP_W'(RAMP_ONE) : ramp_sum[RAMP_W-1:0];

  assign in_window = ($signed(
      i_err_raw
  ) > $signed(
      VERR_W'(ERR_WINDOW_MIN)
  )) && ($signed(
      i_err_raw
  ) < $signed(
      VERR_W'(WINDOW_MAX)
  ));
  assign handover_new = (i_rv_ok && in_window) ||
      ((ramp_new == RAMP_W'(RAMP_ONE)) && i_err_raw[VERR_W-1]);

  // Update capture
  loop_state_e              mode_r;
  logic        [RAMP_W-1:0] ramp_used_r;
  logic                     raw_nonneg_r;
  verr_t                    err_raw_r;
  logic                     handover_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r       <= LOOP_OFF;
      ramp_used_r  <= '0;
      raw_nonneg_r <= 1'b0;
      err_raw_r    <= '0;
      handover_r   <= 1'b0;
    end else if (i_accept) begin
      mode_r       <= mode_new;
      ramp_used_r  <= ramp_new;
      raw_nonneg_r <= !i_err_raw[VERR_W-1];
      err_raw_r    <= i_err_raw;
      handover_r   <= (mode_new == LOOP_SS) && handover_new;
    end
  end

  assign o_mode     = mode_r;
  assign o_ramp     = ramp_used_r;
  assign o_handover = handover_r;

  // ---------------------------------------------------------------------------
  // Rail stop during an update
  // ---------------------------------------------------------------------------
  logic stop_seen_r;
  logic stopped;

  // OFF in any cycle after the accept cycle, up to the one that registers
  // the duty, cancels the update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_seen_r <= 1'b0;
    end else begin
      stop_seen_r <= !i_accept && stopped;
    end
  end

  assign stopped   = stop_seen_r || (state_r == LOOP_OFF);
  assign o_stopped = stopped;

  // ---------------------------------------------------------------------------
  // Clear on OFF and the duty ramp
  // ---------------------------------------------------------------------------
  // OFF clears the loop state only once no update is in flight. An update
  // accepted before the rail stopped still reads the state it began with, and
  // the stop blocks its writes.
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
  // Target of the closed ramp
  // ---------------------------------------------------------------------------
  // The lag bound and the moved target are registered ahead of the next
  // update, so that the error of an SS_CLOSED update takes one step.
  tgt_t                     tgt_r;
  tgt_t                     tgt_new_r;
  tgt_t                     tgt_move_r;
  lag_t                     lag_bound_r;
  tstep_t                   tstep_r;
  lag_t                     band_r;
  err_t                     e_r;
  logic                     trunc_r;
  logic                     last_r;

  logic                     tgt_pos;
  lag_t                     tgt_wide;
  lag_t                     tstep_wide;
  lag_t                     band;
  lag_t                     lag_bound;
  tgt_t                     tgt_move;
  logic                     lag_hold;
  logic                     hold;
  logic signed [DIFF_W-1:0] diff_hold;
  logic signed [DIFF_W-1:0] diff_move;
  err_t                     e_closed;
  tgt_t                     tgt_closed;
  logic signed [DIFF_W+1:0] tgt_start_sum;
  tgt_t                     tgt_start;

  assign tgt_pos = !tgt_r[TGT_W-1] && (tgt_r != '0);
  assign tgt_wide = LAG_W'(tgt_r);
  assign tstep_wide = LAG_W'(tstep_r);
  assign band       = ((tstep_wide <<< BAND_SHIFT) > lag_t'(BAND_MIN)) ? (tstep_wide <<< BAND_SHIFT) :
      lag_t'(BAND_MIN);
  assign lag_bound = tgt_pos ? tgt_wide + band_r : tgt_wide - band_r;

  always_comb begin
    tgt_move = '0;
    if (tgt_pos && (tgt_wide > tstep_wide)) begin
      tgt_move = TGT_W'(tgt_wide - tstep_wide);
    end else if (!tgt_pos && (-tgt_wide > tstep_wide)) begin
      tgt_move = TGT_W'(tgt_wide + tstep_wide);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      band_r      <= lag_t'(BAND_MIN);
      lag_bound_r <= '0;
      tgt_move_r  <= '0;
    end else begin
      band_r      <= band;
      lag_bound_r <= lag_bound;
      tgt_move_r  <= tgt_move;
    end
  end

  assign lag_hold = tgt_pos ? (LAG_W'(i_ed) > lag_bound_r) : (LAG_W'(i_ed) < lag_bound_r);
  assign hold = (tgt_r == '0) || i_trunc || lag_hold;
  assign diff_hold = DIFF_W'(i_ed) - DIFF_W'(tgt_r);
  assign diff_move = DIFF_W'(i_ed) - DIFF_W'(tgt_move_r);
  assign e_closed = hold ? sat_e(diff_hold) : sat_e(diff_move);
  assign tgt_closed = hold ? tgt_r : tgt_move_r;

  // Hand-over target from the raw sample and the droop
  assign tgt_start_sum = -((DIFF_W + 2)'(err_raw_r) <<< VERRF_FRAC) - $signed({4'd0, i_droop});
  assign tgt_start = (tgt_start_sum > (DIFF_W + 2)'(E_MAX)) ? TGT_W'(E_MAX) :
      (tgt_start_sum < (DIFF_W + 2)'(E_MIN)) ? TGT_W'(E_MIN) : TGT_W'(tgt_start_sum);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tgt_r     <= '0;
      tgt_new_r <= '0;
      tstep_r   <= '0;
      e_r       <= '0;
      trunc_r   <= 1'b0;
      last_r    <= 1'b0;
    end else begin
      if (clear_now) begin
        tgt_r   <= '0;
        tstep_r <= '0;
      end

      if (i_step == comp_step_t'(COMP_STEP_E)) begin
        e_r       <= (mode_r == LOOP_SS_CLOSED) ? e_closed : i_ed;
        trunc_r   <= i_trunc;
        tgt_new_r <= (mode_r == LOOP_SS_CLOSED) ? tgt_closed : '0;
      end
      if (i_step == comp_step_t'(COMP_STEP_B0)) begin
        last_r <= (mode_r == LOOP_SS_CLOSED) && (tgt_new_r == '0) && !trunc_r && !flag_now &&
            (LAG_W'(e_r) <= band_r);
      end

      if (update_done && !stopped) begin
        if (mode_r == LOOP_SS_CLOSED) begin
          tgt_r <= tgt_new_r;
        end else if ((mode_r == LOOP_SS) && handover_r) begin
          tgt_r <= tgt_start;
        end
      end
      if (i_tstep_load && !stopped) begin
        tstep_r <= (i_tstep == '0) ? tstep_t'(1) : i_tstep;
      end
    end
  end

  assign o_e    = e_r;
  assign o_last = last_r;

  // ---------------------------------------------------------------------------
  // Pulse term of the output-rule margin
  // ---------------------------------------------------------------------------
  localparam int Q_W = 16;
  localparam int Q_HALF_W = Q_W / 2;
  localparam int PK_W = PERIOD_W + SKIP_K_W;
  localparam int PP_W = PK_W + Q_HALF_W;
  localparam int PROD_W = PK_W + Q_W;
  localparam int PT_W = 18;
  localparam int PT_SHIFT = 16;
  localparam int MARGIN_SUM_W = PT_W + 1;
  localparam logic [SHARE_W-1:0] Q_MAX = SHARE_W'((1 << Q_W) - 1);

  logic              loop_off;
  logic              pt_stage1_r;
  logic              pt_stage2_r;
  logic [   Q_W-1:0] pt_q_r;
  logic [  PK_W-1:0] pt_pk_r;
  logic [  PP_W-1:0] pt_pp_lo_r;
  logic [  PP_W-1:0] pt_pp_hi_r;
  logic [PROD_W-1:0] pt_prod;
  logic [  PT_W-1:0] pt_r;
  logic [  PT_W-1:0] pt_used_r;

  assign loop_off = (state_r == LOOP_OFF);
  assign pt_prod  = (PROD_W'(pt_pp_hi_r) << Q_HALF_W) + PROD_W'(pt_pp_lo_r);

  // Quotient and P x SKIP_K, two partial products, then the sum. A strobe in
  // cycle t reaches pt_r for samples accepted in cycle t + 3.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pt_stage1_r <= 1'b0;
      pt_stage2_r <= 1'b0;
      pt_q_r      <= '0;
      pt_pk_r     <= '0;
      pt_pp_lo_r  <= '0;
      pt_pp_hi_r  <= '0;
      pt_r        <= '0;
      pt_used_r   <= '0;
    end else begin
      pt_stage1_r <= i_share_valid && !loop_off;
      pt_q_r      <= (i_share > Q_MAX) ? Q_W'(Q_MAX) : i_share[Q_W-1:0];
      pt_pk_r     <= PK_W'(i_period) * PK_W'(i_skip_k);
      pt_stage2_r <= pt_stage1_r && !loop_off;
      pt_pp_lo_r  <= PP_W'(pt_pk_r) * PP_W'(pt_q_r[Q_HALF_W-1:0]);
      pt_pp_hi_r  <= PP_W'(pt_pk_r) * PP_W'(pt_q_r[Q_W-1:Q_HALF_W]);
      if (loop_off) begin
        pt_r <= '0;
      end else if (pt_stage2_r) begin
        pt_r <= PT_W'(pt_prod >> PT_SHIFT);
      end
      if (i_accept) begin
        pt_used_r <= pt_r;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window of the output-rule flag
  // ---------------------------------------------------------------------------
  // The margin and the sum less the oldest entry are added ahead, so that the
  // flag of an update takes one add of its own e.
  localparam int WIN_N = 16;
  localparam int WIN_SHIFT = 4;
  localparam int SUM_W = E_W + WIN_SHIFT;
  localparam int BASE_W = SUM_W + 2;

  typedef logic signed [SUM_W-1:0] win_sum_t;
  typedef logic signed [BASE_W-1:0] base_t;

  err_t                        win_r         [WIN_N];
  win_sum_t                    win_sum_r;
  win_sum_t                    win_part_r;
  win_sum_t                    win_sum_new_r;
  base_t                       flag_base_r;
  logic     [MARGIN_SUM_W-1:0] margin_total;
  base_t                       flag_sum;
  logic                        flag_r;
  logic                        window_write;

  assign margin_total = MARGIN_SUM_W'(i_skip_margin) + MARGIN_SUM_W'(pt_used_r);
  assign flag_sum     = flag_base_r + BASE_W'(e_r);
  assign flag_now     = (flag_sum <= 0) && (e_r <= 0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_part_r    <= '0;
      flag_base_r   <= '0;
      win_sum_new_r <= '0;
      flag_r        <= 1'b0;
    end else begin
      win_part_r <= win_sum_r - SUM_W'(win_r[WIN_N-1]);
      if (i_step == comp_step_t'(COMP_STEP_E)) begin
        flag_base_r <= BASE_W'(win_part_r) + $signed({1'b0, margin_total, 4'd0});
      end
      if (i_step == comp_step_t'(COMP_STEP_B0)) begin
        win_sum_new_r <= win_part_r + SUM_W'(e_r);
        flag_r        <= flag_now;
      end
    end
  end

  // Closed updates shift in their e, every other update leaves the window empty
  assign window_write = update_done && !stopped;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_sum_r <= '0;
      for (int k = 0; k < WIN_N; k++) begin
        win_r[k] <= '0;
      end
    end else if (clear_now || (window_write && (mode_r != LOOP_SS_CLOSED) &&
                               (mode_r != LOOP_CLOSED))) begin
      win_sum_r <= '0;
      for (int k = 0; k < WIN_N; k++) begin
        win_r[k] <= '0;
      end
    end else if (window_write) begin
      win_sum_r <= win_sum_new_r;
      win_r[0]  <= e_r;
      for (int k = 1; k < WIN_N; k++) begin
        win_r[k] <= win_r[k-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Soft-start timeout
  // ---------------------------------------------------------------------------
  // The sample of the last closed-ramp update is accepted in SS_CLOSED, so it
  // counts and can still time out.
  logic [SS_COUNT_W-1:0] ss_count_r;
  logic [SS_COUNT_W-1:0] ss_count_inc;
  logic                  ss_counting;
  logic                  ss_timeout_r;

  assign ss_count_inc = ss_count_r + 1'b1;
  assign ss_counting  = i_accept && (state_r != LOOP_OFF) && (state_r != LOOP_CLOSED);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ss_count_r   <= '0;
      ss_timeout_r <= 1'b0;
    end else begin
      ss_timeout_r <= ss_counting && (i_ss_timeout != '0) && (ss_count_inc == {i_ss_timeout, 8'd0});
      if (state_r == LOOP_OFF) begin
        ss_count_r <= '0;
      end else if (ss_counting && (ss_count_r != '1)) begin
        ss_count_r <= ss_count_inc;
      end
    end
  end

  assign o_ss_timeout = ss_timeout_r;

  // ---------------------------------------------------------------------------
  // Loop state and skip flag
  // ---------------------------------------------------------------------------
  logic ss_skip_r;
  logic skip_new;

  // On the open ramp the flag skips every pulse. From the closed ramp on it
  // marks the window mean at least the margin above the target, and the DPWM
  // acts on it only while every switching phase is in discontinuous conduction.
  always_comb begin
    case (mode_r)
      LOOP_SS:        skip_new = raw_nonneg_r;
      LOOP_SS_CLOSED: skip_new = flag_r;
      LOOP_CLOSED:    skip_new = flag_r && i_skip_en;
      default:        skip_new = 1'b0;
    endcase
  end

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      LOOP_OFF: state_nxt = LOOP_WAIT;
      LOOP_WAIT, LOOP_SS: begin
        if (update_done && !stopped && (mode_r == LOOP_SS)) begin
          state_nxt = handover_r ? LOOP_SS_CLOSED : LOOP_SS;
        end
      end
      LOOP_SS_CLOSED: begin
        if (update_done && !stopped && (mode_r == LOOP_SS_CLOSED) && last_r) begin
          state_nxt = LOOP_CLOSED;
        end
      end
      default:  ;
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
      if (state_nxt == LOOP_OFF) begin
        ss_skip_r <= 1'b0;
      end else if (update_done) begin
        ss_skip_r <= skip_new && !stopped;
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
  logic in_open;
  logic in_ramp;
  logic in_closed;
  logic ramp_done;
  logic e_in_end_band;
  logic closed_mode;

  assign in_wait       = (state_r == LOOP_WAIT);
  assign in_open       = (state_r == LOOP_SS);
  assign in_ramp       = (state_r == LOOP_SS_CLOSED);
  assign in_closed     = (state_r == LOOP_CLOSED);

  assign ramp_done     = update_done && (mode_r == LOOP_SS_CLOSED) && !stopped && i_rail_run;
  assign e_in_end_band = (LAG_W'(e_r) <= band_r);
  assign closed_mode   = (mode_r == LOOP_SS_CLOSED) || (mode_r == LOOP_CLOSED);

  win_sum_t window_total;

  always_comb begin
    window_total = '0;
    for (int k = 0; k < WIN_N; k++) begin
      window_total = window_total + SUM_W'(win_r[k]);
    end
  end

  // Loop state order
  a_state_legal :
  assert property (state_r inside {LOOP_OFF, LOOP_WAIT, LOOP_SS, LOOP_SS_CLOSED, LOOP_CLOSED});
  a_closed_from_ramp :
  assert property ($rose(in_closed) |-> $past(in_ramp));
  a_ramp_from_open :
  assert property ($rose(in_ramp) |-> $past(in_open || in_wait));
  a_open_from_wait :
  assert property ($rose(in_open) |-> $past(in_wait));
  a_wait_from_off :
  assert property ($rose(in_wait) |-> $past(state_r == LOOP_OFF));
  a_stop_holds_state :
  assert property (update_done && stopped && i_rail_run && (state_r != LOOP_OFF) |=> $stable(
      state_r
  ));
  a_skip_in_soft_start :
  assert property (o_ss_skip |-> (in_open || in_ramp || in_closed));
  a_skip_at_update :
  assert property ($rose(o_ss_skip) |-> $past(update_done));
  a_skip_closed_set :
  assert property (update_done && (mode_r == LOOP_CLOSED) && !stopped && i_rail_run &&
      flag_r && i_skip_en |=> o_ss_skip);
  a_skip_closed_clear :
  assert property (update_done && (mode_r == LOOP_CLOSED) && !(flag_r && i_skip_en) |=> !o_ss_skip);
  a_skip_ramp_flag :
  assert property (ramp_done |=> (o_ss_skip == $past(flag_r)));
  a_skip_flag_newest :
  assert property (update_done && closed_mode && flag_r |-> (e_r <= 0));

  // Window and margin
  a_window_sum :
  assert property (win_sum_r == window_total);
  a_window_empty_open :
  assert property ((state_r inside {LOOP_WAIT, LOOP_SS}) && !i_busy && !clear_pending_r |->
      (win_sum_r == '0));
  a_window_cleared_off :
  assert property (clear_now |=> (win_sum_r == '0));
  a_pulse_term_off :
  assert property (loop_off |=> (pt_r == '0));

  // Ramp and target
  a_ramp_cleared :
  assert property (clear_now && !(i_accept && (mode_new == LOOP_SS)) |=> (ramp_r == '0));
  a_ramp_cleared_in_wait :
  assert property (in_wait && !i_busy && !clear_pending_r |-> (ramp_r == '0) && (tgt_r == '0));
  a_ramp_limit :
  assert property (ramp_r <= RAMP_W'(RAMP_ONE));
  a_target_towards_zero :
  assert property (update_done && (mode_r == LOOP_SS_CLOSED) && !stopped |->
      ((tgt_r[TGT_W-1] == tgt_new_r[TGT_W-1]) || (tgt_new_r == '0)) &&
      ((tgt_r[TGT_W-1] ? -LAG_W'(tgt_new_r) : LAG_W'(tgt_new_r)) <=
       (tgt_r[TGT_W-1] ? -LAG_W'(tgt_r) : LAG_W'(tgt_r))));
  a_done_on_target :
  assert property ($rose(in_closed) |-> (tgt_r == '0));
  a_done_near_target :
  assert property ($rose(in_closed) |-> $past(e_in_end_band && !flag_r));
  a_band_floor :
  assert property (band_r >= lag_t'(BAND_MIN));

  // Soft-start timeout
  a_timeout_once :
  assert property (o_ss_timeout |=> !o_ss_timeout);
  a_timeout_not_closed :
  assert property (o_ss_timeout |-> $past(!in_closed && (state_r != LOOP_OFF)));
  a_timeout_after_accept :
  assert property (o_ss_timeout |-> $past(i_accept) && (ss_count_r == {$past(i_ss_timeout), 8'd0}));
  a_count_held_closed :
  assert property (in_closed |=> $stable(ss_count_r));
`endif

endmodule
