// =============================================================================
// mrm_regfile.sv : register map, interrupt and hint register front end
// =============================================================================

module mrm_regfile
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // Access requests
    input  logic                         i_wr_req,
    input  addr_t                        i_wr_addr,
    input  data_t                        i_wr_data,
    input  logic         [          3:0] i_wr_strb,
    output logic                         o_wr_done,
    output logic         [          1:0] o_wr_resp,
    input  logic                         i_rd_req,
    input  addr_t                        i_rd_addr,
    output logic                         o_rd_done,
    output data_t                        o_rd_data,
    output logic         [          1:0] o_rd_resp,
    // Configuration and telemetry
    output cfg_t                         o_cfg,
    input  stat_t                        i_stat,
    output logic                         o_coef_commit,
    output bank_t                        o_coef_commit_bank,
    output logic                         o_drop_clr,
    // Causes
    input  rail_cause_t                  i_rail_cause,
    input  phase_cause_t [      NPH-1:0] i_phase_cause,
    input  logic                         i_rail_trip,
    output rail_cause_t                  o_rail_cause_clr,
    output phase_cause_t [      NPH-1:0] o_phase_cause_clr,
    // Time base
    input  time_t                        i_time,
    output logic                         o_time_load,
    output time_t                        o_time_load_value,
    // Hint scheduler
    output logic                         o_hint_push,
    output time_t                        o_hint_ts,
    output hint_tag_t                    o_hint_tag,
    output hint_load_t                   o_hint_load,
    output hint_dur_t                    o_hint_dur,
    input  logic                         i_hint_push_done,
    input  hint_push_e                   i_hint_push_result,
    output logic                         o_hint_cancel,
    output hint_tag_t                    o_hint_cancel_tag,
    output logic                         o_hint_pop,
    input  logic                         i_hint_event_valid,
    input  hint_event_t                  i_hint_event,
    input  logic         [ HINT_IDX_W:0] i_hint_live_count,
    input  logic         [EVLOG_IDX_W:0] i_hint_log_count,
    input  logic                         i_hint_empty,
    input  logic         [         15:0] i_hint_drops,
    output logic                         o_hint_drops_clr,
    // Interrupt
    output logic                         o_irq
);

  // ---------------------------------------------------------------------------
  // Local types and constants
  // ---------------------------------------------------------------------------
  localparam int TIME_HI_W = TIME_W - DATA_W;
  localparam int SECTION_W = 4;

  typedef struct packed {
    logic  hit;
    data_t data;
  } view_t;

  typedef enum logic [1:0] {
    SECTION_CFG  = 2'd0,
    SECTION_STAT = 2'd1,
    SECTION_TELE = 2'd2,
    SECTION_HINT = 2'd3
  } section_e;

  localparam int HSTATUS_LOG_LSB = 8;
  localparam int HEVENT_OUTCOME_LSB = 8;
  localparam int HEVENT_VALID = 31;
  localparam int COMMIT_PENDING = 8;

  localparam data_t IRQ_EN_MASK = (data_t'((1 << RAIL_CAUSE_W) - 1) << IRQ_RAIL_LSB)
                                | (data_t'((1 << PHASE_CAUSE_W) - 1) << IRQ_PHASE_LSB)
                                | (data_t'(1) << IRQ_HINT_EVENT)
                                | (data_t'(1) << IRQ_HINT_ERROR);
  localparam addr_t WORD_MASK = ~addr_t'(3);

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // The helpers take whole addresses and words and use only some bits of them
  // verilator lint_off UNUSEDSIGNAL
  function automatic data_t strobe_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic data_t merge(data_t old_word, data_t new_word, data_t mask);
    return (old_word & ~mask) | (new_word & mask);
  endfunction

  function automatic logic [PH_IDX_W-1:0] phase_of(addr_t addr);
    return addr[PH_IDX_W+1:2];
  endfunction

  function automatic logic in_block(addr_t addr, addr_t base);
    return addr[ADDR_W-1:PH_IDX_W+2] == base[ADDR_W-1:PH_IDX_W+2];
  endfunction

  function automatic data_t sign_extend(logic [DATA_W-1:0] value, int width);
    data_t result;
    for (int b = 0; b < DATA_W; b++) begin
      result[b] = (b < width) ? value[b] : value[width-1];
    end
    return result;
  endfunction

  // Sections of the map: configuration below 0x100, status and causes up to
  // 0x13C, telemetry from 0x140 and hints from 0x200
  function automatic section_e section_of(addr_t addr);
    unique case (addr[9:8])
      2'd0:    return SECTION_CFG;
      2'd1:    return (addr[7:6] == 2'd0) ? SECTION_STAT : SECTION_TELE;
      default: return SECTION_HINT;
    endcase
  endfunction

  // Reset values of the configuration
  function automatic cfg_t cfg_reset_value();
    cfg_t cfg;
    cfg               = '0;
    cfg.n_cfg         = RST_N_CFG;
    cfg.n_min         = RST_N_MIN;
    cfg.populated     = RST_POPULATED;
    cfg.period        = RST_PERIOD;
    cfg.min_on        = RST_MIN_ON;
    cfg.min_off       = RST_MIN_OFF;
    cfg.duty_min      = RST_DUTY_MIN;
    cfg.duty_max      = RST_DUTY_MAX;
    cfg.vref          = RST_VREF;
    cfg.ss_step       = RST_SS_STEP;
    cfg.fp_entry      = RST_FP_ENTRY;
    cfg.fp_exit       = RST_FP_EXIT;
    cfg.fp_slope      = RST_FP_SLOPE;
    cfg.fp_max_on     = RST_FP_MAX_ON;
    cfg.fp_holdoff    = RST_FP_HOLDOFF;
    cfg.est_k         = RST_EST_K;
    cfg.dwell         = RST_DWELL;
    cfg.wake_timeout  = RST_WAKE_TIMEOUT;
    cfg.wake_default  = RST_WAKE_DEFAULT;
    cfg.off_min       = RST_OFF_MIN;
    cfg.stuck_timeout = RST_STUCK_TIMEOUT;
    cfg.avg_shift     = RST_AVG_SHIFT;
    cfg.vin_shift     = RST_VIN_SHIFT;
    cfg.err_shift     = RST_ERR_SHIFT;
    cfg.cal_gain      = {NPH{RST_CAL_GAIN}};
    cfg.cal_offset    = {NPH{RST_CAL_OFFSET}};
    cfg.oc_limit      = {NPH{RST_OC_LIMIT}};
    cfg.oc_count      = RST_OC_COUNT;
    cfg.ov_th         = RST_OV_TH;
    cfg.ov_count      = RST_OV_COUNT;
    cfg.uv_th         = RST_UV_TH;
    cfg.uv_count      = RST_UV_COUNT;
    cfg.vinuv_th      = RST_VINUV_TH;
    cfg.vinuv_hyst    = RST_VINUV_HYST;
    cfg.hint_margin   = RST_HINT_MARGIN;
    return cfg;
  endfunction

  // Configuration register as software sees it
  function automatic view_t cfg_view(cfg_t cfg, addr_t addr);
    view_t view;
    view = '{hit: 1'b1, data: '0};
    unique case (addr)
      A_CTRL: begin
        view.data[CTRL_RAIL_EN]     = cfg.rail_en;
        view.data[CTRL_AUTO]        = cfg.auto_mode;
        view.data[CTRL_SKIP_EN]     = cfg.skip_en;
        view.data[CTRL_LL_EN]       = cfg.ll_en;
        view.data[CTRL_PREFETCH_EN] = cfg.prefetch_en;
        view.data[CTRL_SLOPE_EN]    = cfg.slope_en;
      end
      A_PHASE_CFG:             view.data[15:0] = {cfg.populated, cfg.n_min, cfg.n_cfg};
      A_PERIOD:                view.data[PERIOD_W-1:0] = cfg.period;
      A_MIN_TIME:              view.data[15:0] = {cfg.min_off, cfg.min_on};
      A_DUTY_LIM:              view.data = {cfg.duty_max, cfg.duty_min};
      A_VREF:                  view.data[15:0] = cfg.vref;
      A_SS_STEP:               view.data[15:0] = cfg.ss_step;
      A_RLL:                   view.data[15:0] = cfg.rll;
      A_BANK_MAP:              view.data[2*NPH-1:0] = cfg.bank_map;
      A_COEF_BASE + 12'h000:   view.data = sign_extend(DATA_W'(cfg.coef_shadow.ki), COEF_W);
      A_COEF_BASE + 12'h004:   view.data = sign_extend(DATA_W'(cfg.coef_shadow.b0), COEF_W);
      A_COEF_BASE + 12'h008:   view.data = sign_extend(DATA_W'(cfg.coef_shadow.b1), COEF_W);
      A_COEF_BASE + 12'h00C:   view.data = sign_extend(DATA_W'(cfg.coef_shadow.b2), COEF_W);
      A_COEF_BASE + 12'h010:   view.data = sign_extend(DATA_W'(cfg.coef_shadow.a1), COEF_W);
      A_COEF_BASE + 12'h014:   view.data = sign_extend(DATA_W'(cfg.coef_shadow.a2), COEF_W);
      A_COEF_BASE + 12'h018:   view.data = sign_extend(DATA_W'(cfg.coef_shadow.g), COEF_W);
      A_FP_ENTRY:              view.data[15:0] = cfg.fp_entry;
      A_FP_EXIT:               view.data[15:0] = cfg.fp_exit;
      A_FP_SLOPE:              view.data[15:0] = cfg.fp_slope;
      A_FP_TIME:               view.data = {cfg.fp_holdoff, cfg.fp_max_on};
      A_EST_CFG:               view.data[4:0] = cfg.est_k;
      A_HYST:                  view.data[15:0] = cfg.hyst;
      A_DWELL:                 view.data = cfg.dwell;
      A_ADD_TH_BASE + 12'h000: view.data = {cfg.add_th[1], cfg.add_th[0]};
      A_ADD_TH_BASE + 12'h004: view.data = {cfg.add_th[3], cfg.add_th[2]};
      A_ADD_TH_BASE + 12'h008: view.data = {cfg.add_th[5], cfg.add_th[4]};
      A_ADD_TH_BASE + 12'h00C: view.data[15:0] = cfg.add_th[6];
      A_WAKE_TIMEOUT:          view.data = cfg.wake_timeout;
      A_WAKE_DEFAULT:          view.data[WAKE_LAT_W-1:0] = cfg.wake_default;
      A_OFF_MIN:               view.data = cfg.off_min;
      A_STUCK_TIMEOUT:         view.data = cfg.stuck_timeout;
      A_BAL_GAIN:              view.data = {cfg.bal_ki, cfg.bal_kp};
      A_BAL_LIM:               view.data[14:0] = cfg.bal_lim;
      A_SENSE_CFG:             view.data[11:0] = {cfg.err_shift, cfg.vin_shift, cfg.avg_shift};
      A_ZC_TH:                 view.data[15:0] = cfg.zc_th;
      A_OC_CFG:                view.data[7:0] = cfg.oc_count;
      A_OV_CFG:                view.data[23:0] = {cfg.ov_count, 6'd0, cfg.ov_th};
      A_UV_CFG:                view.data[23:0] = {cfg.uv_count, 6'd0, cfg.uv_th};
      A_VINUV_CFG:             view.data = {cfg.vinuv_hyst, cfg.vinuv_th};
      A_HINT_CFG:              view.data[3:0] = cfg.hint_margin;
      default: begin
        if (in_block(addr, A_CAL_BASE)) begin
          view.data[27:0] = {cfg.cal_offset[phase_of(addr)], cfg.cal_gain[phase_of(addr)]};
        end else if (in_block(addr, A_OCL_BASE)) begin
          view.data[IMON_W-1:0] = cfg.oc_limit[phase_of(addr)];
        end else begin
          view.hit = 1'b0;
        end
      end
    endcase
    return view;
  endfunction

  // Field update from a merged register word
  function automatic cfg_t cfg_update(cfg_t cfg, addr_t addr, data_t data);
    cfg_t result;
    result = cfg;
    unique case (addr)
      A_CTRL: begin
        result.rail_en     = data[CTRL_RAIL_EN];
        result.auto_mode   = data[CTRL_AUTO];
        result.skip_en     = data[CTRL_SKIP_EN];
        result.ll_en       = data[CTRL_LL_EN];
        result.prefetch_en = data[CTRL_PREFETCH_EN];
        result.slope_en    = data[CTRL_SLOPE_EN];
      end
      A_PHASE_CFG:             {result.populated, result.n_min, result.n_cfg} = data[15:0];
      A_PERIOD:                result.period = data[PERIOD_W-1:0];
      A_MIN_TIME:              {result.min_off, result.min_on} = data[15:0];
      A_DUTY_LIM:              {result.duty_max, result.duty_min} = data;
      A_VREF:                  result.vref = data[15:0];
      A_SS_STEP:               result.ss_step = data[15:0];
      A_RLL:                   result.rll = data[15:0];
      A_BANK_MAP:              result.bank_map = data[2*NPH-1:0];
      A_COEF_BASE + 12'h000:   result.coef_shadow.ki = data[COEF_W-1:0];
      A_COEF_BASE + 12'h004:   result.coef_shadow.b0 = data[COEF_W-1:0];
      A_COEF_BASE + 12'h008:   result.coef_shadow.b1 = data[COEF_W-1:0];
      A_COEF_BASE + 12'h00C:   result.coef_shadow.b2 = data[COEF_W-1:0];
      A_COEF_BASE + 12'h010:   result.coef_shadow.a1 = data[COEF_W-1:0];
      A_COEF_BASE + 12'h014:   result.coef_shadow.a2 = data[COEF_W-1:0];
      A_COEF_BASE + 12'h018:   result.coef_shadow.g = data[COEF_W-1:0];
      A_FP_ENTRY:              result.fp_entry = data[15:0];
      A_FP_EXIT:               result.fp_exit = data[15:0];
      A_FP_SLOPE:              result.fp_slope = data[15:0];
      A_FP_TIME:               {result.fp_holdoff, result.fp_max_on} = data;
      A_EST_CFG:               result.est_k = data[4:0];
      A_HYST:                  result.hyst = data[15:0];
      A_DWELL:                 result.dwell = data;
      A_ADD_TH_BASE + 12'h000: {result.add_th[1], result.add_th[0]} = data;
      A_ADD_TH_BASE + 12'h004: {result.add_th[3], result.add_th[2]} = data;
      A_ADD_TH_BASE + 12'h008: {result.add_th[5], result.add_th[4]} = data;
      A_ADD_TH_BASE + 12'h00C: result.add_th[6] = data[15:0];
      A_WAKE_TIMEOUT:          result.wake_timeout = data;
      A_WAKE_DEFAULT:          result.wake_default = data[WAKE_LAT_W-1:0];
      A_OFF_MIN:               result.off_min = data;
      A_STUCK_TIMEOUT:         result.stuck_timeout = data;
      A_BAL_GAIN:              {result.bal_ki, result.bal_kp} = data;
      A_BAL_LIM:               result.bal_lim = data[14:0];
      A_SENSE_CFG:             {result.err_shift, result.vin_shift, result.avg_shift} = data[11:0];
      A_ZC_TH:                 result.zc_th = data[15:0];
      A_OC_CFG:                result.oc_count = data[7:0];
      A_OV_CFG: begin
        result.ov_th    = data[VERR_W-1:0];
        result.ov_count = data[23:16];
      end
      A_UV_CFG: begin
        result.uv_th    = data[VERR_W-1:0];
        result.uv_count = data[23:16];
      end
      A_VINUV_CFG:             {result.vinuv_hyst, result.vinuv_th} = data;
      A_HINT_CFG:              result.hint_margin = data[3:0];
      default: begin
        if (in_block(addr, A_CAL_BASE)) begin
          result.cal_gain[phase_of(addr)]   = data[GAIN_W-1:0];
          result.cal_offset[phase_of(addr)] = data[16+:IMON_W];
        end else if (in_block(addr, A_OCL_BASE)) begin
          result.oc_limit[phase_of(addr)] = data[IMON_W-1:0];
        end
      end
    endcase
    return result;
  endfunction

  // Fields with a legal range
  function automatic logic cfg_legal(addr_t addr, data_t data);
    logic legal;
    legal = 1'b1;
    unique case (addr)
      A_PHASE_CFG: begin
        legal = (data[3:0] >= 4'd1) && (data[3:0] <= 4'(NPH))
             && (data[7:4] >= 4'd1) && (data[7:4] <= 4'(NPH));
      end
      A_PERIOD: begin
        legal = (data[PERIOD_W-1:0] >= period_t'(PERIOD_MIN))
             && (data[PERIOD_W-1:0] <= period_t'(PERIOD_MAX));
      end
      A_EST_CFG: begin
        legal = (data[4:0] >= 5'(EST_K_MIN)) && (data[4:0] <= 5'(EST_K_MAX));
      end
      default: legal = 1'b1;
    endcase
    return legal;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  localparam cfg_t CFG_RESET = cfg_reset_value();

  cfg_t                         cfg_r;
  cfg_t                         cfg_nxt;
  data_t                        irq_en_r;
  data_t                        irq_en_nxt;
  data_t                        time_stage_r;
  data_t                        time_stage_nxt;
  logic         [TIME_HI_W-1:0] time_capture_r;
  data_t                        hint_ts_lo_r;
  data_t                        hint_ts_lo_nxt;
  logic         [TIME_HI_W-1:0] hint_ts_hi_r;
  logic         [TIME_HI_W-1:0] hint_ts_hi_nxt;
  hint_push_e                   hint_result_r;
  hint_push_e                   hint_result_nxt;
  logic         [HSTICKY_W-1:0] hint_sticky_r;
  logic         [HSTICKY_W-1:0] hint_sticky_nxt;
  logic                         hint_wait_r;
  logic                         hint_wait_nxt;

  // Write completion and side effects
  logic                         wr_done_r;
  logic                         wr_done_nxt;
  logic         [          1:0] wr_resp_r;
  logic         [          1:0] wr_resp_nxt;
  logic                         coef_commit_r;
  logic                         coef_commit_nxt;
  bank_t                        coef_bank_r;
  logic                         drop_clr_r;
  logic                         drop_clr_nxt;
  rail_cause_t                  rail_clr_r;
  rail_cause_t                  rail_clr_nxt;
  phase_cause_t [      NPH-1:0] phase_clr_r;
  phase_cause_t [      NPH-1:0] phase_clr_nxt;
  logic                         time_load_r;
  logic                         time_load_nxt;
  time_t                        time_load_value_r;
  logic                         hint_push_r;
  logic                         hint_push_nxt;
  hint_tag_t                    hint_tag_r;
  hint_load_t                   hint_load_r;
  hint_dur_t                    hint_dur_r;
  logic                         hint_cancel_r;
  logic                         hint_cancel_nxt;
  hint_tag_t                    hint_cancel_tag_r;
  logic                         hint_drops_clr_r;
  logic                         hint_drops_clr_nxt;

  // ---------------------------------------------------------------------------
  // Write decode
  // ---------------------------------------------------------------------------
  addr_t                        wr_word;
  data_t                        wr_mask;
  logic                         wr_full;
  view_t                        wr_view;
  data_t                        wr_merged;

  assign wr_word   = i_wr_addr & WORD_MASK;
  assign wr_mask   = strobe_mask(i_wr_strb);
  assign wr_full   = &i_wr_strb;
  assign wr_view   = cfg_view(cfg_r, wr_word);
  assign wr_merged = merge(wr_view.data, i_wr_data, wr_mask);

  always_comb begin
    cfg_nxt            = cfg_r;
    irq_en_nxt         = irq_en_r;
    time_stage_nxt     = time_stage_r;
    hint_ts_lo_nxt     = hint_ts_lo_r;
    hint_ts_hi_nxt     = hint_ts_hi_r;
    hint_result_nxt    = hint_result_r;
    hint_sticky_nxt    = hint_sticky_r;
    hint_wait_nxt      = hint_wait_r;
    wr_done_nxt        = 1'b0;
    wr_resp_nxt        = RESP_OKAY;
    coef_commit_nxt    = 1'b0;
    drop_clr_nxt       = 1'b0;
    rail_clr_nxt       = '0;
    phase_clr_nxt      = '0;
    time_load_nxt      = 1'b0;
    hint_push_nxt      = 1'b0;
    hint_cancel_nxt    = 1'b0;
    hint_drops_clr_nxt = 1'b0;

    if (i_wr_req) begin
      wr_done_nxt = 1'b1;
      if (wr_view.hit) begin
        if (cfg_legal(wr_word, wr_merged)) begin
          cfg_nxt = cfg_update(cfg_r, wr_word, wr_merged);
        end else begin
          wr_resp_nxt = RESP_SLVERR;
        end
      end else begin
        unique case (wr_word) inside
          A_ID, A_STATUS, A_IRQ_STATUS, A_HINT_EVENT, [A_PHASE_STATUS_BASE : A_SHARE]: begin
            wr_resp_nxt = RESP_SLVERR;
          end
          A_COEF_COMMIT: begin
            if (!wr_full || i_stat.coef_pending) begin
              wr_resp_nxt = RESP_SLVERR;
            end else begin
              coef_commit_nxt = 1'b1;
            end
          end
          A_RAIL_CAUSE: rail_clr_nxt = i_wr_data[RAIL_CAUSE_W-1:0] & wr_mask[RAIL_CAUSE_W-1:0];
          A_IRQ_EN:     irq_en_nxt = merge(irq_en_r, i_wr_data, wr_mask) & IRQ_EN_MASK;
          A_DROP_COUNT: drop_clr_nxt = 1'b1;
          A_TIME_LO:    time_stage_nxt = merge(time_stage_r, i_wr_data, wr_mask);
          A_TIME_HI: begin
            if (!wr_full || !i_hint_empty) begin
              wr_resp_nxt = RESP_SLVERR;
            end else begin
              time_load_nxt = 1'b1;
            end
          end
          [A_PHASE_CAUSE_BASE : A_PHASE_CAUSE_BASE + 12'h01C]: begin
            phase_clr_nxt[phase_of(wr_word)] = i_wr_data[PHASE_CAUSE_W-1:0] &
                wr_mask[PHASE_CAUSE_W-1:0];
          end
          A_HINT_TS_LO: hint_ts_lo_nxt = merge(hint_ts_lo_r, i_wr_data, wr_mask);
          A_HINT_TS_HI: begin
            hint_ts_hi_nxt = TIME_HI_W'(merge(DATA_W'(hint_ts_hi_r), i_wr_data, wr_mask));
          end
          A_HINT_CMD: begin
            if (!wr_full) begin
              wr_resp_nxt = RESP_SLVERR;
            end else begin
              hint_push_nxt = 1'b1;
              hint_wait_nxt = 1'b1;
              wr_done_nxt   = 1'b0;
            end
          end
          A_HINT_CANCEL: begin
            if (!wr_full) begin
              wr_resp_nxt = RESP_SLVERR;
            end else begin
              hint_cancel_nxt = 1'b1;
            end
          end
          A_HINT_STATUS: begin
            hint_sticky_nxt = hint_sticky_r
                            & ~(i_wr_data[HSTICKY_LSB+:HSTICKY_W] & wr_mask[HSTICKY_LSB+:HSTICKY_W]);
          end
          A_HINT_DROPS: hint_drops_clr_nxt = 1'b1;
          default:      wr_resp_nxt = RESP_DECERR;
        endcase
      end
    end

    // Hint push completion
    if (hint_wait_r && i_hint_push_done) begin
      hint_wait_nxt   = 1'b0;
      hint_result_nxt = i_hint_push_result;
      wr_done_nxt     = 1'b1;
      wr_resp_nxt     = RESP_SLVERR;
      unique case (i_hint_push_result)
        HPUSH_OK, HPUSH_EXPIRED: wr_resp_nxt = RESP_OKAY;
        HPUSH_FULL:              hint_sticky_nxt[0] = 1'b1;
        HPUSH_TAG_LIVE:          hint_sticky_nxt[1] = 1'b1;
        HPUSH_PREFETCH_OFF:      hint_sticky_nxt[2] = 1'b1;
        HPUSH_TOO_FAR:           hint_sticky_nxt[3] = 1'b1;
        HPUSH_NO_LOG:            hint_sticky_nxt[4] = 1'b1;
        default:                 ;
      endcase
    end

    // A rail trip wins over a write of RAIL_EN in the same cycle
    if (i_rail_trip) begin
      cfg_nxt.rail_en = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r             <= CFG_RESET;
      irq_en_r          <= '0;
      time_stage_r      <= '0;
      hint_ts_lo_r      <= '0;
      hint_ts_hi_r      <= '0;
      hint_result_r     <= HPUSH_OK;
      hint_sticky_r     <= '0;
      hint_wait_r       <= 1'b0;
      wr_done_r         <= 1'b0;
      wr_resp_r         <= RESP_OKAY;
      coef_commit_r     <= 1'b0;
      coef_bank_r       <= '0;
      drop_clr_r        <= 1'b0;
      rail_clr_r        <= '0;
      phase_clr_r       <= '0;
      time_load_r       <= 1'b0;
      time_load_value_r <= '0;
      hint_push_r       <= 1'b0;
      hint_tag_r        <= '0;
      hint_load_r       <= '0;
      hint_dur_r        <= '0;
      hint_cancel_r     <= 1'b0;
      hint_cancel_tag_r <= '0;
      hint_drops_clr_r  <= 1'b0;
    end else begin
      cfg_r            <= cfg_nxt;
      irq_en_r         <= irq_en_nxt;
      time_stage_r     <= time_stage_nxt;
      hint_ts_lo_r     <= hint_ts_lo_nxt;
      hint_ts_hi_r     <= hint_ts_hi_nxt;
      hint_result_r    <= hint_result_nxt;
      hint_sticky_r    <= hint_sticky_nxt;
      hint_wait_r      <= hint_wait_nxt;
      wr_done_r        <= wr_done_nxt;
      wr_resp_r        <= wr_resp_nxt;
      coef_commit_r    <= coef_commit_nxt;
      drop_clr_r       <= drop_clr_nxt;
      rail_clr_r       <= rail_clr_nxt;
      phase_clr_r      <= phase_clr_nxt;
      time_load_r      <= time_load_nxt;
      hint_push_r      <= hint_push_nxt;
      hint_cancel_r    <= hint_cancel_nxt;
      hint_drops_clr_r <= hint_drops_clr_nxt;
      if (coef_commit_nxt) begin
        coef_bank_r <= i_wr_data[BANK_W-1:0];
      end
      if (time_load_nxt) begin
        time_load_value_r <= {i_wr_data[TIME_HI_W-1:0], time_stage_r};
      end
      if (hint_push_nxt) begin
        hint_tag_r  <= i_wr_data[HINT_TAG_W-1:0];
        hint_load_r <= i_wr_data[HINT_TAG_W+:HINT_LOAD_W];
        hint_dur_r  <= i_wr_data[DATA_W-1-:HINT_DUR_W];
      end
      if (hint_cancel_nxt) begin
        hint_cancel_tag_r <= i_wr_data[HINT_TAG_W-1:0];
      end
    end
  end

  assign o_cfg              = cfg_r;
  assign o_wr_done          = wr_done_r;
  assign o_wr_resp          = wr_resp_r;
  assign o_coef_commit      = coef_commit_r;
  assign o_coef_commit_bank = coef_bank_r;
  assign o_drop_clr         = drop_clr_r;
  assign o_rail_cause_clr   = rail_clr_r;
  assign o_phase_cause_clr  = phase_clr_r;
  assign o_time_load        = time_load_r;
  assign o_time_load_value  = time_load_value_r;
  assign o_hint_push        = hint_push_r;
  assign o_hint_ts          = {hint_ts_hi_r, hint_ts_lo_r};
  assign o_hint_tag         = hint_tag_r;
  assign o_hint_load        = hint_load_r;
  assign o_hint_dur         = hint_dur_r;
  assign o_hint_cancel      = hint_cancel_r;
  assign o_hint_cancel_tag  = hint_cancel_tag_r;
  assign o_hint_drops_clr   = hint_drops_clr_r;

  // ---------------------------------------------------------------------------
  // Status words
  // ---------------------------------------------------------------------------
  logic  [NPH-1:0] phase_any;
  logic  [NPH-1:0] phase_irq;
  logic            log_any;
  logic            sticky_any;
  data_t           status_word;
  data_t           irq_status_word;
  data_t           hint_status_word;
  data_t           hint_event_word;

  always_comb begin
    for (int p = 0; p < NPH; p++) begin
      phase_any[p] = |i_phase_cause[p];
      phase_irq[p] = |(i_phase_cause[p] & irq_en_r[IRQ_PHASE_LSB+:PHASE_CAUSE_W]);
    end
  end

  assign log_any    = (i_hint_log_count != '0);
  assign sticky_any = |hint_sticky_r;

  always_comb begin
    status_word        = '0;
    status_word[1:0]   = i_stat.loop_state[1:0];
    status_word[5]     = i_stat.loop_state[2];
    status_word[2]     = i_stat.fast_active;
    status_word[3]     = i_stat.ff_stale;
    status_word[4]     = i_stat.vin_uv;
    status_word[11:8]  = i_stat.n_switching;
    status_word[15:12] = i_stat.n_target;
    status_word[23:16] = i_stat.usable;
    status_word[31:24] = i_stat.switching;
  end

  always_comb begin
    irq_status_word                             = '0;
    irq_status_word[IRQ_RAIL_LSB+:RAIL_CAUSE_W] = i_rail_cause;
    irq_status_word[IRQ_PHASE_LSB+:NPH]         = phase_any;
    irq_status_word[IRQ_HINT_EVENT]             = log_any;
    irq_status_word[IRQ_HINT_ERROR]             = sticky_any;
  end

  always_comb begin
    hint_status_word                                 = '0;
    hint_status_word[HINT_IDX_W:0]                   = i_hint_live_count;
    hint_status_word[HSTATUS_LOG_LSB+:EVLOG_IDX_W+1] = i_hint_log_count;
    hint_status_word[HSTICKY_LSB+:HSTICKY_W]         = hint_sticky_r;
  end

  always_comb begin
    hint_event_word = '0;
    if (i_hint_event_valid) begin
      hint_event_word[HEVENT_VALID]          = 1'b1;
      hint_event_word[HEVENT_OUTCOME_LSB+:3] = i_hint_event.outcome;
      hint_event_word[HINT_TAG_W-1:0]        = i_hint_event.tag;
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  logic irq_r;
  logic irq_nxt;

  assign irq_nxt = (|(i_rail_cause & irq_en_r[IRQ_RAIL_LSB+:RAIL_CAUSE_W]))
                 | (|phase_irq)
                 | (irq_en_r[IRQ_HINT_EVENT] & log_any)
                 | (irq_en_r[IRQ_HINT_ERROR] & sticky_any);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_r <= 1'b0;
    end else begin
      irq_r <= irq_nxt;
    end
  end

  assign o_irq = irq_r;

  // ---------------------------------------------------------------------------
  // Read path
  // ---------------------------------------------------------------------------
  // Each section of the map is muxed into its own register, and the OR of the
  // sections is taken by the read data register of the slave. The wide mux is
  // split over two register stages in this way.
  addr_t                    rd_word;
  section_e                 rd_section;
  view_t                    rd_view;
  data_t    [SECTION_W-1:0] rd_part;
  logic     [          1:0] rd_resp;
  logic                     rd_pop;
  logic                     rd_capture;
  data_t    [SECTION_W-1:0] rd_part_r;
  logic                     rd_done_r;
  logic     [          1:0] rd_resp_r;
  logic                     hint_pop_r;
  data_t                    rd_data;

  assign rd_word = i_rd_addr & WORD_MASK;
  assign rd_view = cfg_view(cfg_r, rd_word);

  always_comb begin
    rd_section = section_of(rd_word);
    rd_part    = '0;
    rd_resp    = RESP_OKAY;
    rd_pop     = 1'b0;
    rd_capture = 1'b0;

    if (rd_word[ADDR_W-1:ADDR_W-2] != 2'b00) begin
      rd_resp = RESP_DECERR;
    end else begin
      unique case (rd_section)
        SECTION_CFG: begin
          if (rd_view.hit) begin
            rd_part[SECTION_CFG] = rd_view.data;
          end else if (rd_word == A_ID) begin
            rd_part[SECTION_CFG] = ID_VALUE;
          end else if (rd_word == A_COEF_COMMIT) begin
            rd_part[SECTION_CFG][COMMIT_PENDING] = i_stat.coef_pending;
          end else begin
            rd_resp = RESP_DECERR;
          end
        end

        SECTION_STAT: begin
          unique case (rd_word) inside
            A_STATUS:     rd_part[SECTION_STAT] = status_word;
            A_RAIL_CAUSE: rd_part[SECTION_STAT][RAIL_CAUSE_W-1:0] = i_rail_cause;
            A_IRQ_EN:     rd_part[SECTION_STAT] = irq_en_r;
            A_IRQ_STATUS: rd_part[SECTION_STAT] = irq_status_word;
            A_DROP_COUNT: rd_part[SECTION_STAT][15:0] = i_stat.drop_count;
            A_TIME_LO: begin
              rd_part[SECTION_STAT] = i_time[DATA_W-1:0];
              rd_capture            = 1'b1;
            end
            A_TIME_HI:    rd_part[SECTION_STAT][TIME_HI_W-1:0] = time_capture_r;
            [A_PHASE_CAUSE_BASE : A_PHASE_CAUSE_BASE + 12'h01C]: begin
              rd_part[SECTION_STAT][PHASE_CAUSE_W-1:0] = i_phase_cause[phase_of(rd_word)];
            end
            default:      rd_resp = RESP_DECERR;
          endcase
        end

        SECTION_TELE: begin
          if (in_block(rd_word, A_PHASE_STATUS_BASE)) begin
            rd_part[SECTION_TELE][2:0]   = i_stat.phase_state[phase_of(rd_word)];
            rd_part[SECTION_TELE][7:4]   = i_stat.weight[phase_of(rd_word)];
            rd_part[SECTION_TELE][8]     = i_stat.phase_en[phase_of(rd_word)];
            rd_part[SECTION_TELE][9]     = i_stat.ready_sync[phase_of(rd_word)];
            rd_part[SECTION_TELE][10]    = i_stat.usable[phase_of(rd_word)];
            rd_part[SECTION_TELE][31:12] = i_stat.wake_lat[phase_of(rd_word)];
          end else if (in_block(rd_word, A_IMON_AVG_BASE)) begin
            rd_part[SECTION_TELE] = {
              i_stat.iraw_avg[phase_of(rd_word)], i_stat.ical_avg[phase_of(rd_word)]
            };
          end else if (in_block(rd_word, A_TRIM_BASE)) begin
            rd_part[SECTION_TELE][TRIM_W-1:0] = i_stat.trim[phase_of(rd_word)];
          end else begin
            unique case (rd_word)
              A_ITOTAL:   rd_part[SECTION_TELE] = sign_extend(DATA_W'(i_stat.itotal), ITOT_W);
              A_VIN_FILT: rd_part[SECTION_TELE][VINF_W-1:0] = i_stat.vin_filt;
              A_FF:       rd_part[SECTION_TELE][FF_W-1:0] = i_stat.ff;
              A_DUTY:     rd_part[SECTION_TELE][DUTY_W-1:0] = i_stat.duty;
              A_COMP_U:   rd_part[SECTION_TELE] = sign_extend(DATA_W'(i_stat.comp_u), U_W);
              A_COMP_I:   rd_part[SECTION_TELE] = sign_extend(DATA_W'(i_stat.comp_i), U_W);
              A_EST:      rd_part[SECTION_TELE] = sign_extend(DATA_W'(i_stat.est), ITOT_W);
              A_SHARE:    rd_part[SECTION_TELE][SHARE_W-1:0] = i_stat.share;
              default:    rd_resp = RESP_DECERR;
            endcase
          end
        end

        SECTION_HINT: begin
          unique case (rd_word)
            A_HINT_TS_LO:  rd_part[SECTION_HINT] = hint_ts_lo_r;
            A_HINT_TS_HI:  rd_part[SECTION_HINT][TIME_HI_W-1:0] = hint_ts_hi_r;
            A_HINT_CMD:    rd_part[SECTION_HINT][2:0] = hint_result_r;
            A_HINT_CANCEL: rd_part[SECTION_HINT] = '0;
            A_HINT_EVENT: begin
              rd_part[SECTION_HINT] = hint_event_word;
              rd_pop                = i_hint_event_valid;
            end
            A_HINT_STATUS: rd_part[SECTION_HINT] = hint_status_word;
            A_HINT_DROPS:  rd_part[SECTION_HINT][15:0] = i_hint_drops;
            default:       rd_resp = RESP_DECERR;
          endcase
        end

        default: rd_resp = RESP_DECERR;
      endcase
    end

    if (rd_resp != RESP_OKAY) begin
      rd_part = '0;
      rd_pop  = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_part_r      <= '0;
      rd_done_r      <= 1'b0;
      rd_resp_r      <= RESP_OKAY;
      hint_pop_r     <= 1'b0;
      time_capture_r <= '0;
    end else begin
      rd_done_r  <= i_rd_req;
      hint_pop_r <= i_rd_req & rd_pop;
      if (i_rd_req) begin
        rd_part_r <= rd_part;
        rd_resp_r <= rd_resp;
      end
      if (i_rd_req && rd_capture) begin
        time_capture_r <= i_time[TIME_W-1:DATA_W];
      end
    end
  end

  always_comb begin
    rd_data = '0;
    for (int s = 0; s < SECTION_W; s++) begin
      rd_data |= rd_part_r[s];
    end
  end

  assign o_rd_done  = rd_done_r;
  assign o_rd_data  = rd_data;
  assign o_rd_resp  = rd_resp_r;
  assign o_hint_pop = hint_pop_r;

  // Byte lanes below a word are implied by the strobes
  logic addr_unused;

  assign addr_unused = ^{i_wr_addr[1:0], i_rd_addr[1:0]};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic wr_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_open_r <= 1'b0;
    end else if (i_wr_req) begin
      wr_open_r <= 1'b1;
    end else if (o_wr_done) begin
      wr_open_r <= 1'b0;
    end
  end

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Request and completion
  a_one_write :
  assert property (i_wr_req |-> !wr_open_r || o_wr_done);
  a_wr_done_owed :
  assert property (o_wr_done |-> wr_open_r);
  a_rd_latency :
  assert property (i_rd_req |=> o_rd_done);
  a_rd_done_owed :
  assert property (o_rd_done |-> $past(i_rd_req));

  // Side effects
  a_push_pulse :
  assert property (o_hint_push |=> !o_hint_push);
  a_push_waits :
  assert property (o_hint_push |-> hint_wait_r);
  a_push_done_owed :
  assert property (i_hint_push_done |-> hint_wait_r);
  a_pop_only_valid :
  assert property (o_hint_pop |-> $past(i_hint_event_valid));
  a_load_only_empty :
  assert property (o_time_load |-> $past(i_hint_empty));
  a_commit_idle :
  assert property (o_coef_commit |-> !$past(i_stat.coef_pending));
  a_trip_clears :
  assert property (i_rail_trip |=> !o_cfg.rail_en);

  // Range-checked fields
  a_period_range :
  assert property (o_cfg.period >= period_t'(PERIOD_MIN) && o_cfg.period <= period_t'(PERIOD_MAX));
  a_n_cfg_range :
  assert property (o_cfg.n_cfg >= 4'd1 && o_cfg.n_cfg <= 4'(NPH));
  a_n_min_range :
  assert property (o_cfg.n_min >= 4'd1 && o_cfg.n_min <= 4'(NPH));
  a_est_k_range :
  assert property (o_cfg.est_k >= 5'(EST_K_MIN) && o_cfg.est_k <= 5'(EST_K_MAX));
`endif

endmodule
