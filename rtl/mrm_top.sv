// =============================================================================
// mrm_top.sv : Marmolada-VRM multiphase buck controller
// =============================================================================

module mrm_top
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // AXI4-Lite slave
    input  logic                 i_axil_awvalid,
    output logic                 o_axil_awready,
    input  addr_t                i_axil_awaddr,
    input  logic [2:0]           i_axil_awprot,
    input  logic                 i_axil_wvalid,
    output logic                 o_axil_wready,
    input  data_t                i_axil_wdata,
    input  logic [3:0]           i_axil_wstrb,
    output logic                 o_axil_bvalid,
    input  logic                 i_axil_bready,
    output logic [1:0]           o_axil_bresp,
    input  logic                 i_axil_arvalid,
    output logic                 o_axil_arready,
    input  addr_t                i_axil_araddr,
    input  logic [2:0]           i_axil_arprot,
    output logic                 o_axil_rvalid,
    input  logic                 i_axil_rready,
    output data_t                o_axil_rdata,
    output logic [1:0]           o_axil_rresp,
    // IMON
    input  logic [NPH-1:0]       i_imon_valid,
    input  imon_t [NPH-1:0]      i_imon_data,
    // Output-error ADC
    input  logic                 i_verr_valid,
    input  verr_t                i_verr_data,
    // Vin ADC
    input  logic                 i_vin_valid,
    input  vin_t                 i_vin_data,
    // Power stages
    input  logic [NPH-1:0]       i_phase_ready,
    input  logic [NPH-1:0]       i_phase_fault,
    output pwm_e [NPH-1:0]       o_pwm,
    output logic [NPH-1:0]       o_phase_en,
    // Interrupt
    output logic                 o_irq
);

  // ---------------------------------------------------------------------------
  // Reset and synchronizers
  // ---------------------------------------------------------------------------
  logic rst_n;

  mrm_rst_sync u_rst_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_n)
  );

  logic [NPH-1:0] ready_sync;
  logic [NPH-1:0] fault_sync;

  mrm_sync #(
      .WIDTH(2 * NPH)
  ) u_stage_sync (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_async({i_phase_fault, i_phase_ready}),
      .o_sync ({fault_sync, ready_sync})
  );

  // ---------------------------------------------------------------------------
  // Inter-unit signals
  // ---------------------------------------------------------------------------
  cfg_t                           cfg;
  stat_t                          stat;
  time_t                          time_now;

  // Register access
  logic                           wr_req;
  addr_t                          wr_addr;
  data_t                          wr_data;
  logic [3:0]                     wr_strb;
  logic                           wr_done;
  logic [1:0]                     wr_resp;
  logic                           rd_req;
  addr_t                          rd_addr;
  logic                           rd_done;
  data_t                          rd_data;
  logic [1:0]                     rd_resp;

  // Register side effects
  logic                           coef_commit;
  bank_t                          coef_commit_bank;
  logic                           drop_clr;
  logic                           time_load;
  time_t                          time_load_value;
  rail_cause_t                    rail_cause;
  phase_cause_t [NPH-1:0]         phase_cause;
  rail_cause_t                    rail_cause_clr;
  phase_cause_t [NPH-1:0]         phase_cause_clr;
  logic                           rail_trip;

  // Hints
  logic                           hint_push;
  time_t                          hint_ts;
  hint_tag_t                      hint_tag;
  hint_load_t                     hint_load;
  hint_dur_t                      hint_dur;
  logic                           hint_push_done;
  hint_push_e                     hint_push_result;
  logic                           hint_cancel;
  hint_tag_t                      hint_cancel_tag;
  logic                           hint_pop;
  logic                           hint_event_valid;
  hint_event_t                    hint_event;
  logic [HINT_IDX_W:0]            hint_live_count;
  logic [EVLOG_IDX_W:0]           hint_log_count;
  logic                           hint_empty;
  logic [15:0]                    hint_drops;
  logic                           hint_drops_clr;
  logic [NPH-1:0]                 prearm;
  logic [NPH-1:0]                 hold;

  // Sense
  logic                           cal_valid;
  logic [PH_IDX_W-1:0]            cal_phase;
  ical_t                          cal_data;
  ical_t [NPH-1:0]                iavg;
  iraw_avg_t [NPH-1:0]            iraw_avg;
  logic [NPH-1:0]                 zc;
  logic                           itot_valid;
  itot_t                          itot;
  logic                           err_valid;
  verr_t                          err_raw;
  verrf_t                         err_filt;
  logic                           vinf_valid;
  vinf_t                          vinf;

  // Compensator
  logic                           duty_valid;
  duty_t                          duty;
  loop_state_e                    loop_state;
  logic                           fast;
  logic                           ss_skip;
  logic                           ss_timeout;
  logic                           e_valid;
  err_t                           e_value;
  droop_t                         droop;
  ufix_t                          comp_u;
  ufix_t                          comp_i;
  logic [15:0]                    drop_count;
  logic                           coef_pending;

  // Divider
  logic                           ff_valid;
  ff_t                            ff;
  logic                           ff_stale;
  logic                           share_valid;
  share_t                         share;
  logic                           rv_valid;
  rv_t                            rv;
  logic                           rv_ok;
  logic                           comp_accept;
  logic                           trunc_flag;

  // Phase manager
  logic [NPH-1:0]                 switching;
  logic [NPH-1:0][PH_IDX_W-1:0]   slot;
  logic [PH_CNT_W-1:0]            n_switching;
  logic [PH_CNT_W-1:0]            n_target;
  trim_t [NPH-1:0]                trim;
  logic [N8_W-1:0]                n8;
  logic                           phases_ready;
  bank_t                          bank;
  logic                           bank_change;
  logic [NPH-1:0][WAKE_LAT_W-1:0] rank_wake_lat;
  logic [NPH-1:0]                 rank_on_full;
  logic [PH_CNT_W-1:0]            usable_count;
  logic [NPH-1:0]                 evt_wake_timeout;
  logic [NPH-1:0]                 evt_ready_stuck;
  logic [NPH-1:0]                 evt_ready_lost;
  logic [NPH-1:0][2:0]            phase_state;
  logic [NPH-1:0]                 phase_on;
  logic [NPH-1:0]                 ramp;
  logic [NPH-1:0][WEIGHT_W-1:0]   weight;
  logic [NPH-1:0][WAKE_LAT_W-1:0] wake_lat;
  itot_t                          est;
  itot_t                          itot_hold_r;

  // DPWM
  logic [NPH-1:0]                 period_start;
  logic [NPH-1:0]                 truncated;
  logic [NPH-1:0]                 output_skip;
  logic [NPH-1:0]                 ramp_in;
  logic                           wrap;

  // Protection
  logic [NPH-1:0]                 truncate;
  logic [NPH-1:0]                 oc_hold;
  logic [NPH-1:0]                 drive_ok;
  logic [NPH-1:0]                 force_low;
  logic [NPH-1:0]                 usable;
  logic                           rail_run;
  logic                           vin_uv;

  // ---------------------------------------------------------------------------
  // Registers and hint scheduler
  // ---------------------------------------------------------------------------
  mrm_axil_slave u_axil (
      .i_clk    (i_clk),
      .i_rst_n  (rst_n),
      .i_awvalid(i_axil_awvalid),
      .o_awready(o_axil_awready),
      .i_awaddr (i_axil_awaddr),
      .i_awprot (i_axil_awprot),
      .i_wvalid (i_axil_wvalid),
      .o_wready (o_axil_wready),
      .i_wdata  (i_axil_wdata),
      .i_wstrb  (i_axil_wstrb),
      .o_bvalid (o_axil_bvalid),
      .i_bready (i_axil_bready),
      .o_bresp  (o_axil_bresp),
      .i_arvalid(i_axil_arvalid),
      .o_arready(o_axil_arready),
      .i_araddr (i_axil_araddr),
      .i_arprot (i_axil_arprot),
      .o_rvalid (o_axil_rvalid),
      .i_rready (i_axil_rready),
      .o_rdata  (o_axil_rdata),
      .o_rresp  (o_axil_rresp),
      .o_wr_req (wr_req),
      .o_wr_addr(wr_addr),
      .o_wr_data(wr_data),
      .o_wr_strb(wr_strb),
      .i_wr_done(wr_done),
      .i_wr_resp(wr_resp),
      .o_rd_req (rd_req),
      .o_rd_addr(rd_addr),
      .i_rd_done(rd_done),
      .i_rd_data(rd_data),
      .i_rd_resp(rd_resp)
  );

  mrm_regfile u_regfile (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n),
      .i_wr_req           (wr_req),
      .i_wr_addr          (wr_addr),
      .i_wr_data          (wr_data),
      .i_wr_strb          (wr_strb),
      .o_wr_done          (wr_done),
      .o_wr_resp          (wr_resp),
      .i_rd_req           (rd_req),
      .i_rd_addr          (rd_addr),
      .o_rd_done          (rd_done),
      .o_rd_data          (rd_data),
      .o_rd_resp          (rd_resp),
      .o_cfg              (cfg),
      .i_stat             (stat),
      .o_coef_commit      (coef_commit),
      .o_coef_commit_bank (coef_commit_bank),
      .o_drop_clr         (drop_clr),
      .i_rail_cause       (rail_cause),
      .i_phase_cause      (phase_cause),
      .i_rail_trip        (rail_trip),
      .o_rail_cause_clr   (rail_cause_clr),
      .o_phase_cause_clr  (phase_cause_clr),
      .i_time             (time_now),
      .o_time_load        (time_load),
      .o_time_load_value  (time_load_value),
      .o_hint_push        (hint_push),
      .o_hint_ts          (hint_ts),
      .o_hint_tag         (hint_tag),
      .o_hint_load        (hint_load),
      .o_hint_dur         (hint_dur),
      .i_hint_push_done   (hint_push_done),
      .i_hint_push_result (hint_push_result),
      .o_hint_cancel      (hint_cancel),
      .o_hint_cancel_tag  (hint_cancel_tag),
      .o_hint_pop         (hint_pop),
      .i_hint_event_valid (hint_event_valid),
      .i_hint_event       (hint_event),
      .i_hint_live_count  (hint_live_count),
      .i_hint_log_count   (hint_log_count),
      .i_hint_empty       (hint_empty),
      .i_hint_drops       (hint_drops),
      .o_hint_drops_clr   (hint_drops_clr),
      .o_irq              (o_irq)
  );

  mrm_timebase u_timebase (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_load      (time_load),
      .i_load_value(time_load_value),
      .o_time      (time_now)
  );

  mrm_hint_sched u_hint (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_time         (time_now),
      .i_push         (hint_push),
      .i_push_ts      (hint_ts),
      .i_push_tag     (hint_tag),
      .i_push_load    (hint_load),
      .i_push_dur     (hint_dur),
      .o_push_done    (hint_push_done),
      .o_push_result  (hint_push_result),
      .i_cancel       (hint_cancel),
      .i_cancel_tag   (hint_cancel_tag),
      .i_pop          (hint_pop),
      .o_event_valid  (hint_event_valid),
      .o_event        (hint_event),
      .o_live_count   (hint_live_count),
      .o_log_count    (hint_log_count),
      .o_empty        (hint_empty),
      .o_drops        (hint_drops),
      .i_drops_clr    (hint_drops_clr),
      .i_rank_wake_lat(rank_wake_lat),
      .i_rank_on_full (rank_on_full),
      .i_usable_count (usable_count),
      .o_prearm       (prearm),
      .o_hold         (hold)
  );

  // ---------------------------------------------------------------------------
  // Sense front end
  // ---------------------------------------------------------------------------
  mrm_sense_imon u_sense_imon (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_cfg       (cfg),
      .i_imon_valid(i_imon_valid),
      .i_imon_data (i_imon_data),
      .i_switching (switching),
      .i_wrap      (wrap),
      .o_cal_valid (cal_valid),
      .o_cal_phase (cal_phase),
      .o_cal_data  (cal_data),
      .o_avg       (iavg),
      .o_raw_avg   (iraw_avg),
      .o_zc        (zc),
      .o_itot_valid(itot_valid),
      .o_itot      (itot)
  );

  mrm_sense_volt u_sense_volt (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_cfg       (cfg),
      .i_verr_valid(i_verr_valid),
      .i_verr_data (i_verr_data),
      .i_vin_valid (i_vin_valid),
      .i_vin_data  (i_vin_data),
      .o_err_valid (err_valid),
      .o_err_raw   (err_raw),
      .o_err_filt  (err_filt),
      .o_vinf_valid(vinf_valid),
      .o_vinf      (vinf)
  );

  // ---------------------------------------------------------------------------
  // Compensator
  // ---------------------------------------------------------------------------
  mrm_comp u_comp (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_err_valid       (err_valid),
      .i_err_raw         (err_raw),
      .i_err_filt        (err_filt),
      .i_itot_valid      (itot_valid),
      .i_itot            (itot),
      .i_share_valid     (share_valid),
      .i_share           (share),
      .i_ff_valid        (ff_valid),
      .i_ff              (ff),
      .i_ff_stale        (ff_stale),
      .i_rv_valid        (rv_valid),
      .i_rv              (rv),
      .i_rv_ok           (rv_ok),
      .i_rail_run        (rail_run),
      .i_phases_ready    (phases_ready),
      .i_trunc_flag      (trunc_flag),
      .o_accept          (comp_accept),
      .i_bank            (bank),
      .i_bank_change     (bank_change),
      .i_coef_commit     (coef_commit),
      .i_coef_commit_bank(coef_commit_bank),
      .i_drop_clr        (drop_clr),
      .o_duty_valid      (duty_valid),
      .o_duty            (duty),
      .o_loop_state      (loop_state),
      .o_fast            (fast),
      .o_ss_skip         (ss_skip),
      .o_ss_timeout      (ss_timeout),
      .o_e_valid         (e_valid),
      .o_e               (e_value),
      .o_droop           (droop),
      .o_u               (comp_u),
      .o_integ           (comp_i),
      .o_drop_count      (drop_count),
      .o_coef_pending    (coef_pending)
  );

  // ---------------------------------------------------------------------------
  // Divider
  // ---------------------------------------------------------------------------
  mrm_div_arb u_div (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_vinf_valid (vinf_valid),
      .i_vinf       (vinf),
      .i_vin_uv     (vin_uv),
      .i_itot_valid (itot_valid),
      .i_itot       (itot),
      .i_n8         (n8),
      .o_ff_valid   (ff_valid),
      .o_ff         (ff),
      .o_ff_stale   (ff_stale),
      .o_share_valid(share_valid),
      .o_share      (share),
      .o_rv_valid   (rv_valid),
      .o_rv         (rv),
      .o_rv_ok      (rv_ok)
  );

  // ---------------------------------------------------------------------------
  // Phase manager
  // ---------------------------------------------------------------------------
  mrm_phase_mgr u_phase (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_usable          (usable),
      .i_ready_sync      (ready_sync),
      .i_rail_run        (rail_run),
      .i_force_low       (force_low),
      .i_truncated       (truncated),
      .i_loop_state      (loop_state),
      .i_fast            (fast),
      .i_itot_valid      (itot_valid),
      .i_itot            (itot),
      .i_avg             (iavg),
      .i_share_valid     (share_valid),
      .i_share           (share),
      .i_period_start    (period_start),
      .i_output_skip     (output_skip),
      .i_prearm          (prearm),
      .i_hold            (hold),
      .o_phase_en        (o_phase_en),
      .o_switching       (switching),
      .o_slot            (slot),
      .o_n_switching     (n_switching),
      .o_n_target        (n_target),
      .o_trim            (trim),
      .o_n8              (n8),
      .o_phases_ready    (phases_ready),
      .o_bank            (bank),
      .o_bank_change     (bank_change),
      .o_rank_wake_lat   (rank_wake_lat),
      .o_rank_on_full    (rank_on_full),
      .o_usable_count    (usable_count),
      .o_evt_wake_timeout(evt_wake_timeout),
      .o_evt_ready_stuck (evt_ready_stuck),
      .o_evt_ready_lost  (evt_ready_lost),
      .o_phase_state     (phase_state),
      .o_ramp            (ramp),
      .o_weight          (weight),
      .o_wake_lat        (wake_lat),
      .o_est             (est)
  );

  // ---------------------------------------------------------------------------
  // DPWM
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int p = 0; p < NPH; p++) begin
      ramp_in[p] = phase_state[p] == 3'(PH_RAMP_IN);
    end
  end

  mrm_dpwm u_dpwm (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_cfg         (cfg),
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
      .i_ramp_in     (ramp_in),
      .i_itot_valid  (itot_valid),
      .i_itot        (itot),
      .i_drive_ok    (drive_ok),
      .i_truncate    (truncate),
      .i_oc_hold     (oc_hold),
      .i_force_low   (force_low),
      .i_zc          (zc),
      .o_pwm         (o_pwm),
      .o_period_start(period_start),
      .o_truncated   (truncated),
      .o_output_skip (output_skip),
      .o_wrap        (wrap)
  );

  // ---------------------------------------------------------------------------
  // Protection
  // ---------------------------------------------------------------------------
  // Phases ON at full weight
  always_comb begin
    for (int p = 0; p < NPH; p++) begin
      phase_on[p] = phase_state[p] == 3'(PH_ON);
    end
  end

  mrm_protect u_protect (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_imon_valid      (i_imon_valid),
      .i_imon_data       (i_imon_data),
      .i_err_valid       (err_valid),
      .i_err_raw         (err_raw),
      .i_vinf_valid      (vinf_valid),
      .i_vinf            (vinf),
      .i_ready_sync      (ready_sync),
      .i_fault_sync      (fault_sync),
      .i_phase_en        (o_phase_en),
      .i_loop_state      (loop_state),
      .i_period_start    (period_start),
      .i_truncated       (truncated),
      .i_switching       (switching),
      .i_phase_on        (phase_on),
      .i_accept          (comp_accept),
      .o_trunc_flag      (trunc_flag),
      .i_ss_timeout      (ss_timeout),
      .i_evt_wake_timeout(evt_wake_timeout),
      .i_evt_ready_stuck (evt_ready_stuck),
      .i_evt_ready_lost  (evt_ready_lost),
      .i_rail_cause_clr  (rail_cause_clr),
      .i_phase_cause_clr (phase_cause_clr),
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
  // Telemetry
  // ---------------------------------------------------------------------------
  always_comb begin
    stat              = '0;
    stat.loop_state   = loop_state;
    stat.fast_active  = fast;
    stat.ff_stale     = ff_stale;
    stat.vin_uv       = vin_uv;
    stat.n_switching  = n_switching;
    stat.n_target     = n_target;
    stat.usable       = usable;
    stat.switching    = switching;
    stat.phase_state  = phase_state;
    stat.weight       = weight;
    stat.phase_en     = o_phase_en;
    stat.ready_sync   = ready_sync;
    stat.wake_lat     = wake_lat;
    stat.ical_avg     = iavg;
    stat.iraw_avg     = iraw_avg;
    stat.trim         = trim;
    stat.itotal       = itot_hold_r;
    stat.vin_filt     = vinf;
    stat.ff           = ff;
    stat.duty         = duty;
    stat.comp_u       = comp_u;
    stat.comp_i       = comp_i;
    stat.est          = est;
    stat.share        = share;
    stat.drop_count   = drop_count;
    stat.coef_pending = coef_pending;
  end

  // The sense unit presents the total only with its strobe
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      itot_hold_r <= '0;
    end else if (itot_valid) begin
      itot_hold_r <= itot;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_bus_idle_in_reset : assert property (@(posedge i_clk)
      !i_rst_n |-> !o_axil_awready && !o_axil_wready && !o_axil_arready);
  a_outputs_in_reset : assert property (@(posedge i_clk)
      !rst_n |=> (o_phase_en == '0) && !o_irq && (o_pwm == {NPH{PWM_TRI}}));

  for (genvar p = 0; p < NPH; p++) begin : g_phase_check
    // The output flop follows drive_ok one cycle later
    a_no_drive_unready : assert property (@(posedge i_clk) disable iff (!rst_n)
        (o_pwm[p] != PWM_TRI) && ($past(o_pwm[p]) == PWM_TRI) |->
        $past(ready_sync[p]) && $past(o_phase_en[p]));
  end
`endif

endmodule
