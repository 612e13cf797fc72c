// =============================================================================
// fv_dpc_release.sv : throttle attack, hold and release properties
// =============================================================================

module fv_dpc_release
  import mrm_dpc_pkg::*;
  import mrm_dpc_reg_pkg::*;
#(
    parameter int NC = 2
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input thr_cfg_t          i_cfg,
    input sev_t     [NC-1:0] i_cluster_sev,
    input level_t   [NC-1:0] i_cap_level,
    input logic              i_alert
);

  localparam int AGE_W = HOLD_W + 2;

  typedef logic [AGE_W-1:0] age_t;
  typedef logic [HOLD_W-1:0] hold_t;
  typedef logic [INTERVAL_CNT_W-1:0] gap_t;

  dpc_state_e          state;
  logic                alert_set;
  level_t     [NC-1:0] level;
  logic       [NC-1:0] issue_en;
  blocked_t   [NC-1:0] blocked;

  mrm_dpc_throttle #(
      .NC(NC)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_cluster_sev(i_cluster_sev),
      .i_cap_level  (i_cap_level),
      .i_alert      (i_alert),
      .o_state      (state),
      .o_alert_set  (alert_set),
      .o_level      (level),
      .o_issue_en   (issue_en),
      .o_blocked    (blocked)
  );

  // ---------------------------------------------------------------------------
  // Target by the rules of the specification
  // ---------------------------------------------------------------------------
  level_t [NC-1:0] target;
  level_t [NC-1:0] droop;

  function automatic level_t larger(input level_t a, input level_t b);
    return (a > b) ? a : b;
  endfunction

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      unique case (i_cluster_sev[c])
        2'd0: droop[c] = '0;
        2'd1: droop[c] = i_cfg.lvl1;
        2'd2: droop[c] = i_cfg.lvl2;
        default: droop[c] = i_cfg.lvl3;
      endcase
      if (state == DPC_ON) begin
        target[c] = larger(larger(droop[c], i_cap_level[c]), i_cfg.floor_level[c]);
        if (i_alert && i_cfg.alert_en) begin
          target[c] = larger(target[c], i_cfg.alert_level);
        end
      end else if (state == DPC_DRAIN) begin
        target[c] = droop[c];
      end else begin
        target[c] = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Previous cycle, and the release clocks kept from the outside
  // ---------------------------------------------------------------------------
  // quiet_r counts the edges since the last attack and since_fall those since
  // the last fall, which shows one cycle after its edge. Both are trusted only
  // while HOLD and RELEASE keep the values that they had at the attack
  // (changed_r low).
  logic            live_r;
  level_t [NC-1:0] level_q;
  level_t [NC-1:0] target_q;
  level_t          step_q;
  age_t   [NC-1:0] quiet_r;
  age_t   [NC-1:0] since_fall_r;
  age_t   [NC-1:0] since_fall;
  logic   [NC-1:0] attacked_r;
  logic   [NC-1:0] fell_r;
  logic   [NC-1:0] fell;
  logic   [NC-1:0] changed_r;
  hold_t  [NC-1:0] hold_ref_r;
  gap_t   [NC-1:0] interval_ref_r;
  logic   [NC-1:0] attack;
  logic   [NC-1:0] fall;
  logic   [NC-1:0] cfg_same;
  logic   [NC-1:0] checked;
  logic   [NC-1:0] checked_r;
  logic   [NC-1:0] due;
  logic   [NC-1:0] due_r;
  age_t   [NC-1:0] first_due;
  age_t   [NC-1:0] next_due;

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      attack[c] = target[c] >= level[c];
      fall[c] = live_r && (level[c] < level_q[c]);
      fell[c] = fall[c] || fell_r[c];
      since_fall[c] = fall[c] ? '0 : since_fall_r[c];
      cfg_same[c] = (i_cfg.hold == hold_ref_r[c]) && (i_cfg.release_interval == interval_ref_r[c]);

      // A fall is due HOLD plus one interval after the attack, then at every
      // interval, while the target stays below the level
      first_due[c] = age_t'(hold_ref_r[c]) + age_t'(interval_ref_r[c]) - 1'b1;
      next_due[c] = age_t'(interval_ref_r[c]) - 1'b1;
      due[c] = fell[c] ? (since_fall[c] == next_due[c]) : (quiet_r[c] == first_due[c]);
      checked[c] = i_rst_n && live_r && attacked_r[c] && !changed_r[c] && cfg_same[c] && !attack[c];
    end
  end

  always_ff @(posedge i_clk) begin
    live_r    <= i_rst_n;
    level_q   <= level;
    target_q  <= target;
    step_q    <= i_cfg.release_step;
    checked_r <= checked;
    due_r     <= due;
    for (int c = 0; c < NC; c++) begin
      since_fall_r[c] <= (since_fall[c] == '1) ? since_fall[c] : since_fall[c] + 1'b1;
      if (!i_rst_n) begin
        attacked_r[c] <= 1'b0;
      end else if (attack[c]) begin
        attacked_r[c]     <= 1'b1;
        quiet_r[c]        <= '0;
        fell_r[c]         <= 1'b0;
        changed_r[c]      <= 1'b0;
        hold_ref_r[c]     <= i_cfg.hold;
        interval_ref_r[c] <= i_cfg.release_interval;
      end else begin
        quiet_r[c]   <= (quiet_r[c] == '1) ? quiet_r[c] : quiet_r[c] + 1'b1;
        fell_r[c]    <= fell[c];
        changed_r[c] <= changed_r[c] || !cfg_same[c];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // Each check looks back at the cycle that the last edge ended
  logic [NC-1:0] rise_ok;
  logic [NC-1:0] floor_ok;
  logic [NC-1:0] step_ok;
  logic [NC-1:0] timing_ok;
  logic [NC-1:0] helper_ok;

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      rise_ok[c] = !live_r || (target_q[c] < level_q[c]) || (level[c] == target_q[c]);
      floor_ok[c] = !live_r || (level[c] >= target_q[c]);
      step_ok[c] = !fall[c] ||
          ((level_q[c] > step_q) && (level[c] == larger(level_q[c] - step_q, target_q[c]))) ||
          ((level_q[c] <= step_q) && (level[c] == target_q[c]));
      timing_ok[c] = !checked_r[c] || (fall[c] == due_r[c]);

      // The hold and interval counters of the cluster follow the clocks above
      helper_ok[c] = (level[c] <= level_t'(LEVEL_MAX)) &&
          (live_r || (level[c] == '0 && u_dut.hold_r[c] == '0 && u_dut.gap_r[c] == '0)) &&
          (!live_r || (level[c] == '0) || attacked_r[c]);
      if (live_r && attacked_r[c] && !changed_r[c]) begin
        helper_ok[c] = helper_ok[c] && (interval_ref_r[c] != '0);
        if (fell[c]) begin
          helper_ok[c] = helper_ok[c] && (u_dut.hold_r[c] == '0) &&
              (age_t'(u_dut.gap_r[c]) + since_fall[c] == next_due[c]) &&
              (since_fall[c] <= next_due[c]);
        end else if (quiet_r[c] <= age_t'(hold_ref_r[c])) begin
          helper_ok[c] = helper_ok[c] &&
              (age_t'(u_dut.hold_r[c]) + quiet_r[c] == age_t'(hold_ref_r[c])) &&
              (u_dut.gap_r[c] == interval_ref_r[c] - 1'b1);
        end else begin
          helper_ok[c] = helper_ok[c] && (u_dut.hold_r[c] == '0) &&
              (age_t'(u_dut.gap_r[c]) + quiet_r[c] == first_due[c]) &&
              (quiet_r[c] <= first_due[c]);
        end
      end
    end
  end

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // Field ranges that the register file enforces
  always_comb begin
    assume (i_cfg.release_step != '0 && i_cfg.release_step <= level_t'(LEVEL_MAX));
    assume (i_cfg.release_interval != '0);
    assume (i_cfg.lvl1 <= level_t'(LEVEL_MAX) && i_cfg.lvl2 <= level_t'(LEVEL_MAX));
    assume (i_cfg.lvl3 <= level_t'(LEVEL_MAX) && i_cfg.alert_level <= level_t'(LEVEL_MAX));
    for (int c = 0; c < NC; c++) begin
      assume (i_cfg.floor_level[c] <= level_t'(LEVEL_MAX));
      assume (i_cap_level[c] <= level_t'(LEVEL_MAX));
    end
  end

  a_rise :
  assert property (@(posedge i_clk) init_r || (&rise_ok));
  a_not_below :
  assert property (@(posedge i_clk) init_r || (&floor_ok));
  a_step :
  assert property (@(posedge i_clk) init_r || (&step_ok));
  a_timing :
  assert property (@(posedge i_clk) init_r || (&timing_ok));
  // Controls leave the helper out, so that a property shows the fault
`ifndef FORMAL_NO_HELPER
  a_helper :
  assert property (@(posedge i_clk) init_r || (&helper_ok));
`endif
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  int unsigned fails[5];
  int unsigned hits [5];

  for (genvar c = 0; c < NC; c++) begin : g_cluster
    a_rise :
    assert property (i_rst_n && target[c] >= level[c] |=> level[c] == target_q[c])
    else fails[0]++;
    a_not_below :
    assert property (i_rst_n |=> level[c] >= target_q[c])
    else fails[1]++;
    a_step :
    assert property (fall[c] |-> step_ok[c])
    else fails[2]++;
    a_timing :
    assert property (timing_ok[c])
    else fails[3]++;
    a_helper :
    assert property (helper_ok[c])
    else fails[4]++;
  end

  // Attempts of each property, for the summary of the run
  always @(posedge i_clk) begin
    for (int c = 0; c < NC; c++) begin
      hits[0] += 32'(live_r && target_q[c] > level_q[c]);
      hits[1] += 32'(live_r && target_q[c] < level_q[c] && target_q[c] != '0);
      hits[2] += 32'(fall[c]);
      hits[3] += 32'(checked_r[c] && due_r[c]);
      hits[4] += 32'(live_r && attacked_r[c] && !changed_r[c] && fell_r[c]);
    end
  end
`endif

endmodule
