// =============================================================================
// mrm_dpc_throttle.sv : throttle target, attack, hold and release
// =============================================================================

module mrm_dpc_throttle
  import mrm_dpc_pkg::*;
  import mrm_dpc_reg_pkg::*;
#(
    parameter int NC = NC_MAX
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  thr_cfg_t            i_cfg,
    input  sev_t       [NC-1:0] i_cluster_sev,
    input  level_t     [NC-1:0] i_cap_level,
    input  logic                i_alert,
    output dpc_state_e          o_state,
    output logic                o_alert_set,
    output level_t     [NC-1:0] o_level,
    output logic       [NC-1:0] o_issue_en,
    output blocked_t   [NC-1:0] o_blocked
);

  localparam int HALF_W = BLOCKED_W / 2;

  typedef logic [HOLD_W-1:0] hold_t;
  typedef logic [INTERVAL_CNT_W-1:0] gap_t;
  typedef logic [HALF_W-1:0] half_t;

  // ---------------------------------------------------------------------------
  // Alert rise
  // ---------------------------------------------------------------------------
  logic alert_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alert_prev_r <= 1'b0;
    end else begin
      alert_prev_r <= i_alert;
    end
  end

  assign o_alert_set = i_alert && !alert_prev_r;

  // ---------------------------------------------------------------------------
  // Droop level and target
  // ---------------------------------------------------------------------------
  level_t     [NC-1:0] droop_level;
  level_t     [NC-1:0] target;
  level_t     [NC-1:0] on_target;
  level_t     [NC-1:0] other_level;
  level_t     [NC-1:0] cap_or_alert;
  level_t              alert_level;
  dpc_state_e          state_r;

  assign alert_level = (i_alert && i_cfg.alert_en) ? i_cfg.alert_level : '0;

  // The cap, alert and floor levels all come from registers, so their maximum
  // is settled while the droop level is still being mapped
  always_comb begin
    for (int c = 0; c < NC; c++) begin
      case (i_cluster_sev[c])
        2'd1:    droop_level[c] = i_cfg.lvl1;
        2'd2:    droop_level[c] = i_cfg.lvl2;
        2'd3:    droop_level[c] = i_cfg.lvl3;
        default: droop_level[c] = '0;
      endcase

      cap_or_alert[c] = (i_cap_level[c] > alert_level) ? i_cap_level[c] : alert_level;
      other_level[c]  = (i_cfg.floor_level[c] > cap_or_alert[c]) ?
          i_cfg.floor_level[c] : cap_or_alert[c];
      on_target[c] = (droop_level[c] > other_level[c]) ? droop_level[c] : other_level[c];

      case (state_r)
        DPC_ON:    target[c] = on_target[c];
        DPC_DRAIN: target[c] = droop_level[c];
        default:   target[c] = '0;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Attack, hold and release
  // ---------------------------------------------------------------------------
  level_t [NC-1:0] level_r;
  level_t [NC-1:0] level_nxt;
  level_t [NC-1:0] lowered;
  hold_t  [NC-1:0] hold_r;
  hold_t  [NC-1:0] hold_nxt;
  gap_t   [NC-1:0] gap_r;
  gap_t   [NC-1:0] gap_nxt;
  gap_t            gap_reload;

  assign gap_reload = i_cfg.release_interval - 1'b1;

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      lowered[c]   = (level_r[c] > i_cfg.release_step) ? level_r[c] - i_cfg.release_step : '0;
      level_nxt[c] = level_r[c];
      hold_nxt[c]  = hold_r[c];
      gap_nxt[c]   = gap_reload;

      if (target[c] >= level_r[c]) begin
        level_nxt[c] = target[c];
        hold_nxt[c]  = i_cfg.hold;
      end else if (hold_r[c] != '0) begin
        hold_nxt[c] = hold_r[c] - 1'b1;
      end else if (gap_r[c] != '0) begin
        gap_nxt[c] = gap_r[c] - 1'b1;
      end else begin
        level_nxt[c] = (target[c] > lowered[c]) ? target[c] : lowered[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r <= '0;
      hold_r  <= '0;
      gap_r   <= '0;
    end else begin
      level_r <= level_nxt;
      hold_r  <= hold_nxt;
      gap_r   <= gap_nxt;
    end
  end

  assign o_level = level_r;

  // ---------------------------------------------------------------------------
  // Enable and drain
  // ---------------------------------------------------------------------------
  dpc_state_e state_nxt;
  logic       released;

  // DRAIN ends only when no droop level is about to load, so that OFF always
  // starts with every applied level at 0
  always_comb begin
    released = 1'b1;
    for (int c = 0; c < NC; c++) begin
      released = released && (level_r[c] == '0) && (droop_level[c] == '0);
    end

    state_nxt = state_r;
    case (state_r)
      DPC_ON: begin
        if (!i_cfg.en) state_nxt = DPC_DRAIN;
      end
      DPC_DRAIN: begin
        if (i_cfg.en) state_nxt = DPC_ON;
        else if (released) state_nxt = DPC_OFF;
      end
      default: begin
        if (i_cfg.en) state_nxt = DPC_ON;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= DPC_OFF;
    end else begin
      state_r <= state_nxt;
    end
  end

  assign o_state = state_r;

  // ---------------------------------------------------------------------------
  // Issue enables
  // ---------------------------------------------------------------------------
  mrm_dpc_pattern #(
      .NC(NC)
  ) u_pattern (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_level_nxt(level_nxt),
      .o_issue_en (o_issue_en)
  );

  // ---------------------------------------------------------------------------
  // Blocked-cycle counters
  // ---------------------------------------------------------------------------
  logic  [NC-1:0] blocked_r;
  half_t [NC-1:0] blocked_lo_r;
  half_t [NC-1:0] blocked_hi_r;
  logic  [NC-1:0] lo_full_r;

  // The low half carries into the high half when it is all ones, which
  // lo_full_r knows a cycle ahead, so both halves move at the same edge and
  // every read sees a consistent 64-bit value.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blocked_r    <= '0;
      blocked_lo_r <= '0;
      blocked_hi_r <= '0;
      lo_full_r    <= '0;
    end else begin
      blocked_r <= ~o_issue_en;
      for (int c = 0; c < NC; c++) begin
        if (blocked_r[c]) begin
          blocked_lo_r[c] <= blocked_lo_r[c] + 1'b1;
          lo_full_r[c]    <= blocked_lo_r[c] == {{(HALF_W - 1) {1'b1}}, 1'b0};
          if (lo_full_r[c]) begin
            blocked_hi_r[c] <= blocked_hi_r[c] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      o_blocked[c] = {blocked_hi_r[c], blocked_lo_r[c]};
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  localparam int AGE_W = HOLD_W + 2;

  typedef logic [AGE_W-1:0] age_t;

  // Cycles since the last attack, since the last attack or fall, and since
  // HOLD or RELEASE.INTERVAL last changed
  age_t  [NC-1:0] quiet_r;
  age_t  [NC-1:0] since_step_r;
  age_t           cfg_age_r;
  hold_t          hold_prev_r;
  gap_t           interval_prev_r;
  logic           cfg_changed;
  age_t           hold_need;
  age_t           gap_need;
  logic  [NC-1:0] attack;
  logic  [NC-1:0] fall;

  assign gap_need    = age_t'(gap_reload);
  assign hold_need   = age_t'(i_cfg.hold) + gap_need;
  assign cfg_changed = (i_cfg.hold != hold_prev_r) || (i_cfg.release_interval != interval_prev_r);

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      attack[c] = target[c] >= level_r[c];
      fall[c]   = level_nxt[c] < level_r[c];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r         <= '0;
      since_step_r    <= '0;
      cfg_age_r       <= '0;
      hold_prev_r     <= '0;
      interval_prev_r <= '0;
    end else begin
      for (int c = 0; c < NC; c++) begin
        if (attack[c]) begin
          quiet_r[c] <= '0;
        end else if (quiet_r[c] != '1) begin
          quiet_r[c] <= quiet_r[c] + 1'b1;
        end
        if (attack[c] || fall[c]) begin
          since_step_r[c] <= '0;
        end else if (since_step_r[c] != '1) begin
          since_step_r[c] <= since_step_r[c] + 1'b1;
        end
      end
      if (cfg_changed) begin
        cfg_age_r <= '0;
      end else if (cfg_age_r != '1) begin
        cfg_age_r <= cfg_age_r + 1'b1;
      end
      hold_prev_r     <= i_cfg.hold;
      interval_prev_r <= i_cfg.release_interval;
    end
  end

  blocked_t [NC-1:0] blocked_expect_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blocked_expect_r <= '0;
    end else begin
      for (int c = 0; c < NC; c++) begin
        blocked_expect_r[c] <= o_blocked[c] + blocked_t'(blocked_r[c]);
      end
    end
  end

  a_off_open :
  assert property ((state_r == DPC_OFF) |-> (o_issue_en == '1) && (level_r == '0));

  a_state_legal :
  assert property ((state_r == DPC_OFF) || (state_r == DPC_ON) || (state_r == DPC_DRAIN));

  for (genvar c = 0; c < NC; c++) begin : g_cluster_checks
    a_level_range :
    assert property (level_r[c] <= level_t'(LEVEL_MAX));

    a_not_below_target :
    assert property (level_nxt[c] >= target[c]);

    a_fall_step :
    assert property (fall[c] |-> (level_r[c] - level_nxt[c]) <= i_cfg.release_step);

    a_fall_after_hold :
    assert property (fall[c] |-> (hold_r[c] == '0) && (gap_r[c] == '0));

    a_fall_timing :
    assert property (fall[c] && !cfg_changed && (cfg_age_r > quiet_r[c] + 1'b1) |->
        (quiet_r[c] >= hold_need) && (since_step_r[c] >= gap_need));

    a_blocked_count :
    assert property (o_blocked[c] == blocked_expect_r[c]);
  end
`endif

endmodule
