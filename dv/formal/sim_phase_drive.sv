// =============================================================================
// sim_phase_drive.sv : phase drive properties under random stimulus
// =============================================================================

module sim_phase_drive;
  import mrm_pkg::*;
  import mrm_reg_pkg::*;

  localparam int CYCLES = 300_000;
  localparam int NPROP = 4;
  localparam string PROP_NAME[NPROP] = '{"a_tri_ready", "a_tri_drive", "a_rise", "a_rail_run"};
  localparam loop_state_e LOOP_STATES[5] = '{
      LOOP_OFF,
      LOOP_WAIT,
      LOOP_SS,
      LOOP_CLOSED,
      LOOP_SS_CLOSED
  };

  logic                                      clk;
  logic                                      rst_n;
  cfg_t                                      cfg;
  logic         [     NPH-1:0]               phase_ready;
  logic         [     NPH-1:0]               phase_fault;
  logic         [     NPH-1:0]               ranked;
  logic         [     NPH-1:0][PH_IDX_W-1:0] rank;
  logic         [PH_CNT_W-1:0]               usable_count;
  logic         [PH_CNT_W-1:0]               hint_need;
  logic         [PH_CNT_W-1:0]               hold_need;
  loop_state_e                               loop_state;
  logic                                      accept;
  logic                                      ss_timeout;
  logic                                      fast;
  logic                                      est_valid;
  itot_t                                     est;
  logic         [     NPH-1:0]               imon_valid;
  imon_t        [     NPH-1:0]               imon_data;
  logic                                      err_valid;
  verr_t                                     err_raw;
  logic                                      vinf_valid;
  vinf_t                                     vinf;
  rail_cause_t                               rail_cause_clr;
  phase_cause_t [     NPH-1:0]               phase_cause_clr;
  logic         [     NPH-1:0]               member;
  logic         [     NPH-1:0]               start_hit;
  logic         [     NPH-1:0]               next_load;
  duty_t                                     next_dp;
  duty_t                                     next_frac;
  period_t                                   next_on;
  period_t                                   next_on_carry;
  logic                                      skip_mode;
  logic                                      ss_skip;
  logic         [     NPH-1:0]               rule_armed;
  period_t                                   next_base;
  logic         [     NPH-1:0]               zc;

  initial clk = 1'b0;
  always #1 clk = !clk;

  fv_phase_drive u_fv (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_phase_ready     (phase_ready),
      .i_phase_fault     (phase_fault),
      .i_ranked          (ranked),
      .i_rank            (rank),
      .i_usable_count    (usable_count),
      .i_hint_need       (hint_need),
      .i_hold_need       (hold_need),
      .i_loop_state      (loop_state),
      .i_accept          (accept),
      .i_ss_timeout      (ss_timeout),
      .i_fast            (fast),
      .i_est_valid       (est_valid),
      .i_est             (est),
      .i_imon_valid      (imon_valid),
      .i_imon_data       (imon_data),
      .i_err_valid       (err_valid),
      .i_err_raw         (err_raw),
      .i_vinf_valid      (vinf_valid),
      .i_vinf            (vinf),
      .i_rail_cause_clr  (rail_cause_clr),
      .i_phase_cause_clr (phase_cause_clr),
      .i_member          (member),
      .i_start_hit       (start_hit),
      .i_next_load       (next_load),
      .i_next_dp         (next_dp),
      .i_next_frac       (next_frac),
      .i_next_on         (next_on),
      .i_next_on_carry   (next_on_carry),
      .i_next_short      (next_on < period_t'(cfg.min_on)),
      .i_next_short_carry(next_on_carry < period_t'(cfg.min_on)),
      .i_skip_mode       (skip_mode),
      .i_open_skip       (ss_skip),
      .i_rule_armed      (rule_armed),
      .i_rail_off        (!cfg.rail_en),
      .i_next_base       (next_base),
      .i_zc              (zc)
  );

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Ready, faults, overvoltage samples, Vin and RAIL_EN change rarely, so
  // that phases wake, switch and are stopped in every state. Ranks follow the
  // usable set as the phase manager gives them.
  function automatic logic flip(input logic level, input int chance);
    return (($urandom % chance) == 0) ? !level : level;
  endfunction

  initial begin
    int   period;
    int   count;
    int   position;
    logic over;

    rst_n             = 1'b0;
    cfg               = '0;
    cfg.rail_en       = 1'b1;
    cfg.populated     = '1;
    cfg.n_cfg         = PH_CNT_W'(NPH);
    cfg.n_min         = PH_CNT_W'(1);
    cfg.period        = period_t'(24);
    cfg.min_on        = 8'd2;
    cfg.min_off       = 8'd2;
    cfg.wake_timeout  = timer_t'(200);
    cfg.off_min       = timer_t'(6);
    cfg.stuck_timeout = timer_t'(300);
    cfg.oc_count      = 8'd3;
    cfg.ov_th         = verr_t'(100);
    cfg.ov_count      = 8'd2;
    cfg.uv_th         = verr_t'(-200);
    cfg.uv_count      = 8'd4;
    cfg.vinuv_th      = 16'd1000;
    cfg.vinuv_hyst    = 16'd100;
    for (int p = 0; p < NPH; p++) begin
      cfg.oc_limit[p] = imon_t'(3000);
    end
    phase_ready     = '1;
    phase_fault     = '0;
    hint_need       = '0;
    hold_need       = '0;
    loop_state      = LOOP_CLOSED;
    accept          = 1'b0;
    ss_timeout      = 1'b0;
    fast            = 1'b0;
    est_valid       = 1'b0;
    est             = '0;
    imon_valid      = '0;
    imon_data       = '0;
    err_valid       = 1'b0;
    err_raw         = '0;
    vinf_valid      = 1'b0;
    vinf            = 16'd2000;
    rail_cause_clr  = '0;
    phase_cause_clr = '0;
    member          = '0;
    start_hit       = '0;
    next_load       = '0;
    next_dp         = '0;
    next_frac       = '0;
    next_on         = '0;
    next_on_carry   = '0;
    skip_mode       = 1'b0;
    ss_skip         = 1'b0;
    rule_armed      = '0;
    next_base       = '0;
    zc              = '0;
    period          = 24;
    count           = 0;
    over            = 1'b0;
    repeat (3) @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      rst_n       = ($urandom % 40000) != 0;
      cfg.rail_en = flip(cfg.rail_en, cfg.rail_en ? 20000 : 200);
      cfg.n_cfg   = (($urandom % 3000) == 0) ? PH_CNT_W'(1 + $urandom % NPH) : cfg.n_cfg;
      if (($urandom % 20000) == 0) begin
        cfg.populated = NPH'($urandom) | NPH'(1);
      end

      // Power stages
      for (int p = 0; p < NPH; p++) begin
        phase_ready[p] = flip(phase_ready[p], phase_ready[p] ? 4000 : 30);
        phase_fault[p] = flip(phase_fault[p], phase_fault[p] ? 5 : 60000);
      end

      // Ranks of the usable set
      position = 0;
      for (int p = 0; p < NPH; p++) begin
        ranked[p] = u_fv.usable[p];
        rank[p]   = PH_IDX_W'(position);
        position += int'(u_fv.usable[p]);
      end
      usable_count = PH_CNT_W'(position);
      if (($urandom % 5000) == 0) begin
        loop_state = LOOP_STATES[$urandom%5];
      end
      ss_timeout = u_fv.accept_soft_r && (($urandom % 200) == 0);
      accept     = (u_fv.accept_gap_r >= 5'(u_fv.ACCEPT_GAP)) && (($urandom % 4) == 0);
      fast       = flip(fast, fast ? 20 : 3000);

      // Sense samples, rarely over a limit
      over       = flip(over, over ? 300 : 30000);
      err_valid  = ($urandom % 24) == 0;
      err_raw    = over ? verr_t'(150) : verr_t'($urandom % 64);
      vinf_valid = ($urandom % 16) == 0;
      vinf       = (($urandom % 80000) == 0) ? 16'd900 : 16'd2000;
      for (int p = 0; p < NPH; p++) begin
        imon_valid[p] = ($urandom % 24) == 0;
        imon_data[p]  = (($urandom % 400) == 0) ? imon_t'(3500) : imon_t'(2048 + $urandom % 512);
      end
      rail_cause_clr = (($urandom % 500) == 0) ? '1 : '0;
      phase_cause_clr = (($urandom % 500) == 0) ? '1 : '0;

      // Master period of the DPWM
      count = (count + 1 >= period) ? 0 : count + 1;
      for (int p = 0; p < NPH; p++) begin
        start_hit[p] = (count == (p * period) / NPH);
        next_load[p] = (count == ((p * period) / NPH + period / 2) % period);
        member[p]    = u_fv.switching[p];
      end
      next_on       = period_t'($urandom % (period + 1));
      next_on_carry = next_on + 1'b1;
      next_dp       = duty_t'($urandom);
      next_frac     = duty_t'($urandom);
      skip_mode     = flip(skip_mode, 2000);
      ss_skip       = flip(ss_skip, ss_skip ? 20 : 4000);
      next_base     = period_t'($urandom % (period + 1));
      for (int p = 0; p < NPH; p++) begin
        rule_armed[p] = flip(rule_armed[p], rule_armed[p] ? 50 : 2000);
      end
      zc            = NPH'($urandom) & NPH'($urandom) & NPH'($urandom);
      @(negedge clk);
    end
    rst_n      = 1'b1;
    accept     = 1'b0;
    ss_timeout = 1'b0;
    repeat (20) @(negedge clk);
    report();
  end

  always @(posedge clk) begin
    if (rst_n && !(u_fv.loop_state_ok && u_fv.accept_ok && u_fv.timeout_ok)) begin
      $fatal(1, "stimulus breaks an input rule");
    end
  end

  // ---------------------------------------------------------------------------
  // Summary
  // ---------------------------------------------------------------------------
  task automatic report();
    int passed;
    int failed;

    passed = 0;
    failed = 0;
    // The OV hold must have been reached
    if (u_fv.held == 0) begin
      failed++;
      $display("FAIL no phase was driven under the OV hold");
    end else begin
      $display("driven phase cycles under the OV hold: %0d", u_fv.held);
    end
    for (int k = 0; k < NPROP; k++) begin
      if (u_fv.fails[k] == 0 && u_fv.hits[k] != 0) begin
        passed++;
        $display("PASS %s %0d attempts", PROP_NAME[k], u_fv.hits[k]);
      end else begin
        failed++;
        $display("FAIL %s %0d attempts, %0d failures", PROP_NAME[k], u_fv.hits[k], u_fv.fails[k]);
      end
    end

    if (failed != 0) begin
      $fatal(1, "%0d passed, %0d failed", passed, failed);
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish(0);
  endtask

endmodule
