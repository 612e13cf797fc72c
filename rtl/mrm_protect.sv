// =============================================================================
// mrm_protect.sv : overcurrent, voltage limits, stage faults and causes
// =============================================================================

module mrm_protect
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  cfg_t                   i_cfg,
    // Raw IMON for overcurrent
    input  logic         [NPH-1:0] i_imon_valid,
    input  imon_t        [NPH-1:0] i_imon_data,
    // Voltages
    input  logic                   i_err_valid,
    input  verr_t                  i_err_raw,
    input  logic                   i_vinf_valid,
    input  vinf_t                  i_vinf,
    // Power stages and phase manager
    input  logic         [NPH-1:0] i_ready_sync,
    input  logic         [NPH-1:0] i_fault_sync,
    input  logic         [NPH-1:0] i_phase_en,
    input  loop_state_e            i_loop_state,
    input  logic         [NPH-1:0] i_period_start,
    input  logic         [NPH-1:0] i_truncated,
    input  logic         [NPH-1:0] i_switching,
    input  logic         [NPH-1:0] i_phase_on,
    // Compensator
    input  logic                   i_accept,
    output logic                   o_trunc_flag,
    input  logic                   i_ss_timeout,
    input  logic         [NPH-1:0] i_evt_wake_timeout,
    input  logic         [NPH-1:0] i_evt_ready_stuck,
    input  logic         [NPH-1:0] i_evt_ready_lost,
    // Register file
    input  rail_cause_t            i_rail_cause_clr,
    input  phase_cause_t [NPH-1:0] i_phase_cause_clr,
    output rail_cause_t            o_rail_cause,
    output phase_cause_t [NPH-1:0] o_phase_cause,
    output logic                   o_rail_trip,
    // Responses
    output logic         [NPH-1:0] o_truncate,
    output logic         [NPH-1:0] o_oc_hold,
    output logic         [NPH-1:0] o_drive_ok,
    output logic         [NPH-1:0] o_force_low,
    output logic         [NPH-1:0] o_usable,
    output logic                   o_rail_run,
    output logic                   o_vin_uv
);

  localparam int COUNT_W = 8;
  localparam int VINUV_W = VINF_W + 1;
  localparam int OV_W = VERR_W + 2;
  localparam int OV_MARGIN = 20;
  localparam int OV_CEILING = 510;

  typedef logic [COUNT_W-1:0] count_t;

  // Each unit takes the whole configuration
  logic cfg_unused;
  assign cfg_unused = ^i_cfg;

  // ---------------------------------------------------------------------------
  // Overcurrent compare
  // ---------------------------------------------------------------------------
  logic [NPH-1:0] oc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oc_r <= '0;
    end else begin
      for (int p = 0; p < NPH; p++) begin
        if (i_imon_valid[p]) begin
          oc_r[p] <= i_imon_data[p] >= i_cfg.oc_limit[p];
        end
      end
    end
  end

  assign o_truncate = oc_r;
  assign o_oc_hold  = oc_r;

  // ---------------------------------------------------------------------------
  // Consecutive truncated periods
  // ---------------------------------------------------------------------------
  count_t [NPH-1:0] trunc_count_r;
  count_t [NPH-1:0] trunc_count_nxt;
  logic   [NPH-1:0] trunc_seen_r;
  logic   [NPH-1:0] trunc_seen_nxt;
  logic   [NPH-1:0] oc_trip;

  // A truncation reported in the cycle of a period start is counted for the
  // period that starts, so that a period skipped at its start counts once. The
  // count restarts after a trip so that a cleared cause does not latch again.
  always_comb begin
    for (int p = 0; p < NPH; p++) begin
      trunc_count_nxt[p] = (i_period_start[p] && !trunc_seen_r[p]) ? '0 : trunc_count_r[p];
      trunc_seen_nxt[p]  = trunc_seen_r[p] && !i_period_start[p];
      oc_trip[p]         = 1'b0;

      if (i_truncated[p] && !trunc_seen_nxt[p]) begin
        trunc_seen_nxt[p] = 1'b1;
        if (trunc_count_nxt[p] != '1) begin
          trunc_count_nxt[p] = trunc_count_nxt[p] + 1'b1;
        end
        if ((i_cfg.oc_count != '0) && (trunc_count_nxt[p] >= i_cfg.oc_count)) begin
          oc_trip[p]         = 1'b1;
          trunc_count_nxt[p] = '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trunc_count_r <= '0;
      trunc_seen_r  <= '0;
    end else begin
      trunc_count_r <= trunc_count_nxt;
      trunc_seen_r  <= trunc_seen_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Truncation flag of each accepted sample
  // ---------------------------------------------------------------------------
  logic [NPH-1:0] trunc_run_r;
  logic [NPH-1:0] trunc_run_nxt;
  logic [NPH-1:0] limited;
  logic           trunc_flag_r;

  // A run ends at a period start after a period without truncation, the
  // same condition that restarts the count
  always_comb begin
    for (int p = 0; p < NPH; p++) begin
      trunc_run_nxt[p] = trunc_run_r[p];
      if (i_period_start[p] && !trunc_seen_r[p]) begin
        trunc_run_nxt[p] = 1'b0;
      end
      if (i_truncated[p]) begin
        trunc_run_nxt[p] = 1'b1;
      end
      if (!i_switching[p]) begin
        trunc_run_nxt[p] = 1'b0;
      end
    end
  end

  // Only phases ON at full weight decide the flag, so that one phase held by
  // its own limit does not freeze a loop that the others still serve
  assign limited = trunc_run_r | i_truncated;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trunc_run_r  <= '0;
      trunc_flag_r <= 1'b0;
    end else begin
      trunc_run_r <= trunc_run_nxt;
      if (i_accept) begin
        trunc_flag_r <= (i_phase_on != '0) && ((i_phase_on & ~limited) == '0);
      end
    end
  end

  assign o_trunc_flag = trunc_flag_r;

  // ---------------------------------------------------------------------------
  // Phase causes
  // ---------------------------------------------------------------------------
  phase_cause_t [NPH-1:0] phase_cause_r;
  phase_cause_t [NPH-1:0] phase_set;
  logic         [NPH-1:0] phase_fault;

  always_comb begin
    for (int p = 0; p < NPH; p++) begin
      phase_set[p].overcurrent  = oc_trip[p];
      phase_set[p].stage_fault  = i_fault_sync[p] && i_cfg.populated[p];
      phase_set[p].ready_lost   = i_evt_ready_lost[p];
      phase_set[p].wake_timeout = i_evt_wake_timeout[p];
      phase_set[p].ready_stuck  = i_evt_ready_stuck[p];
      phase_fault[p]            = |phase_cause_r[p];
    end
  end

  // Set wins over a clear in the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_cause_r <= '0;
    end else begin
      phase_cause_r <= (phase_cause_r & ~i_phase_cause_clr) | phase_set;
    end
  end

  assign o_phase_cause = phase_cause_r;
  assign o_usable      = i_cfg.populated & ~phase_fault;

  // ---------------------------------------------------------------------------
  // Output voltage limits
  // ---------------------------------------------------------------------------
  count_t ov_count_r;
  count_t ov_count_nxt;
  count_t uv_count_r;
  count_t uv_count_nxt;
  count_t ov_need;
  count_t uv_need;
  logic   ov_above_r;
  logic   err_above;
  logic   err_below;

  // Soft start may hold a pre-biased output, so its OV threshold starts from
  // the first sample seen after the loop leaves OFF
  typedef logic signed [OV_W-1:0] ov_t;

  logic prebias_seen_r;
  ov_t  ov_soft_r;
  ov_t  ov_base;
  ov_t  ov_lift;
  ov_t  ov_soft_new;
  logic err_over;

  assign ov_base = ov_t'(i_cfg.ov_th);
  assign ov_lift = ov_t'(i_err_raw) + ov_t'(OV_MARGIN);
  assign ov_soft_new = (ov_lift > ov_base) ?
      ((ov_lift > ov_t'(OV_CEILING)) ? ov_t'(OV_CEILING) : ov_lift) :
      ((ov_base > ov_t'(OV_CEILING)) ? ov_t'(OV_CEILING) : ov_base);

  // The first sample lies 20 below its own threshold unless that threshold is
  // held at the ceiling, so it needs no compare against the new value.
  always_comb begin
    err_over = ov_t'(i_err_raw) > ov_base;
    if (i_loop_state != LOOP_CLOSED) begin
      err_over = prebias_seen_r ? (ov_t'(i_err_raw) > ov_soft_r) :
          (ov_t'(i_err_raw) > ov_t'(OV_CEILING));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prebias_seen_r <= 1'b0;
      ov_soft_r      <= '0;
    end else if (i_loop_state == LOOP_OFF) begin
      prebias_seen_r <= 1'b0;
    end else if (i_err_valid && !prebias_seen_r) begin
      prebias_seen_r <= 1'b1;
      ov_soft_r      <= ov_soft_new;
    end
  end

  assign err_above = $signed(i_err_raw) > $signed(i_cfg.ov_th);
  assign err_below = $signed(i_err_raw) < $signed(i_cfg.uv_th);
  assign ov_need   = (i_cfg.ov_count == '0) ? count_t'(1) : i_cfg.ov_count;
  assign uv_need   = (i_cfg.uv_count == '0) ? count_t'(1) : i_cfg.uv_count;

  // Undervoltage runs count only while the loop is closed, and overvoltage
  // runs outside OFF
  always_comb begin
    ov_count_nxt = ov_count_r;
    uv_count_nxt = uv_count_r;

    if (i_err_valid) begin
      if (!err_over || (i_loop_state == LOOP_OFF)) begin
        ov_count_nxt = '0;
      end else if (ov_count_r != '1) begin
        ov_count_nxt = ov_count_r + 1'b1;
      end
      if (!err_below) begin
        uv_count_nxt = '0;
      end else if (uv_count_r != '1) begin
        uv_count_nxt = uv_count_r + 1'b1;
      end
    end

    if (i_loop_state != LOOP_CLOSED) begin
      uv_count_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ov_count_r <= '0;
      uv_count_r <= '0;
      ov_above_r <= 1'b0;
    end else begin
      ov_count_r <= ov_count_nxt;
      uv_count_r <= uv_count_nxt;
      if (i_err_valid) begin
        ov_above_r <= err_above;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Vin undervoltage flag
  // ---------------------------------------------------------------------------
  logic               vin_uv_r;
  logic [VINUV_W-1:0] vin_release;

  assign vin_release = {1'b0, i_cfg.vinuv_th} + {1'b0, i_cfg.vinuv_hyst};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vin_uv_r <= 1'b1;
    end else if (i_vinf_valid) begin
      if (i_vinf < i_cfg.vinuv_th) begin
        vin_uv_r <= 1'b1;
      end else if ({1'b0, i_vinf} >= vin_release) begin
        vin_uv_r <= 1'b0;
      end
    end
  end

  assign o_vin_uv = vin_uv_r;

  // ---------------------------------------------------------------------------
  // Rail causes
  // ---------------------------------------------------------------------------
  rail_cause_t rail_cause_r;
  rail_cause_t rail_cond;
  rail_cause_t rail_set;
  logic        rail_trip_r;

  always_comb begin
    rail_cond.ov         = ov_count_nxt >= ov_need;
    rail_cond.uv         = uv_count_nxt >= uv_need;
    rail_cond.vin_uv     = vin_uv_r;
    rail_cond.no_phase   = o_usable == '0;
    rail_cond.ss_timeout = i_ss_timeout;
    rail_set             = i_cfg.rail_en ? rail_cond : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rail_cause_r <= '0;
      rail_trip_r  <= 1'b0;
    end else begin
      rail_cause_r <= (rail_cause_r & ~i_rail_cause_clr) | rail_set;
      rail_trip_r  <= (rail_set & ~rail_cause_r) != '0;
    end
  end

  assign o_rail_cause = rail_cause_r;
  assign o_rail_trip = rail_trip_r;
  // A condition that would latch a cause in the next cycle keeps the rail
  // stopped at once, so that a restart inside the Vin hysteresis band or with
  // no usable phase never runs for a cycle
  assign o_rail_run = i_cfg.rail_en && (rail_cause_r == '0) && !rail_cond.vin_uv &&
      !rail_cond.no_phase;

  // ---------------------------------------------------------------------------
  // Drive permissions
  // ---------------------------------------------------------------------------
  // Ready is used straight from the synchronizer so that a phase leaves TRI
  // only after ready was high in the cycle before.
  assign o_drive_ok = {NPH{o_rail_run}} & i_phase_en & i_ready_sync & ~phase_fault;
  assign o_force_low = {NPH{rail_cause_r.ov && ov_above_r}} & i_phase_en & i_ready_sync &
      ~phase_fault;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_trunc_flag_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_accept |=> $stable(o_trunc_flag));
  a_trunc_flag_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_accept && (i_phase_on != '0) && ((i_phase_on & ~i_truncated) == '0) |=> o_trunc_flag);
  a_ov_quiet_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_err_valid && (i_loop_state == LOOP_OFF) |=> (ov_count_r == '0));
  a_ov_soft_ceiling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      prebias_seen_r |-> (ov_soft_r <= ov_t'(OV_CEILING)) && (ov_soft_r >= ov_t'(-(1 <<< (VERR_W - 1)))));
  a_trunc_flag_needs_on :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_accept && (i_phase_on == '0) |=> !o_trunc_flag);

  a_drive_needs_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_drive_ok != '0) |-> o_rail_run);

  a_drive_no_fault :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_drive_ok & phase_fault) == '0);

  a_run_no_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rail_run |-> (o_rail_cause == '0));

  a_trip_has_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rail_trip |-> (o_rail_cause != '0));

  a_latch_needs_rail_en :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_cfg.rail_en |=> ((o_rail_cause & ~$past(
      o_rail_cause
  )) == '0));

  a_force_low_needs_ov :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_force_low != '0) |-> o_rail_cause.ov);

  a_force_low_no_drive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_force_low & o_drive_ok) == '0);

  for (genvar p = 0; p < NPH; p++) begin : g_phase_check
    a_oc_after_strobe :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_imon_valid[p] |=> (o_truncate[p] == ($past(
        i_imon_data[p]
    ) >= $past(
        i_cfg.oc_limit[p]
    ))));

    a_trunc_run_switching :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_switching[p] |=> !trunc_run_r[p]);

    a_oc_count_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_cfg.oc_count == '0) |-> !oc_trip[p]);
  end
`endif

endmodule
