// =============================================================================
// mrm_phase_ctrl.sv : phase count target and per-phase state machines
// =============================================================================

module mrm_phase_ctrl
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  cfg_t                                       i_cfg,
    // Rank map and hint requests
    input  logic        [     NPH-1:0]                 i_usable,
    input  logic        [     NPH-1:0]                 i_ranked,
    input  logic        [     NPH-1:0][  PH_IDX_W-1:0] i_rank,
    input  logic        [PH_CNT_W-1:0]                 i_usable_count,
    input  logic        [PH_CNT_W-1:0]                 i_hint_need,
    input  logic        [PH_CNT_W-1:0]                 i_hold_need,
    // Power stages, protection and loop
    input  logic        [     NPH-1:0]                 i_ready_sync,
    input  logic                                       i_rail_run,
    input  logic        [     NPH-1:0]                 i_force_low,
    input  loop_state_e                                i_loop_state,
    input  logic                                       i_fast,
    input  logic        [     NPH-1:0]                 i_period_start,
    // Load estimate
    input  logic                                       i_est_valid,
    input  itot_t                                      i_est,
    // Phases
    output logic        [     NPH-1:0]                 o_phase_en,
    output logic        [     NPH-1:0]                 o_switching,
    output logic        [     NPH-1:0]                 o_switching_nxt,
    output logic        [     NPH-1:0][  PH_IDX_W-1:0] o_slot,
    output logic        [     NPH-1:0][           2:0] o_state,
    output logic        [     NPH-1:0][  WEIGHT_W-1:0] o_weight,
    output logic        [     NPH-1:0][  WEIGHT_W-1:0] o_weight_nxt,
    output logic        [     NPH-1:0][WAKE_LAT_W-1:0] o_wake_lat,
    output logic        [PH_CNT_W-1:0]                 o_n_target,
    output logic                                       o_phases_ready,
    // Reports to protection
    output logic        [     NPH-1:0]                 o_evt_wake_timeout,
    output logic        [     NPH-1:0]                 o_evt_ready_stuck,
    output logic        [     NPH-1:0]                 o_evt_ready_lost
);

  localparam int SHED_TH_W = 17;

  logic cfg_unused;
  assign cfg_unused = ^i_cfg;

  typedef logic [PH_CNT_W-1:0] count_t;
  typedef logic signed [SHED_TH_W-1:0] shed_th_t;

  function automatic timer_t timer_inc(input timer_t value);
    timer_inc = (value == '1) ? value : value + 1'b1;
  endfunction

  function automatic logic [NPH-1:0][PH_IDX_W-1:0] slot_positions(input logic [NPH-1:0] set);
    logic [PH_IDX_W-1:0] position;
    position = '0;
    for (int p = 0; p < NPH; p++) begin
      slot_positions[p] = set[p] ? position : '0;
      position = position + PH_IDX_W'(set[p]);
    end
  endfunction

  // A ramp-out at weight zero has left the set and waits for its last pulse
  function automatic logic is_switching(input phase_state_e state,
                                        input logic [WEIGHT_W-1:0] weight);
    is_switching = (state == PH_RAMP_IN) || (state == PH_ON) ||
        (state == PH_RAMP_OUT && weight != '0);
  endfunction

  // ===========================================================================
  // Switching count target
  // ===========================================================================
  count_t             n_target_r;
  count_t             n_target_nxt;
  count_t             n_target_prev_r;
  count_t             upper;
  count_t             need;
  count_t             need_r;
  logic               eval_r;
  logic     [NPH-1:0] below_r;
  shed_th_t [NPH-2:0] shed_th_r;
  logic               shed_ok;
  timer_t             quiet_r;
  logic               quiet_ok_r;
  logic               quiet_event;
  logic     [NPH-1:0] wanted;
  logic     [NPH-1:0] on_now;
  logic               loop_open;

  // ---------------------------------------------------------------------------
  // Estimate compares
  // ---------------------------------------------------------------------------
  always_comb begin
    need = count_t'(1);
    for (int n = 0; n < NPH - 1; n++) begin
      if (i_est >= itot_t'({1'b0, i_cfg.add_th[n]})) begin
        need = need + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shed_th_r <= '0;
      below_r   <= '0;
      need_r    <= '0;
      eval_r    <= 1'b0;
    end else begin
      for (int n = 0; n < NPH - 1; n++) begin
        shed_th_r[n] <= $signed({1'b0, i_cfg.add_th[n]}) - $signed({1'b0, i_cfg.hyst});
      end
      eval_r <= i_est_valid && i_cfg.auto_mode;
      if (i_est_valid) begin
        need_r <= need;
        // Entry n - 1 is for a count of n, and one phase is never shed
        below_r[0] <= 1'b0;
        for (int n = 0; n < NPH - 1; n++) begin
          below_r[n+1] <= i_est < itot_t'(shed_th_r[n]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Add, shed and limits
  // ---------------------------------------------------------------------------
  always_comb begin
    shed_ok = eval_r && (n_target_r >= count_t'(2)) && below_r[PH_IDX_W'(n_target_r - 1'b1)] &&
        quiet_ok_r && !i_fast && (n_target_r > i_hold_need);
  end

  always_comb begin
    upper = (i_cfg.n_cfg < i_usable_count) ? i_cfg.n_cfg : i_usable_count;
    n_target_nxt = n_target_r;
    if (i_cfg.auto_mode) begin
      if (eval_r && need_r > n_target_r) begin
        n_target_nxt = need_r;
      end else if (shed_ok) begin
        n_target_nxt = n_target_r - 1'b1;
      end
      if (n_target_nxt < i_cfg.n_min) begin
        n_target_nxt = i_cfg.n_min;
      end
      if (n_target_nxt > upper) begin
        n_target_nxt = upper;
      end
    end else begin
      n_target_nxt = upper;
    end
    if (n_target_nxt < i_hint_need) begin
      n_target_nxt = i_hint_need;
    end
  end

  // ---------------------------------------------------------------------------
  // Dwell since the last count change or fast path
  // ---------------------------------------------------------------------------
  // The quiet count runs one tick ahead so that its compare can be registered
  assign quiet_event = (n_target_r != n_target_prev_r) || i_fast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      n_target_r      <= '0;
      n_target_prev_r <= '0;
      quiet_r         <= timer_t'(1);
      quiet_ok_r      <= 1'b0;
    end else begin
      n_target_r      <= n_target_nxt;
      n_target_prev_r <= n_target_r;
      if (quiet_event) begin
        quiet_r    <= timer_t'(2);
        quiet_ok_r <= i_cfg.dwell <= timer_t'(1);
      end else begin
        quiet_r    <= timer_inc(quiet_r);
        quiet_ok_r <= quiet_r >= i_cfg.dwell;
      end
    end
  end

  assign o_n_target = n_target_r;

  // ===========================================================================
  // Per-phase state machines
  // ===========================================================================
  logic wake_zero_r;
  logic off_min_zero_r;
  logic stuck_zero_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wake_zero_r    <= 1'b0;
      off_min_zero_r <= 1'b0;
      stuck_zero_r   <= 1'b0;
    end else begin
      wake_zero_r    <= i_cfg.wake_timeout == '0;
      off_min_zero_r <= i_cfg.off_min == '0;
      stuck_zero_r   <= i_cfg.stuck_timeout == '0;
    end
  end

  assign loop_open = (i_loop_state == LOOP_OFF) || (i_loop_state == LOOP_WAIT);

  for (genvar p = 0; p < NPH; p++) begin : g_phase
    phase_state_e                  state_r;
    phase_state_e                  state_nxt;
    logic         [  WEIGHT_W-1:0] weight_r;
    logic         [  WEIGHT_W-1:0] weight_nxt;
    logic                          enable_r;
    logic                          enable_nxt;
    timer_t                        elapsed_r;
    logic                          first_due_r;
    logic                          stuck_due_r;
    logic                          low_seen_r;
    logic                          low_seen_nxt;
    logic                          reported_r;
    logic                          reported_nxt;
    logic         [WAKE_LAT_W-1:0] latency_r;
    logic         [WAKE_LAT_W-1:0] latency_nxt;
    logic                          measured_r;
    logic                          measured_nxt;
    logic                          ready_prev_r;
    logic                          timeout_evt;
    logic                          stuck_evt;
    logic                          timeout_evt_r;
    logic                          stuck_evt_r;
    logic                          lost_evt_r;
    logic                          restart;
    logic                          drop;
    logic                          hold_on;
    logic                          rise;
    timer_t                        first_limit;
    timer_t                        since_enable;

    assign wanted[p]    = i_ranked[p] && ({1'b0, i_rank[p]} < n_target_r);
    assign on_now[p]    = state_r == PH_ON;
    assign drop         = !i_usable[p] || !i_rail_run;
    assign hold_on      = drop && i_force_low[p];
    assign rise         = i_ready_sync[p] && !ready_prev_r;

    // elapsed_r is one tick ahead of the time in the state
    assign since_enable = elapsed_r - 1'b1;

    // -------------------------------------------------------------------------
    // Next state
    // -------------------------------------------------------------------------
    always_comb begin
      state_nxt    = state_r;
      weight_nxt   = weight_r;
      enable_nxt   = enable_r;
      low_seen_nxt = low_seen_r;
      reported_nxt = reported_r;
      latency_nxt  = latency_r;
      measured_nxt = measured_r;
      timeout_evt  = 1'b0;
      stuck_evt    = 1'b0;
      restart      = 1'b0;

      unique case (state_r)
        PH_OFF: begin
          if (!drop && wanted[p]) begin
            state_nxt    = PH_WAKING;
            enable_nxt   = 1'b1;
            reported_nxt = 1'b0;
            restart      = 1'b1;
          end
        end

        PH_WAKING: begin
          if (hold_on) begin
            state_nxt = state_r;
          end else if (drop || !wanted[p]) begin
            state_nxt = PH_OFF_WAIT;
          end else if (!reported_r) begin
            // An edge in the cycle that reaches the timeout is too late
            if (first_due_r) begin
              timeout_evt  = 1'b1;
              reported_nxt = 1'b1;
            end else if (rise) begin
              latency_nxt  = (|since_enable[TIMER_W-1:WAKE_LAT_W]) ? '1 :
                  since_enable[WAKE_LAT_W-1:0];
              measured_nxt = 1'b1;
              if (loop_open) begin
                state_nxt  = PH_ON;
                weight_nxt = WEIGHT_W'(WEIGHT_FULL);
              end else begin
                state_nxt  = PH_RAMP_IN;
                weight_nxt = WEIGHT_W'(1);
              end
            end
          end
        end

        PH_RAMP_IN: begin
          if (hold_on) begin
            state_nxt = state_r;
          end else if (drop) begin
            state_nxt = PH_OFF_WAIT;
          end else if (!wanted[p]) begin
            state_nxt = PH_RAMP_OUT;
          end else if (i_period_start[p]) begin
            weight_nxt = weight_r + 1'b1;
            if (weight_r == WEIGHT_W'(WEIGHT_FULL - 1)) begin
              state_nxt = PH_ON;
            end
          end
        end

        PH_ON: begin
          if (hold_on) begin
            state_nxt = state_r;
          end else if (drop) begin
            state_nxt = PH_OFF_WAIT;
          end else if (!wanted[p]) begin
            state_nxt = PH_RAMP_OUT;
          end
        end

        PH_RAMP_OUT: begin
          if (hold_on) begin
            state_nxt = state_r;
          end else if (drop) begin
            state_nxt = PH_OFF_WAIT;
          end else if (wanted[p]) begin
            state_nxt = (weight_r == WEIGHT_W'(WEIGHT_FULL)) ? PH_ON : PH_RAMP_IN;
          end else if (weight_r == '0) begin
            // The enable stays up for one period so that the last pulse ends
            if (first_due_r) begin
              state_nxt = PH_OFF_WAIT;
            end
          end else if (i_period_start[p]) begin
            weight_nxt = weight_r - 1'b1;
            if (weight_r == WEIGHT_W'(1)) begin
              restart = 1'b1;
            end
          end
        end

        PH_OFF_WAIT: begin
          low_seen_nxt = low_seen_r || !i_ready_sync[p];
          if (low_seen_nxt && first_due_r) begin
            state_nxt = PH_OFF;
          end else if (!low_seen_nxt && stuck_due_r) begin
            // Held while ready stays high, so that a clear of the cause does
            // not return a phase that can never leave OFF_WAIT
            stuck_evt = 1'b1;
          end
        end

        default: begin
          state_nxt = PH_OFF_WAIT;
        end
      endcase

      // Enable falls on every entry to OFF_WAIT
      if (state_nxt == PH_OFF_WAIT && state_r != PH_OFF_WAIT) begin
        enable_nxt   = 1'b0;
        weight_nxt   = '0;
        low_seen_nxt = 1'b0;
        reported_nxt = 1'b0;
        restart      = 1'b1;
      end
    end

    // -------------------------------------------------------------------------
    // State registers
    // -------------------------------------------------------------------------
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        state_r      <= PH_OFF;
        weight_r     <= '0;
        enable_r     <= 1'b0;
        low_seen_r   <= 1'b0;
        reported_r   <= 1'b0;
        latency_r    <= '0;
        measured_r   <= 1'b0;
        ready_prev_r <= 1'b0;
      end else begin
        state_r      <= state_nxt;
        weight_r     <= weight_nxt;
        enable_r     <= enable_nxt;
        low_seen_r   <= low_seen_nxt;
        reported_r   <= reported_nxt;
        latency_r    <= latency_nxt;
        measured_r   <= measured_nxt;
        ready_prev_r <= i_ready_sync[p];
      end
    end

    // -------------------------------------------------------------------------
    // Timer since the enable rose or fell
    // -------------------------------------------------------------------------
    // The compares are registered against the count one tick ahead, so a due
    // flag is high from exactly the limit in ticks after the state was entered.
    assign first_limit = (state_r == PH_WAKING) ? i_cfg.wake_timeout :
      (state_r == PH_RAMP_OUT) ? timer_t'(i_cfg.period) : i_cfg.off_min;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        elapsed_r   <= timer_t'(1);
        first_due_r <= 1'b0;
        stuck_due_r <= 1'b0;
      end else if (restart) begin
        elapsed_r <= timer_t'(1);
        first_due_r <= (state_nxt == PH_WAKING) ? wake_zero_r :
            (state_nxt == PH_RAMP_OUT) ? 1'b0 : off_min_zero_r;
        stuck_due_r <= stuck_zero_r;
      end else begin
        elapsed_r   <= timer_inc(elapsed_r);
        first_due_r <= elapsed_r >= first_limit;
        stuck_due_r <= elapsed_r >= i_cfg.stuck_timeout;
      end
    end

    // -------------------------------------------------------------------------
    // Reports
    // -------------------------------------------------------------------------
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        timeout_evt_r <= 1'b0;
        stuck_evt_r   <= 1'b0;
        lost_evt_r    <= 1'b0;
      end else begin
        timeout_evt_r <= timeout_evt;
        stuck_evt_r   <= stuck_evt;
        lost_evt_r    <= is_switching(state_r, weight_r) && ready_prev_r && !i_ready_sync[p];
      end
    end

    assign o_phase_en[p]         = enable_r;
    assign o_state[p]            = state_r;
    assign o_weight[p]           = weight_r;
    assign o_weight_nxt[p]       = weight_nxt;
    assign o_switching_nxt[p]    = is_switching(state_nxt, weight_nxt);
    assign o_wake_lat[p]         = measured_r ? latency_r : i_cfg.wake_default;
    assign o_evt_wake_timeout[p] = timeout_evt_r;
    assign o_evt_ready_stuck[p]  = stuck_evt_r;
    assign o_evt_ready_lost[p]   = lost_evt_r;

    // -------------------------------------------------------------------------
    // Assertions
    // -------------------------------------------------------------------------
`ifndef SYNTHESIS
    a_state_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r inside {PH_OFF, PH_WAKING, PH_RAMP_IN, PH_ON, PH_RAMP_OUT, PH_OFF_WAIT});
    a_weight_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) weight_r <= WEIGHT_W'(WEIGHT_FULL));
    a_weight_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (state_r == PH_ON) == (weight_r == WEIGHT_W'(WEIGHT_FULL)) ||
        state_r == PH_RAMP_OUT);
    a_weight_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !is_switching(
        state_r, weight_r
    ) |-> weight_r == '0);
    a_switching_enabled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) is_switching(
        state_r, weight_r
    ) |-> enable_r);
    a_enable_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        enable_r == (state_r inside {PH_WAKING, PH_RAMP_IN, PH_ON, PH_RAMP_OUT}));
    a_unusable_off :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_usable[p] && !i_force_low[p] |=> !enable_r);
    a_rail_off :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_rail_run && !i_force_low[p] |=> !enable_r);
    // The previous report is held in a flop reset with the block, because one
    // simulator carried a |=> attempt across the end of reset
    logic report_d_r;
    logic stuck_expect_r;
    always_ff @(posedge i_clk) begin
      report_d_r <= i_rst_n && timeout_evt_r;
      stuck_expect_r <= i_rst_n && (state_r == PH_OFF_WAIT) && stuck_due_r && !low_seen_r &&
          i_ready_sync[p];
    end
    a_report_pulse :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) report_d_r |-> !timeout_evt_r);
    a_stuck_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) stuck_evt_r == stuck_expect_r);
    a_stuck_off_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        stuck_evt_r |-> state_r == PH_OFF_WAIT);
`endif
  end

  // ===========================================================================
  // Switching set and slots
  // ===========================================================================
  logic [NPH-1:0]               switching_r;
  logic [NPH-1:0][PH_IDX_W-1:0] slot_r;
  logic                         phases_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      switching_r    <= '0;
      slot_r         <= '0;
      phases_ready_r <= 1'b0;
    end else begin
      switching_r    <= o_switching_nxt;
      slot_r         <= slot_positions(o_switching_nxt);
      phases_ready_r <= (n_target_r != '0) && ((wanted & ~on_now) == '0);
    end
  end

  assign o_switching    = switching_r;
  assign o_slot         = slot_r;
  assign o_phases_ready = phases_ready_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_target_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) n_target_nxt <= i_usable_count);
  a_switching_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_switching & ~o_phase_en) == '0);
`endif

endmodule
