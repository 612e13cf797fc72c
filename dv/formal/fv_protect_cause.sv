// =============================================================================
// fv_protect_cause.sv : protection causes latch, hold and clear
// =============================================================================

module fv_protect_cause
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input cfg_t                   i_cfg,
    input logic         [NPH-1:0] i_imon_valid,
    input imon_t        [NPH-1:0] i_imon_data,
    input logic                   i_err_valid,
    input verr_t                  i_err_raw,
    input logic                   i_vinf_valid,
    input vinf_t                  i_vinf,
    input logic         [NPH-1:0] i_ready_sync,
    input logic         [NPH-1:0] i_fault_sync,
    input logic         [NPH-1:0] i_phase_en,
    input loop_state_e            i_loop_state,
    input logic         [NPH-1:0] i_period_start,
    input logic         [NPH-1:0] i_truncated,
    input logic         [NPH-1:0] i_switching,
    input logic         [NPH-1:0] i_phase_on,
    input logic                   i_accept,
    input logic                   i_ss_timeout,
    input logic         [NPH-1:0] i_evt_wake_timeout,
    input logic         [NPH-1:0] i_evt_ready_stuck,
    input logic         [NPH-1:0] i_evt_ready_lost,
    input rail_cause_t            i_rail_cause_clr,
    input phase_cause_t [NPH-1:0] i_phase_cause_clr
);

  localparam int CAUSES = RAIL_CAUSE_W + NPH * PHASE_CAUSE_W;
  localparam int COUNT_W = 8;
  localparam int ACCEPT_GAP = 23;
  localparam int GAP_W = 5;
  localparam int OV_MARGIN = 20;
  localparam int OV_CEILING = 510;

  typedef logic [CAUSES-1:0] cause_vec_t;

  rail_cause_t            rail_cause;
  phase_cause_t [NPH-1:0] phase_cause;
  logic                   rail_trip;
  logic         [NPH-1:0] truncate;
  logic         [NPH-1:0] oc_hold;
  logic         [NPH-1:0] drive_ok;
  logic         [NPH-1:0] force_low;
  logic         [NPH-1:0] usable;
  logic                   rail_run;
  logic                   vin_uv;
  logic                   trunc_flag;

  mrm_protect u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_imon_valid      (i_imon_valid),
      .i_imon_data       (i_imon_data),
      .i_err_valid       (i_err_valid),
      .i_err_raw         (i_err_raw),
      .i_vinf_valid      (i_vinf_valid),
      .i_vinf            (i_vinf),
      .i_ready_sync      (i_ready_sync),
      .i_fault_sync      (i_fault_sync),
      .i_phase_en        (i_phase_en),
      .i_loop_state      (i_loop_state),
      .i_period_start    (i_period_start),
      .i_truncated       (i_truncated),
      .i_switching       (i_switching),
      .i_phase_on        (i_phase_on),
      .i_accept          (i_accept),
      .o_trunc_flag      (trunc_flag),
      .i_ss_timeout      (i_ss_timeout),
      .i_evt_wake_timeout(i_evt_wake_timeout),
      .i_evt_ready_stuck (i_evt_ready_stuck),
      .i_evt_ready_lost  (i_evt_ready_lost),
      .i_rail_cause_clr  (i_rail_cause_clr),
      .i_phase_cause_clr (i_phase_cause_clr),
      .o_rail_cause      (rail_cause),
      .o_phase_cause     (phase_cause),
      .o_rail_trip       (rail_trip),
      .o_truncate        (truncate),
      .o_oc_hold         (oc_hold),
      .o_drive_ok        (drive_ok),
      .o_force_low       (force_low),
      .o_usable          (usable),
      .o_rail_run        (rail_run),
      .o_vin_uv          (vin_uv)
  );

  // ---------------------------------------------------------------------------
  // Overcurrent runs of truncated periods
  // ---------------------------------------------------------------------------
  logic [NPH-1:0][COUNT_W-1:0] run_r;
  logic [NPH-1:0]              seen_r;
  logic [NPH-1:0][COUNT_W-1:0] run_nxt;
  logic [NPH-1:0]              seen_nxt;
  logic [NPH-1:0]              oc_event;

  always_comb begin
    for (int p = 0; p < NPH; p++) begin
      run_nxt[p]  = run_r[p];
      seen_nxt[p] = seen_r[p];
      oc_event[p] = 1'b0;
      if (i_period_start[p]) begin
        seen_nxt[p] = 1'b0;
        if (!seen_r[p]) begin
          run_nxt[p] = '0;
        end
      end
      if (i_truncated[p] && !seen_nxt[p]) begin
        seen_nxt[p] = 1'b1;
        run_nxt[p]  = (run_nxt[p] == '1) ? run_nxt[p] : run_nxt[p] + 1'b1;
        if (i_cfg.oc_count != '0 && run_nxt[p] >= i_cfg.oc_count) begin
          oc_event[p] = 1'b1;
          run_nxt[p]  = '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r  <= '0;
      seen_r <= '0;
    end else begin
      run_r  <= run_nxt;
      seen_r <= seen_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Truncation run flags and the flag of each accepted sample
  // ---------------------------------------------------------------------------
  logic [NPH-1:0] trunc_run_r;
  logic [NPH-1:0] trunc_run_nxt;
  logic           trunc_flag_r;
  logic           trunc_flag_nxt;

  always_comb begin
    for (int p = 0; p < NPH; p++) begin
      trunc_run_nxt[p] = trunc_run_r[p];
      if (i_period_start[p] && !seen_r[p] && !i_truncated[p]) begin
        trunc_run_nxt[p] = 1'b0;
      end
      if (i_truncated[p]) begin
        trunc_run_nxt[p] = 1'b1;
      end
      if (!i_switching[p]) begin
        trunc_run_nxt[p] = 1'b0;
      end
    end

    trunc_flag_nxt = trunc_flag_r;
    if (i_accept) begin
      trunc_flag_nxt = (i_phase_on != '0);
      for (int p = 0; p < NPH; p++) begin
        if (i_phase_on[p] && !trunc_run_r[p] && !i_truncated[p]) begin
          trunc_flag_nxt = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trunc_run_r  <= '0;
      trunc_flag_r <= 1'b0;
    end else begin
      trunc_run_r  <= trunc_run_nxt;
      trunc_flag_r <= trunc_flag_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Overvoltage run
  // ---------------------------------------------------------------------------
  // Outside CLOSED the threshold follows the pre-bias level e0 of the first
  // sample after OFF, and that first sample is held against it too
  logic               prebias_r;
  int                 prebias_th_r;
  logic [COUNT_W-1:0] ov_run_r;
  logic [COUNT_W-1:0] ov_run_nxt;
  int                 ov_th_now;
  int                 ov_th_first;
  logic               ov_sample;

  always_comb begin
    ov_th_first = int'($signed(i_err_raw)) + OV_MARGIN;
    if (ov_th_first < int'($signed(i_cfg.ov_th))) begin
      ov_th_first = int'($signed(i_cfg.ov_th));
    end
    if (ov_th_first > OV_CEILING) begin
      ov_th_first = OV_CEILING;
    end

    ov_th_now = prebias_r ? prebias_th_r : ov_th_first;
    if (i_loop_state == LOOP_CLOSED) begin
      ov_th_now = int'($signed(i_cfg.ov_th));
    end
    ov_sample  = int'($signed(i_err_raw)) > ov_th_now;

    ov_run_nxt = ov_run_r;
    if (i_err_valid) begin
      if (!ov_sample || (i_loop_state == LOOP_OFF)) begin
        ov_run_nxt = '0;
      end else if (ov_run_r != '1) begin
        ov_run_nxt = ov_run_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prebias_r    <= 1'b0;
      prebias_th_r <= 0;
      ov_run_r     <= '0;
    end else begin
      ov_run_r <= ov_run_nxt;
      if (i_loop_state == LOOP_OFF) begin
        prebias_r <= 1'b0;
      end else if (i_err_valid && !prebias_r) begin
        prebias_r    <= 1'b1;
        prebias_th_r <= ov_th_first;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Vin undervoltage flag
  // ---------------------------------------------------------------------------
  logic vin_low_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vin_low_r <= 1'b1;
    end else if (i_vinf_valid) begin
      if (i_vinf < i_cfg.vinuv_th) begin
        vin_low_r <= 1'b1;
      end else if (32'(i_vinf) >= 32'(i_cfg.vinuv_th) + 32'(i_cfg.vinuv_hyst)) begin
        vin_low_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Events, clears and causes as one vector
  // ---------------------------------------------------------------------------
  // The UV run is taken from the unit's own sample counter
  rail_cause_t            rail_event;
  phase_cause_t [NPH-1:0] phase_event;
  logic         [NPH-1:0] usable_spec;

  always_comb begin
    for (int p = 0; p < NPH; p++) begin
      usable_spec[p]              = i_cfg.populated[p] && (phase_cause[p] == '0);
      phase_event[p].overcurrent  = oc_event[p];
      phase_event[p].stage_fault  = i_fault_sync[p] && i_cfg.populated[p];
      phase_event[p].ready_lost   = i_evt_ready_lost[p];
      phase_event[p].wake_timeout = i_evt_wake_timeout[p];
      phase_event[p].ready_stuck  = i_evt_ready_stuck[p];
    end
    rail_event.ov         = ov_run_nxt >= ((i_cfg.ov_count == '0) ? 8'd1 : i_cfg.ov_count);
    rail_event.uv         = u_dut.rail_cond.uv;
    rail_event.vin_uv     = vin_low_r;
    rail_event.no_phase   = (usable_spec == '0);
    rail_event.ss_timeout = i_ss_timeout;
    if (!i_cfg.rail_en) begin
      rail_event = '0;
    end
  end

  cause_vec_t cause;
  cause_vec_t event_now;
  cause_vec_t clear;
  cause_vec_t cause_r;
  cause_vec_t event_r;
  cause_vec_t clear_r;
  logic       run_prev_r;

  assign cause     = {rail_cause, phase_cause};
  assign event_now = {rail_event, phase_event};
  assign clear     = {i_rail_cause_clr, i_phase_cause_clr};

  always_ff @(posedge i_clk) begin
    cause_r    <= cause;
    event_r    <= event_now;
    clear_r    <= clear;
    run_prev_r <= i_rst_n;
  end

  // ---------------------------------------------------------------------------
  // Input rules
  // ---------------------------------------------------------------------------
  // Samples are accepted at least 24 cycles apart, and the soft-start timeout
  // comes only in the cycle after an accept outside OFF and CLOSED
  logic [GAP_W-1:0] accept_gap_r;
  logic             accept_soft_r;
  logic             loop_state_ok;
  logic             accept_ok;
  logic             timeout_ok;

  assign loop_state_ok = i_loop_state inside {LOOP_OFF, LOOP_WAIT, LOOP_SS, LOOP_CLOSED, LOOP_SS_CLOSED};
  assign accept_ok = !i_accept || (accept_gap_r >= GAP_W'(ACCEPT_GAP));
  assign timeout_ok = !i_ss_timeout || accept_soft_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_gap_r  <= GAP_W'(ACCEPT_GAP);
      accept_soft_r <= 1'b0;
    end else begin
      if (i_accept) begin
        accept_gap_r <= '0;
      end else if (accept_gap_r < GAP_W'(ACCEPT_GAP)) begin
        accept_gap_r <= accept_gap_r + 1'b1;
      end
      accept_soft_r <= i_accept && (i_loop_state != LOOP_OFF) && (i_loop_state != LOOP_CLOSED);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic hold_ok;
  logic keep_ok;
  logic latch_ok;
  logic clear_ok;
  logic trunc_ok;
  logic helper_ok;

  assign hold_ok = !run_prev_r || ((cause_r & ~clear_r & ~cause) == '0);
  assign keep_ok = !run_prev_r || ((event_r & clear_r & ~cause) == '0);
  assign latch_ok = !run_prev_r || ((event_r & ~cause) == '0);
  assign clear_ok = !run_prev_r || ((cause & ~((cause_r & ~clear_r) | event_r)) == '0);
  assign trunc_ok = (trunc_flag == trunc_flag_r);
  assign helper_ok = (usable == usable_spec) && (vin_uv == vin_low_r) &&
                     (u_dut.trunc_count_r == run_r) && (u_dut.trunc_seen_r == seen_r) &&
                     (u_dut.trunc_run_r == trunc_run_r) && (u_dut.ov_count_r == ov_run_r) &&
                     (u_dut.prebias_seen_r == prebias_r) &&
                     (!prebias_r || (int'(u_dut.ov_soft_r) == prebias_th_r));

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    assume (loop_state_ok);
    assume (accept_ok);
    assume (timeout_ok);
  end

  a_hold :
  assert property (@(posedge i_clk) init_r || hold_ok);
  a_keep :
  assert property (@(posedge i_clk) init_r || keep_ok);
  a_latch :
  assert property (@(posedge i_clk) init_r || latch_ok);
  a_clear :
  assert property (@(posedge i_clk) init_r || clear_ok);
  a_trunc_flag :
  assert property (@(posedge i_clk) init_r || trunc_ok);
  a_helper :
  assert property (@(posedge i_clk) init_r || !i_rst_n || helper_ok);
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  int unsigned fails    [     6];
  int unsigned hits     [     6];
  int unsigned keep_hits[CAUSES];

  for (genvar b = 0; b < CAUSES; b++) begin : g_cause
    a_hold :
    assert property (cause[b] && !clear[b] |=> cause[b])
    else fails[0]++;
    a_keep :
    assert property (event_now[b] && clear[b] |=> cause[b])
    else fails[1]++;
    a_latch :
    assert property (event_now[b] |=> cause[b])
    else fails[2]++;
    a_clear :
    assert property (!event_now[b] && (clear[b] || !cause[b]) |=> !cause[b])
    else fails[3]++;
  end

  a_helper :
  assert property (helper_ok)
  else fails[4]++;
  a_trunc_flag :
  assert property (trunc_ok)
  else fails[5]++;

  // Attempts of each property, for the summary of the run
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      hits[0] += 32'($countones(cause & ~clear));
      hits[1] += 32'($countones(event_now & clear));
      hits[2] += 32'($countones(event_now));
      hits[3] += 32'($countones(cause & clear & ~event_now));
      hits[4] += 32'(run_r != '0);
      hits[5] += 32'(i_accept && trunc_flag_nxt);
      for (int b = 0; b < CAUSES; b++) begin
        keep_hits[b] += 32'(event_now[b] && clear[b]);
      end
    end
  end
`endif

endmodule
