// =============================================================================
// mrm_top_checker.sv : reference-model checks and invariants inside mrm_top
// =============================================================================

module mrm_top_checker
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
  import mrm_dpi_pkg::*;
  import mrm_tb_pkg::*;
(
    input logic                                     i_clk,
    input logic                                     rst_n,
    input cfg_t                                     cfg,
    // Block inputs and outputs
    input logic                                     i_verr_valid,
    input verr_t                                    i_verr_data,
    input logic                                     i_vin_valid,
    input vin_t                                     i_vin_data,
    input logic        [     NPH-1:0]               i_imon_valid,
    input imon_t       [     NPH-1:0]               i_imon_data,
    input pwm_e        [     NPH-1:0]               o_pwm,
    input logic        [     NPH-1:0]               o_phase_en,
    input logic        [     NPH-1:0]               ready_sync,
    // Sense
    input logic                                     cal_valid,
    input logic        [PH_IDX_W-1:0]               cal_phase,
    input ical_t                                    cal_data,
    input ical_t       [     NPH-1:0]               iavg,
    input iraw_avg_t   [     NPH-1:0]               iraw_avg,
    input logic        [     NPH-1:0]               zc,
    input logic                                     itot_valid,
    input itot_t                                    itot,
    input logic                                     err_valid,
    input verr_t                                    err_raw,
    input verrf_t                                   err_filt,
    input logic                                     vinf_valid,
    input vinf_t                                    vinf,
    // Compensator
    input logic                                     duty_valid,
    input duty_t                                    duty,
    input loop_state_e                              loop_state,
    input logic                                     fast,
    input logic                                     ss_skip,
    input logic                                     e_valid,
    input err_t                                     e_value,
    input droop_t                                   droop,
    input ufix_t                                    comp_u,
    input ufix_t                                    comp_i,
    input logic        [        15:0]               drop_count,
    input logic                                     drop_clr,
    input logic                                     ss_timeout,
    input logic                                     coef_commit,
    input bank_t                                    coef_commit_bank,
    // Divider
    input logic                                     ff_valid,
    input ff_t                                      ff,
    input logic                                     ff_stale,
    input logic                                     share_valid,
    input share_t                                   share,
    input logic                                     rv_valid,
    input rv_t                                      rv,
    input logic                                     rv_ok,
    // Phase manager
    input logic        [     NPH-1:0][         2:0] phase_state,
    input logic        [     NPH-1:0]               switching,
    input logic        [     NPH-1:0][PH_IDX_W-1:0] slot,
    input logic        [PH_CNT_W-1:0]               n_switching,
    input trim_t       [     NPH-1:0]               trim,
    input logic        [     NPH-1:0]               ramp,
    input logic        [    N8_W-1:0]               n8,
    input logic                                     phases_ready,
    input bank_t                                    bank,
    input logic                                     bank_change,
    input itot_t                                    est,
    // DPWM and protection
    input logic        [     NPH-1:0]               period_start,
    input logic                                     wrap,
    input logic        [     NPH-1:0]               truncate,
    input logic        [     NPH-1:0]               truncated,
    input logic        [     NPH-1:0]               oc_hold,
    input logic                                     trunc_flag,
    input logic        [     NPH-1:0]               drive_ok,
    input logic        [     NPH-1:0]               force_low,
    input logic                                     rail_run,
    input logic                                     vin_uv
);

  // ---------------------------------------------------------------------------
  // Limits
  // ---------------------------------------------------------------------------
  localparam int LAT_DUTY_MAX = 19;  // port strobe to o_duty_valid, register one later
  localparam int LAT_FAST_MAX = 6;
  localparam int LAT_DROOP = 4;
  localparam int NCAND = 4;
  localparam int S24_MAX = 8388607;
  localparam int S24_MIN = -8388608;
  localparam longint P_MAX = 64'sd2147483647;
  localparam longint P_MIN = -64'sd2147483648;
  localparam int Q22_ONE = 4194304;

  // ---------------------------------------------------------------------------
  // Statistics for the tests
  // ---------------------------------------------------------------------------
  longint             cycle_r = 0;
  int unsigned        updates_checked = 0;
  int unsigned        samples_dropped = 0;
  int                 lat_duty_min = 1000;
  int                 lat_duty_max = 0;
  int                 lat_fast_max = 0;
  int unsigned        fast_rises = 0;
  int unsigned        p_sat_hits = 0;
  int unsigned        duty_clamp_hits = 0;
  int unsigned        ff_checked = 0;
  int unsigned        share_checked = 0;
  int unsigned        droop_checked = 0;
  int unsigned        bank_events = 0;
  int unsigned        commit_events = 0;
  int                 last_state = 0;
  bit                 vin_sync_r;
  logic        [15:0] shift_cfg_r;

  function automatic bit in_reset();
    return rst_n !== 1'b1;
  endfunction

  always @(posedge i_clk) cycle_r <= cycle_r + 1;

  // ---------------------------------------------------------------------------
  // Compensator model
  // ---------------------------------------------------------------------------
  typedef struct packed {
    longint port_cycle;
    int     duty;
    int     e;
    int     u;
    int     integ;
    int     state;
    int     fast;
    int     ss_skip;
    int     closed;
    int     aborted;
    longint stop_cycle;
    int     duty_min;
    int     duty_max;
  } update_t;

  update_t                 update_q           [$];
  update_t                 e_q                [$];
  longint                  verr_port_q        [$];
  int                      verr_data_q        [$];

  logic        [15*32-1:0] comp_cfg_r;
  bank_t                   bank_r;
  logic                    rail_run_r;
  logic                    rv_ok_r;
  logic                    ff_stale_r;
  logic                    fast_model_r;
  longint                  fast_due_r;
  int                      facc_r;
  int                      drops_exp_r;
  longint                  droop_due_r;
  int                      droop_exp_r;
  int                      duty_prev_u_r;
  int                      duty_prev_i_r;
  int                      duty_prev_duty_r;

  // Bank changes in CLOSED are printed with the u and duty around them when the
  // run asks for it
  bit                      bank_trace = $test$plusargs("BANK_TRACE");
  int                      bank_trace_step = 0;
  longint                  bank_trace_cycle;
  int                      bank_trace_bank;
  int                      bank_trace_count;
  logic                    duty_prev_ok_r;
  logic                    head_closed_r;
  int                      head_duty_min_r;
  int                      head_duty_max_r;
  longint                  timeout_due_r;
  int unsigned             timeout_pulses = 0;
  longint                  trunc_due_r;
  logic                    trunc_exp_r;
  int unsigned             trunc_checked = 0;
  logic                    lat_pending_r;
  int                      lat_age_r;

  function automatic logic [15*32-1:0] comp_cfg_word();
    return {
      32'(cfg.skip_margin),
      {4'h0, cfg.settle_band, 8'h0, cfg.settle_count},
      32'(cfg.duty_min),
      32'(cfg.duty_max),
      32'(cfg.ss_step),
      32'(cfg.ss_timeout),
      32'(cfg.vref),
      32'(cfg.skip_en),
      32'(cfg.period),
      32'(cfg.min_on),
      32'(cfg.fp_entry),
      32'(signed'(cfg.fp_exit)),
      32'(cfg.fp_slope),
      {cfg.fp_max_on, cfg.fp_holdoff},
      32'(cfg.slope_en)
    };
  endfunction

  task automatic push_comp_cfg();
    mrm_ref_comp_cfg(int'(cfg.duty_min), int'(cfg.duty_max), int'(cfg.ss_step),
                     int'(cfg.ss_timeout), int'(cfg.vref), int'(cfg.skip_en), int'(cfg.period),
                     int'(cfg.min_on), int'(cfg.fp_entry), int'(signed'(cfg.fp_exit)),
                     int'(cfg.fp_slope), int'(cfg.slope_en), int'(cfg.fp_max_on),
                     int'(cfg.fp_holdoff));
    mrm_ref_comp_settle(int'(cfg.settle_band), int'(cfg.settle_count));
    mrm_ref_comp_skip_margin(int'(cfg.skip_margin));
  endtask

  function automatic bit closed_state(input loop_state_e state);
    return state == LOOP_CLOSED || state == LOOP_SS_CLOSED;
  endfunction

  // ---------------------------------------------------------------------------
  // Truncation run flags of protection and the flag of each accepted sample
  // ---------------------------------------------------------------------------
  // A truncation in the cycle of a period start counts for the windows on both
  // sides of that start, and leaving the switching set wins over a set. T is
  // set only when every phase ON at full weight is limited.
  logic [NPH-1:0] trunc_run_r;
  logic [NPH-1:0] trunc_seen_r;
  int unsigned    trunc_updates = 0;

  function automatic bit trunc_flag_now();
    logic [NPH-1:0] on_full;
    logic [NPH-1:0] limited;
    for (int p = 0; p < NPH; p++) on_full[p] = phase_state[p] == PH_ON;
    limited = trunc_run_r | truncated;
    return on_full != '0 && (on_full & ~limited) == '0;
  endfunction

  always @(posedge i_clk) begin
    if (in_reset()) begin
      trunc_run_r  <= '0;
      trunc_seen_r <= '0;
    end else begin
      for (int p = 0; p < NPH; p++) begin
        logic seen;
        seen = trunc_seen_r[p] || truncated[p];
        if (!switching[p]) trunc_run_r[p] <= 1'b0;
        else if (truncated[p]) trunc_run_r[p] <= 1'b1;
        else if (period_start[p] && !seen) trunc_run_r[p] <= 1'b0;
        trunc_seen_r[p] <= period_start[p] ? truncated[p] : seen;
      end
    end
  end

  always @(posedge i_clk) bank_r <= bank;

  always @(posedge i_clk) begin : comp_model
    longint c;
    update_t upd;
    int accepted;
    int lat;
    int state_exp;
    bit found;

    c = cycle_r;
    if (in_reset()) begin
      mrm_ref_comp_reset();
      push_comp_cfg();
      comp_cfg_r <= comp_cfg_word();
      update_q.delete();
      e_q.delete();
      verr_port_q.delete();
      verr_data_q.delete();
      rail_run_r     <= 1'b0;
      rv_ok_r        <= 1'b0;
      ff_stale_r     <= 1'b1;
      fast_model_r   <= 1'b0;
      fast_due_r     <= -1;
      facc_r         <= 0;
      drops_exp_r    <= 0;
      droop_due_r    <= -1;
      duty_prev_ok_r <= 1'b0;
      head_closed_r  <= 1'b0;
      timeout_due_r  <= -1;
      trunc_due_r    <= -1;
      lat_pending_r  <= 1'b0;
      lat_age_r      <= 0;
    end else begin
      if (comp_cfg_word() != comp_cfg_r) begin
        push_comp_cfg();
        comp_cfg_r <= comp_cfg_word();
      end

      // Reciprocal: its valid counts in this cycle, a new RV from the next
      if (rv_valid || rv_ok != rv_ok_r) begin
        mrm_ref_comp_rv(c, int'(rv_valid), int'(rv), int'(rv_ok));
        rv_ok_r <= rv_ok;
      end

      // Error sample, one cycle after the port strobe
      if (err_valid) begin
        longint port_cycle;
        int facc_new;
        port_cycle = c - 1;
        if (verr_port_q.size() == 0) begin
          check(0, "error sample without a port strobe");
        end else begin
          port_cycle = verr_port_q.pop_front();
          check(port_cycle == c - 1, $sformatf(
                "error sample %0d cycles after its strobe, expected 1", c - port_cycle));
          check(int'(err_raw) == verr_data_q.pop_front(), "raw error sample differs from the port");
        end
        found = 0;
        for (int k = 0; k < shift_count() && !found; k++) begin
          facc_new = mrm_ref_err_acc(facc_r, int'(err_raw), err_shift_at(k));
          if (int'(err_filt) == facc_new) found = 1;
        end
        check(found, $sformatf(
              "filtered error %0d, model %0d",
              int'(err_filt),
              mrm_ref_err_acc(
                  facc_r, int'(err_raw), int'(cfg.err_shift)
              )
              ));
        facc_r <= int'(err_filt);

        check(int'(drop_count) == drops_exp_r, $sformatf(
              "DROP_COUNT %0d, expected %0d", drop_count, drops_exp_r));
        accepted = mrm_ref_comp_sample(c, int'(err_raw), int'(err_filt), int'(phases_ready),
                                       int'(trunc_flag_now()));
        if (accepted != 0) begin
          if (trunc_flag_now()) trunc_updates++;
          upd.port_cycle = port_cycle;
          upd.duty       = int'(mrm_ref_comp_get("duty"));
          upd.e          = int'(mrm_ref_comp_get("e"));
          upd.u          = int'(mrm_ref_comp_get("u"));
          upd.integ      = int'(mrm_ref_comp_get("i"));
          upd.state      = int'(mrm_ref_comp_get("state"));
          upd.fast       = int'(mrm_ref_comp_get("fast"));
          upd.ss_skip    = int'(mrm_ref_comp_get("ss_skip"));
          upd.closed     = (loop_state_e'(last_state) == LOOP_CLOSED) ? 1 : 0;
          upd.aborted    = 0;
          upd.stop_cycle = -1;
          upd.duty_min   = int'(cfg.duty_min);
          upd.duty_max   = int'(cfg.duty_max);
          if (mrm_ref_comp_get("ss_timeout") != 0) timeout_due_r <= c + 1;
          trunc_due_r <= c + 1;
          trunc_exp_r <= trunc_flag_now();
          last_state = upd.state;
          update_q.push_back(upd);
          e_q.push_back(upd);
          if (mrm_ref_comp_get("p") == longint'(P_MAX) || mrm_ref_comp_get("p") == longint'(P_MIN))
            p_sat_hits++;
          if (upd.fast != 0 && !fast_model_r) begin
            fast_rises++;
            fast_due_r <= port_cycle + LAT_FAST_MAX;
          end
          fast_model_r <= upd.fast != 0;
        end else begin
          samples_dropped++;
          drops_exp_r <= (drops_exp_r < 65535) ? drops_exp_r + 1 : 65535;
        end
      end
      if (drop_clr) drops_exp_r <= 0;

      // Port strobe, after the sample so that a back-to-back pair stays ordered
      if (i_verr_valid) begin
        verr_port_q.push_back(c);
        verr_data_q.push_back(int'(i_verr_data));
      end

      // An update shows its change of state with its duty, before any request of this cycle
      if (duty_valid) mrm_ref_comp_duty(c);

      // Rail, feedforward, total current, bank and commit events
      if (rail_run != rail_run_r) begin
        mrm_ref_comp_rail(c, int'(rail_run));
        rail_run_r <= rail_run;
        if (!rail_run) begin
          foreach (update_q[k]) begin
            update_q[k].aborted    = 1;
            update_q[k].stop_cycle = c;
          end
          foreach (e_q[k]) e_q[k].aborted = 1;
          fast_model_r <= 1'b0;
          fast_due_r   <= -1;
          last_state = int'(LOOP_OFF);
        end
      end
      if (ff_valid || ff_stale != ff_stale_r) begin
        mrm_ref_comp_ff(c, int'(ff_valid), int'(ff), int'(ff_stale));
        ff_stale_r <= ff_stale;
      end
      if (itot_valid) begin
        mrm_ref_comp_itot(c, int'(itot), int'(cfg.rll), int'(cfg.ll_en), int'(cfg.ll_k));
        droop_exp_r <= int'(mrm_ref_comp_get("droop_held"));
        droop_due_r <= c + LAT_DROOP + SAMPLE_SPACING + 16 + LAT_DUTY_MAX;
      end
      if (share_valid) mrm_ref_comp_share(c, int'(share), int'(cfg.period), int'(cfg.skip_k));
      if (bank_change || (bank != bank_r && !closed_state(loop_state))) begin
        mrm_ref_comp_bank(c, int'(bank));
        bank_events++;
        if (bank_change && loop_state == LOOP_CLOSED) begin
          bank_trace_step  = 1;
          bank_trace_cycle = c;
          bank_trace_bank  = int'(bank);
          bank_trace_count = int'(n_switching);
        end
      end
      if (coef_commit) begin
        mrm_ref_comp_commit(c, int'(coef_commit_bank), int'(cfg.coef_shadow.ki),
                            int'(cfg.coef_shadow.b0), int'(cfg.coef_shadow.b1),
                            int'(cfg.coef_shadow.b2), int'(cfg.coef_shadow.a1),
                            int'(cfg.coef_shadow.a2), int'(cfg.coef_shadow.g));
        commit_events++;
      end

      // Droop of each total-current update, seen before the first sample that uses it
      if (droop_due_r >= 0) begin
        if (int'(droop) == droop_exp_r) begin
          droop_checked++;
          droop_due_r <= -1;
        end else if (c >= droop_due_r) begin
          check(0, $sformatf("droop %0d, model %0d", int'(droop), droop_exp_r));
          droop_due_r <= -1;
        end
      end

      // Soft-start timeout pulse in the cycle after the accept
      if (ss_timeout) timeout_pulses++;
      if (ss_timeout || c == timeout_due_r) begin
        check(ss_timeout == (c == timeout_due_r), $sformatf(
              "o_ss_timeout %0b, model %0b", ss_timeout, c == timeout_due_r));
      end

      // Truncation flag of protection, registered in the accept cycle
      if (c == trunc_due_r) begin
        check(trunc_flag == trunc_exp_r, $sformatf(
              "truncation flag %0b, model %0b", trunc_flag, trunc_exp_r));
        trunc_checked++;
      end

      // Loop error
      if (e_valid) begin
        while (e_q.size() > 0 && e_q[0].aborted != 0 && c - e_q[0].port_cycle > LAT_DUTY_MAX)
        void'(e_q.pop_front());
        if (e_q.size() == 0) begin
          check(0, "o_e_valid without an accepted sample");
        end else begin
          upd = e_q.pop_front();
          if (upd.aborted == 0)
            check(int'(e_value) == upd.e, $sformatf("e %0d, model %0d", int'(e_value), upd.e));
        end
      end

      // Duty and state
      if (duty_valid) begin
        while (update_q.size() > 0 && update_q[0].aborted != 0 &&
               c - update_q[0].port_cycle > LAT_DUTY_MAX)
        void'(update_q.pop_front());
        if (update_q.size() == 0) begin
          check(0, "o_duty_valid without an accepted sample");
        end else begin
          upd = update_q.pop_front();
          lat = int'(c - upd.port_cycle) + 1;
          if (lat < lat_duty_min) lat_duty_min = lat;
          if (lat > lat_duty_max) lat_duty_max = lat;
          // An update accepted in OFF gives its duty in WAIT when the rail started
          // while it was in flight, because the loop leaves OFF in the cycle after
          // the rail runs
          state_exp = (upd.state == int'(LOOP_OFF) && rail_run_r) ? int'(LOOP_WAIT) : upd.state;
          // A rail stop from the accept cycle to two cycles before the duty gives D = 0
          if (upd.aborted != 0) begin
            updates_checked++;
            if (upd.stop_cycle >= upd.port_cycle + 1 && upd.stop_cycle <= c - 2)
              check(int'(duty) == 0, $sformatf("duty %0d after a rail stop, expected 0", int'(duty)
                    ));
            else
              check(int'(duty) == upd.duty, $sformatf(
                    "duty %0d at a rail stop, model %0d", int'(duty), upd.duty));
          end
          if (upd.aborted == 0) begin
            updates_checked++;
            check(int'(duty) == upd.duty, $sformatf(
                  "duty %0d, model %0d (state %0d)", int'(duty), upd.duty, upd.state));
            check(int'(comp_u) == upd.u, $sformatf("u %0d, model %0d", int'(comp_u), upd.u));
            check(int'(comp_i) == upd.integ, $sformatf("I %0d, model %0d", int'(comp_i), upd.integ
                  ));
            check(int'(loop_state) == state_exp, $sformatf(
                  "loop state %0d, model %0d", int'(loop_state), state_exp));
            check(int'(fast) == upd.fast, $sformatf("fast %0b, model %0d", fast, upd.fast));
            check(int'(ss_skip) == upd.ss_skip, $sformatf(
                  "ss_skip %0b, model %0d", ss_skip, upd.ss_skip));
            if (upd.closed != 0 &&
                (int'(duty) == int'(cfg.duty_max) || int'(duty) == int'(cfg.duty_min)))
              duty_clamp_hits++;
          end
          if (bank_trace && bank_trace_step > 0 && upd.port_cycle > bank_trace_cycle) begin
            if (bank_trace_step == 1)
              $display(
                  "bank change at %0d to bank %0d, %0d switching: before u %0d duty %0d, at the change u %0d duty %0d",
                  bank_trace_cycle, bank_trace_bank, bank_trace_count, duty_prev_u_r,
                  duty_prev_duty_r, int'(comp_u), int'(duty));
            else
              $display("bank change at %0d: first update after it u %0d duty %0d",
                       bank_trace_cycle, int'(comp_u), int'(duty));
            bank_trace_step = (bank_trace_step == 1) ? 2 : 0;
          end
          duty_prev_u_r    <= int'(comp_u);
          duty_prev_i_r    <= int'(comp_i);
          duty_prev_duty_r <= int'(duty);
          duty_prev_ok_r   <= 1'b1;
        end
      end

      // Unanswered updates
      while (update_q.size() > 0 && c - update_q[0].port_cycle > LAT_DUTY_MAX) begin
        upd = update_q.pop_front();
        if (upd.aborted == 0) check(0, "accepted sample without o_duty_valid");
      end
      while (e_q.size() > 0 && c - e_q[0].port_cycle > LAT_DUTY_MAX) begin
        upd = e_q.pop_front();
        if (upd.aborted == 0) check(0, "accepted sample without o_e_valid");
      end
      lat_pending_r   <= update_q.size() > 0;
      lat_age_r       <= (update_q.size() > 0) ? int'(c + 1 - update_q[0].port_cycle) : 0;
      head_closed_r   <= (update_q.size() > 0) ? update_q[0].closed != 0 : 1'b0;
      head_duty_min_r <= (update_q.size() > 0) ? update_q[0].duty_min : 0;
      head_duty_max_r <= (update_q.size() > 0) ? update_q[0].duty_max : 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Vin filter and feedforward
  // ---------------------------------------------------------------------------
  int vacc_cand[4];
  int vacc_ncand;
  bit vin_first_r;
  logic vin_port_r;
  int vin_port_data_r;

  always @(posedge i_clk) begin
    vin_port_r      <= i_vin_valid && !in_reset();
    vin_port_data_r <= int'(i_vin_data);
  end

  int ff_q[$];
  int share_q[$];

  always @(posedge i_clk) begin : vin_model
    int vacc_new;
    int ff_exp;
    int share_exp;
    int next[4];
    int count;
    bit dup;
    if (in_reset()) begin
      vacc_cand[0] = 0;
      vacc_ncand   = 1;
      vin_first_r <= 1'b1;
      ff_q.delete();
      share_q.delete();
    end else begin
      if (vinf_valid) begin
        check(vin_port_r, "filtered Vin not one cycle after the Vin strobe");
        count = 0;
        for (int j = 0; j < vacc_ncand; j++)
        for (int k = 0; k < shift_count(); k++) begin
          vacc_new =
              mrm_ref_vin_acc(vacc_cand[j], vin_port_data_r, vin_shift_at(k), int'(vin_first_r));
          if ((vacc_new >> 8) == int'(vinf) && count < NCAND) begin
            dup = 0;
            for (int m = 0; m < count; m++) if (next[m] == vacc_new) dup = 1;
            if (!dup) next[count++] = vacc_new;
          end
        end
        check(count > 0 || !vin_sync_r, $sformatf(
              "filtered Vin %0d, model %0d",
              int'(vinf),
              mrm_ref_vin_acc(
                  vacc_cand[0], vin_port_data_r, int'(cfg.vin_shift), int'(vin_first_r)
              ) >> 8
              ));
        if (count == 0) next[count++] = int'(vinf) << 8;
        for (int j = 0; j < count; j++) vacc_cand[j] = next[j];
        vacc_ncand = count;
        vin_first_r <= 1'b0;
        if (!vin_uv) begin
          ff_exp = mrm_ref_ff(int'(cfg.vref), int'(vinf));
          if (ff_exp >= 0) ff_q.push_back(ff_exp);
        end
      end
      if (vin_uv) ff_q.delete();
      if (ff_valid) begin
        if (ff_q.size() == 0) begin
          check(0, "FF result without a request");
        end else begin
          ff_exp = ff_q.pop_front();
          check(int'(ff) == ff_exp, $sformatf("FF %0d, model %0d", int'(ff), ff_exp));
          ff_checked++;
        end
      end

      // Sharing quotient
      if (itot_valid && n8 != 0) begin
        share_exp = mrm_ref_share(int'(itot), int'(n8));
        if (share_exp >= 0) share_q.push_back(share_exp);
      end
      if (share_valid) begin
        if (share_q.size() == 0) begin
          check(0, "sharing quotient without a request");
        end else begin
          share_exp = share_q.pop_front();
          check(int'(share) == share_exp, $sformatf("share %0d, model %0d", int'(share), share_exp
                ));
          share_checked++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Shift settings of the error and Vin filters
  // ---------------------------------------------------------------------------
  function automatic logic [15:0] shift_cfg_now();
    return {cfg.avg_shift, cfg.vin_shift, cfg.err_shift, 4'h0};
  endfunction

  // Shift settings to try: this cycle's and the previous cycle's
  function automatic int shift_count();
    return (shift_cfg_now() != shift_cfg_r) ? 2 : 1;
  endfunction

  function automatic int vin_shift_at(input int k);
    return (k == 0) ? int'(cfg.vin_shift) : int'(shift_cfg_r[11:8]);
  endfunction

  function automatic int err_shift_at(input int k);
    return (k == 0) ? int'(cfg.err_shift) : int'(shift_cfg_r[7:4]);
  endfunction

  // The Vin accumulator holds fraction bits that VIN_FILT does not show, so
  // after a change of VIN_SHIFT the filter checks stop until the next reset
  always @(posedge i_clk) begin
    shift_cfg_r <= shift_cfg_now();
    if (in_reset()) begin
      vin_sync_r <= 1'b1;
    end else if (cfg.vin_shift != shift_cfg_r[11:8] && vin_sync_r) begin
      vin_sync_r <= 1'b0;
      note("VIN_SHIFT changed: Vin filter checks stop until the next reset");
    end
  end

  // ---------------------------------------------------------------------------
  // IMON
  // ---------------------------------------------------------------------------
  mrm_sense_checker u_sense_check (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_cfg       (cfg),
      .i_cycle     (cycle_r),
      .i_imon_valid(i_imon_valid),
      .i_imon_data (i_imon_data),
      .i_cal_valid (cal_valid),
      .i_cal_phase (cal_phase),
      .i_cal_data  (cal_data),
      .i_avg       (iavg),
      .i_raw_avg   (iraw_avg),
      .i_zc        (zc),
      .i_switching (switching),
      .i_wrap      (wrap),
      .i_itot_valid(itot_valid),
      .i_itot      (itot),
      .i_est       (est)
  );

  // ---------------------------------------------------------------------------
  // DPWM
  // ---------------------------------------------------------------------------
  logic [NPH-1:0] ramp_in_mask;

  always_comb for (int p = 0; p < NPH; p++) ramp_in_mask[p] = phase_state[p] == PH_RAMP_IN;

  mrm_dpwm_checker u_dpwm_check (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_cfg         (cfg),
      .i_cycle       (cycle_r),
      .i_imon_valid  (i_imon_valid),
      .i_imon_data   (i_imon_data),
      .i_pwm         (o_pwm),
      .i_phase_en    (o_phase_en),
      .i_ready_sync  (ready_sync),
      .i_duty_valid  (duty_valid),
      .i_duty        (duty),
      .i_loop_state  (loop_state),
      .i_fast        (fast),
      .i_ss_skip     (ss_skip),
      .i_switching   (switching),
      .i_slot        (slot),
      .i_n_switching (n_switching),
      .i_trim        (trim),
      .i_ramp        (ramp),
      .i_ramp_in     (ramp_in_mask),
      .i_period_start(period_start),
      .i_wrap        (wrap),
      .i_truncate    (truncate),
      .i_oc_hold     (oc_hold),
      .i_drive_ok    (drive_ok),
      .i_force_low   (force_low),
      .i_itot_valid  (itot_valid),
      .i_itot        (itot)
  );

  // ---------------------------------------------------------------------------
  // Loop invariants
  // ---------------------------------------------------------------------------
  logic fast_due_now;
  logic lat_now;
  logic duty_closed_now;
  logic u_wrapped;
  logic i_wrapped;

  assign fast_due_now = fast_due_r == cycle_r;
  assign lat_now = lat_pending_r;
  assign duty_closed_now = duty_valid && head_closed_r;
  assign u_wrapped = duty_valid && duty_prev_ok_r &&
      ((duty_prev_u_r > Q22_ONE && int'(comp_u) < -Q22_ONE) ||
       (duty_prev_u_r < -Q22_ONE && int'(comp_u) > Q22_ONE));
  assign i_wrapped = duty_valid && duty_prev_ok_r &&
      ((duty_prev_i_r > Q22_ONE && int'(comp_i) < -Q22_ONE) ||
       (duty_prev_i_r < -Q22_ONE && int'(comp_i) > Q22_ONE));

  always @(posedge i_clk) begin
    if (!in_reset()) begin
      if (fast_due_now && fast) pass_n(1);
      if (duty_closed_now && int'(duty) >= head_duty_min_r && int'(duty) <= head_duty_max_r)
        pass_n(1);
      if (duty_valid && !u_wrapped && !i_wrapped) pass_n(1);
    end
  end

  // Measured strobe to o_fast latency
  longint fast_trip_port_r = -1;
  logic   fast_prev_r = 1'b0;
  always @(posedge i_clk) begin
    fast_prev_r <= fast;
    if (in_reset()) begin
      fast_trip_port_r <= -1;
    end else begin
      if (fast_due_r >= 0) fast_trip_port_r <= fast_due_r - LAT_FAST_MAX;
      if (fast && !fast_prev_r && fast_trip_port_r >= 0 &&
          int'(cycle_r - fast_trip_port_r) > lat_fast_max)
        lat_fast_max = int'(cycle_r - fast_trip_port_r);
    end
  end

  final
    $display(
        "checker: %0d updates, truncation flag checked %0d (set %0d), soft-start timeouts %0d",
        updates_checked,
        trunc_checked,
        trunc_updates,
        timeout_pulses
    );

`ifndef SYNTHESIS
  a_duty_latency :
  assert property (@(posedge i_clk) disable iff (in_reset()) lat_now |-> lat_age_r <= LAT_DUTY_MAX)
  else check(0, $sformatf("no duty %0d cycles after the error strobe", lat_age_r));

  a_fast_latency :
  assert property (@(posedge i_clk) disable iff (in_reset() || !rail_run) fast_due_now |-> fast)
  else check(0, $sformatf("o_fast low %0d cycles after the tripping strobe", LAT_FAST_MAX));

  // limits of the update's accept cycle
  a_duty_limits :
  assert property (@(posedge i_clk) disable iff (in_reset())
      duty_closed_now |-> int'(duty) >= head_duty_min_r && int'(duty) <= head_duty_max_r)
  else
    check(0, $sformatf(
          "closed-loop duty %0d outside [%0d, %0d]", duty, head_duty_min_r, head_duty_max_r));

  a_no_wrap :
  assert property (@(posedge i_clk) disable iff (in_reset())
      duty_valid |-> !u_wrapped && !i_wrapped)
  else
    check(0, $sformatf(
          "u or I wrapped: u %0d to %0d, I %0d to %0d",
          duty_prev_u_r,
          int'(comp_u),
          duty_prev_i_r,
          int'(comp_i)
          ));
`endif

endmodule
