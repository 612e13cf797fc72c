// =============================================================================
// mrm_regfile_cfg.sv : configuration registers and coefficient shadow set
// =============================================================================

module mrm_regfile_cfg
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    // Write, word address
    input  logic        i_wr_req,
    input  addr_t       i_wr_word,
    input  data_t       i_wr_data,
    input  logic  [3:0] i_wr_strb,
    output logic        o_wr_hit,
    output logic        o_wr_legal,
    // Read, word address
    input  addr_t       i_rd_word,
    output logic        o_rd_hit,
    output data_t       o_rd_data,
    // Configuration
    input  logic        i_rail_trip,
    output cfg_t        o_cfg
);

  typedef struct packed {
    logic  hit;
    data_t data;
  } view_t;

  // The functions take whole addresses and words and use only some bits of them
  // verilator lint_off UNUSEDSIGNAL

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
    cfg.skip_margin   = RST_SKIP_MARGIN;
    cfg.skip_k        = RST_SKIP_K;
    cfg.duty_min      = RST_DUTY_MIN;
    cfg.duty_max      = RST_DUTY_MAX;
    cfg.vref          = RST_VREF;
    cfg.ss_step       = RST_SS_STEP;
    cfg.ss_timeout    = RST_SS_TIMEOUT;
    cfg.fp_entry      = RST_FP_ENTRY;
    cfg.fp_exit       = RST_FP_EXIT;
    cfg.fp_slope      = RST_FP_SLOPE;
    cfg.fp_max_on     = RST_FP_MAX_ON;
    cfg.fp_holdoff    = RST_FP_HOLDOFF;
    cfg.settle_band   = RST_SETTLE_BAND;
    cfg.settle_count  = RST_SETTLE_COUNT;
    cfg.ll_k          = RST_LL_K;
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
      A_SS_STEP:               view.data = {cfg.ss_timeout, cfg.ss_step};
      A_RLL: begin
        view.data[RLL_W-1:0]        = cfg.rll;
        view.data[LL_K_LSB+:LL_K_W] = cfg.ll_k;
      end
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
      A_FP_SETTLE: begin
        view.data[SETTLE_BAND_LSB+:SETTLE_BAND_W]   = cfg.settle_band;
        view.data[SETTLE_COUNT_LSB+:SETTLE_COUNT_W] = cfg.settle_count;
      end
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
      A_SKIP_MARGIN:           view.data = {8'd0, cfg.skip_k, 4'd0, cfg.skip_margin};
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
      A_SS_STEP:               {result.ss_timeout, result.ss_step} = data;
      A_RLL: begin
        result.rll  = data[RLL_W-1:0];
        result.ll_k = data[LL_K_LSB+:LL_K_W];
      end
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
      A_FP_SETTLE: begin
        result.settle_band  = data[SETTLE_BAND_LSB+:SETTLE_BAND_W];
        result.settle_count = data[SETTLE_COUNT_LSB+:SETTLE_COUNT_W];
      end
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
      A_SKIP_MARGIN:           {result.skip_k, result.skip_margin} = {data[23:16], data[MARGIN_W-1:0]};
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
      A_FP_SETTLE: begin
        legal = (data[SETTLE_BAND_LSB+:SETTLE_BAND_W] >= settle_band_t'(SETTLE_BAND_MIN))
             && (data[SETTLE_BAND_LSB+:SETTLE_BAND_W] <= settle_band_t'(SETTLE_BAND_MAX))
             && (data[SETTLE_COUNT_LSB+:SETTLE_COUNT_W] >= settle_count_t'(SETTLE_COUNT_MIN));
      end
      A_EST_CFG: begin
        legal = (data[4:0] >= 5'(EST_K_MIN)) && (data[4:0] <= 5'(EST_K_MAX));
      end
      A_RLL: begin
        legal = (data[LL_K_LSB+:LL_K_W] <= ll_k_t'(LL_K_MAX));
      end
      A_SKIP_MARGIN: begin
        legal = (data[MARGIN_W-1:0] != '0);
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

  cfg_t  cfg_r;
  cfg_t  cfg_nxt;
  view_t wr_view;
  data_t wr_merged;
  logic  wr_legal;
  view_t rd_view;

  assign wr_view   = cfg_view(cfg_r, i_wr_word);
  assign wr_merged = merge(wr_view.data, i_wr_data, strobe_mask(i_wr_strb));
  assign wr_legal  = cfg_legal(i_wr_word, wr_merged);
  assign rd_view   = cfg_view(cfg_r, i_rd_word);

  always_comb begin
    cfg_nxt = cfg_r;
    if (i_wr_req && wr_view.hit && wr_legal) begin
      cfg_nxt = cfg_update(cfg_r, i_wr_word, wr_merged);
    end

    // A rail trip wins over a write of RAIL_EN in the same cycle
    if (i_rail_trip) begin
      cfg_nxt.rail_en = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= CFG_RESET;
    end else begin
      cfg_r <= cfg_nxt;
    end
  end

  assign o_wr_hit   = wr_view.hit;
  assign o_wr_legal = wr_legal;
  assign o_rd_hit   = rd_view.hit;
  assign o_rd_data  = rd_view.data;
  assign o_cfg      = cfg_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Rail trip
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
  a_skip_margin_range :
  assert property (o_cfg.skip_margin != '0);
  a_settle_band_range :
  assert property (o_cfg.settle_band >= settle_band_t'(SETTLE_BAND_MIN) &&
      o_cfg.settle_band <= settle_band_t'(SETTLE_BAND_MAX));
  a_settle_count_range :
  assert property (o_cfg.settle_count >= settle_count_t'(SETTLE_COUNT_MIN));
  a_ll_k_range :
  assert property (o_cfg.ll_k <= ll_k_t'(LL_K_MAX));
`endif

endmodule
