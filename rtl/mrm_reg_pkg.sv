// =============================================================================
// mrm_reg_pkg.sv : register addresses, fields and reset values
// =============================================================================

package mrm_reg_pkg;

  import mrm_pkg::*;

  // Bus widths and responses of the shared slave
  localparam int ADDR_W = mrm_axil_pkg::ADDR_W;
  localparam int DATA_W = mrm_axil_pkg::DATA_W;

  typedef mrm_axil_pkg::addr_t addr_t;
  typedef mrm_axil_pkg::data_t data_t;

  localparam logic [1:0] RESP_OKAY   = mrm_axil_pkg::RESP_OKAY;
  localparam logic [1:0] RESP_SLVERR = mrm_axil_pkg::RESP_SLVERR;
  localparam logic [1:0] RESP_DECERR = mrm_axil_pkg::RESP_DECERR;

  // ---------------------------------------------------------------------------
  // Register access helpers
  // ---------------------------------------------------------------------------
  // The helpers take whole addresses and words and use only some bits of them
  // verilator lint_off UNUSEDSIGNAL
  function automatic data_t strobe_mask(logic [3:0] strb);
    return mrm_axil_pkg::strobe_mask(strb);
  endfunction

  function automatic data_t merge(data_t old_word, data_t new_word, data_t mask);
    return mrm_axil_pkg::merge(old_word, new_word, mask);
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
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Addresses
  // ---------------------------------------------------------------------------
  localparam addr_t A_ID            = 12'h000;
  localparam addr_t A_CTRL          = 12'h004;
  localparam addr_t A_PHASE_CFG     = 12'h008;
  localparam addr_t A_PERIOD        = 12'h00C;
  localparam addr_t A_MIN_TIME      = 12'h010;
  localparam addr_t A_DUTY_LIM      = 12'h014;
  localparam addr_t A_VREF          = 12'h018;
  localparam addr_t A_SS_STEP       = 12'h01C;
  localparam addr_t A_RLL           = 12'h020;
  localparam addr_t A_BANK_MAP      = 12'h024;
  localparam addr_t A_COEF_COMMIT   = 12'h028;
  localparam addr_t A_COEF_BASE     = 12'h030;
  localparam addr_t A_FP_ENTRY      = 12'h050;
  localparam addr_t A_FP_EXIT       = 12'h054;
  localparam addr_t A_FP_SLOPE      = 12'h058;
  localparam addr_t A_FP_TIME       = 12'h05C;
  localparam addr_t A_FP_SETTLE     = 12'h0B8;
  localparam addr_t A_EST_CFG       = 12'h060;
  localparam addr_t A_HYST          = 12'h064;
  localparam addr_t A_DWELL         = 12'h068;
  localparam addr_t A_ADD_TH_BASE   = 12'h06C;
  localparam addr_t A_WAKE_TIMEOUT  = 12'h080;
  localparam addr_t A_WAKE_DEFAULT  = 12'h084;
  localparam addr_t A_OFF_MIN       = 12'h088;
  localparam addr_t A_STUCK_TIMEOUT = 12'h08C;
  localparam addr_t A_BAL_GAIN      = 12'h090;
  localparam addr_t A_BAL_LIM       = 12'h094;
  localparam addr_t A_SENSE_CFG     = 12'h098;
  localparam addr_t A_ZC_TH         = 12'h09C;
  localparam addr_t A_OC_CFG        = 12'h0A0;
  localparam addr_t A_OV_CFG        = 12'h0A4;
  localparam addr_t A_UV_CFG        = 12'h0A8;
  localparam addr_t A_VINUV_CFG     = 12'h0AC;
  localparam addr_t A_HINT_CFG      = 12'h0B0;
  localparam addr_t A_SKIP_MARGIN   = 12'h0B4;
  localparam addr_t A_CAL_BASE      = 12'h0C0;
  localparam addr_t A_OCL_BASE      = 12'h0E0;
  localparam addr_t A_STATUS        = 12'h100;
  localparam addr_t A_RAIL_CAUSE    = 12'h104;
  localparam addr_t A_IRQ_EN        = 12'h10C;
  localparam addr_t A_IRQ_STATUS    = 12'h110;
  localparam addr_t A_DROP_COUNT    = 12'h114;
  localparam addr_t A_TIME_LO       = 12'h118;
  localparam addr_t A_TIME_HI       = 12'h11C;
  localparam addr_t A_PHASE_CAUSE_BASE  = 12'h120;
  localparam addr_t A_PHASE_STATUS_BASE = 12'h140;
  localparam addr_t A_IMON_AVG_BASE = 12'h160;
  localparam addr_t A_TRIM_BASE     = 12'h180;
  localparam addr_t A_ITOTAL        = 12'h1A0;
  localparam addr_t A_VIN_FILT      = 12'h1A4;
  localparam addr_t A_FF            = 12'h1A8;
  localparam addr_t A_DUTY          = 12'h1AC;
  localparam addr_t A_COMP_U        = 12'h1B0;
  localparam addr_t A_COMP_I        = 12'h1B4;
  localparam addr_t A_EST           = 12'h1B8;
  localparam addr_t A_SHARE         = 12'h1BC;
  localparam addr_t A_HINT_TS_LO    = 12'h200;
  localparam addr_t A_HINT_TS_HI    = 12'h204;
  localparam addr_t A_HINT_CMD      = 12'h208;
  localparam addr_t A_HINT_CANCEL   = 12'h20C;
  localparam addr_t A_HINT_EVENT    = 12'h210;
  localparam addr_t A_HINT_STATUS   = 12'h214;
  localparam addr_t A_HINT_DROPS    = 12'h218;

  localparam logic [31:0] ID_VALUE = 32'h4D52_4D31;

  // ---------------------------------------------------------------------------
  // CTRL fields
  // ---------------------------------------------------------------------------
  localparam int CTRL_RAIL_EN     = 0;
  localparam int CTRL_AUTO        = 1;
  localparam int CTRL_SKIP_EN     = 2;
  localparam int CTRL_LL_EN       = 3;
  localparam int CTRL_PREFETCH_EN = 4;
  localparam int CTRL_SLOPE_EN    = 5;

  // ---------------------------------------------------------------------------
  // Configuration seen by the units
  // ---------------------------------------------------------------------------
  typedef logic [15:0] u16_t;
  typedef logic signed [15:0] s16_t;
  localparam int MARGIN_W = 12;
  typedef logic [MARGIN_W-1:0] margin_t;
  localparam int SKIP_K_W = 8;
  typedef logic [SKIP_K_W-1:0] skip_k_t;

  // FP_SETTLE fields and their legal ranges
  localparam int SETTLE_BAND_W    = 12;
  localparam int SETTLE_COUNT_W   = 8;
  localparam int SETTLE_BAND_LSB  = 0;
  localparam int SETTLE_COUNT_LSB = 16;
  localparam int SETTLE_BAND_MIN  = 128;
  localparam int SETTLE_BAND_MAX  = 512;
  localparam int SETTLE_COUNT_MIN = 10;

  typedef logic [SETTLE_BAND_W-1:0]  settle_band_t;
  typedef logic [SETTLE_COUNT_W-1:0] settle_count_t;

  // RLL fields and the range of the droop-filter exponent
  localparam int RLL_W    = 16;
  localparam int LL_K_W   = 4;
  localparam int LL_K_LSB = 16;
  localparam int LL_K_MAX = 10;

  typedef logic [LL_K_W-1:0] ll_k_t;

  typedef struct packed {
    // CTRL
    logic                      rail_en;
    logic                      auto_mode;
    logic                      skip_en;
    logic                      ll_en;
    logic                      prefetch_en;
    logic                      slope_en;
    // PHASE_CFG
    logic [PH_CNT_W-1:0]       n_cfg;
    logic [PH_CNT_W-1:0]       n_min;
    logic [NPH-1:0]            populated;
    // DPWM
    period_t                   period;
    logic [MINT_W-1:0]         min_on;
    logic [MINT_W-1:0]         min_off;
    margin_t                   skip_margin;
    skip_k_t                   skip_k;
    duty_t                     duty_min;
    duty_t                     duty_max;
    // Compensator
    u16_t                      vref;
    u16_t                      ss_step;
    u16_t                      ss_timeout;
    u16_t                      rll;
    ll_k_t                     ll_k;
    logic [2*NPH-1:0]          bank_map;
    coef_set_t                 coef_shadow;
    u16_t                      fp_entry;
    s16_t                      fp_exit;
    u16_t                      fp_slope;
    u16_t                      fp_max_on;
    u16_t                      fp_holdoff;
    settle_band_t              settle_band;
    settle_count_t             settle_count;
    // Phase manager
    logic [4:0]                est_k;
    u16_t                      hyst;
    timer_t                    dwell;
    logic [NPH-2:0][15:0]      add_th;      // index 0 is ADD_TH[2]
    timer_t                    wake_timeout;
    logic [WAKE_LAT_W-1:0]     wake_default;
    timer_t                    off_min;
    timer_t                    stuck_timeout;
    u16_t                      bal_kp;
    u16_t                      bal_ki;
    logic [14:0]               bal_lim;
    // Sense
    logic [3:0]                avg_shift;
    logic [3:0]                vin_shift;
    logic [3:0]                err_shift;
    s16_t                      zc_th;
    logic [NPH-1:0][GAIN_W-1:0] cal_gain;
    logic [NPH-1:0][IMON_W-1:0] cal_offset;
    // Protection
    logic [NPH-1:0][IMON_W-1:0] oc_limit;
    logic [7:0]                oc_count;
    verr_t                     ov_th;
    logic [7:0]                ov_count;
    verr_t                     uv_th;
    logic [7:0]                uv_count;
    u16_t                      vinuv_th;
    u16_t                      vinuv_hyst;
    // Hints
    logic [3:0]                hint_margin;
  } cfg_t;

  // ---------------------------------------------------------------------------
  // Reset values
  // ---------------------------------------------------------------------------
  localparam logic [PH_CNT_W-1:0] RST_N_CFG        = 4'd8;
  localparam logic [PH_CNT_W-1:0] RST_N_MIN        = 4'd1;
  localparam logic [NPH-1:0]      RST_POPULATED    = 8'hFF;
  localparam period_t             RST_PERIOD       = 10'd360;
  localparam logic [MINT_W-1:0]   RST_MIN_ON       = 8'd11;
  localparam logic [MINT_W-1:0]   RST_MIN_OFF      = 8'd18;
  localparam margin_t             RST_SKIP_MARGIN  = 12'd16;
  localparam skip_k_t             RST_SKIP_K       = 8'd114;
  localparam duty_t               RST_DUTY_MIN     = 16'h0000;
  localparam duty_t               RST_DUTY_MAX     = 16'h4000;
  localparam u16_t                RST_VREF         = 16'd9600;
  localparam u16_t                RST_SS_STEP      = 16'd64;
  localparam u16_t                RST_SS_TIMEOUT   = 16'd64;
  localparam u16_t                RST_FP_ENTRY     = 16'hFFFF;
  localparam s16_t                RST_FP_EXIT      = 16'sd0;
  localparam u16_t                RST_FP_SLOPE     = 16'hFFFF;
  localparam u16_t                RST_FP_MAX_ON    = 16'd2;
  localparam u16_t                RST_FP_HOLDOFF   = 16'd64;
  localparam settle_band_t        RST_SETTLE_BAND  = 12'd256;
  localparam settle_count_t       RST_SETTLE_COUNT = 8'd25;
  localparam ll_k_t               RST_LL_K         = 4'd0;
  localparam logic [4:0]          RST_EST_K        = 5'd10;
  localparam timer_t              RST_DWELL        = 32'd36000;
  localparam timer_t              RST_WAKE_TIMEOUT = 32'd36000;
  localparam logic [WAKE_LAT_W-1:0] RST_WAKE_DEFAULT = 20'd10800;
  localparam timer_t              RST_OFF_MIN      = 32'd3600;
  localparam timer_t              RST_STUCK_TIMEOUT = 32'd36000;
  localparam logic [3:0]          RST_AVG_SHIFT    = 4'd6;
  localparam logic [3:0]          RST_VIN_SHIFT    = 4'd2;
  localparam logic [3:0]          RST_ERR_SHIFT    = 4'd0;
  localparam logic [GAIN_W-1:0]   RST_CAL_GAIN     = 16'h4000;
  localparam logic [IMON_W-1:0]   RST_CAL_OFFSET   = 12'd2048;
  localparam logic [IMON_W-1:0]   RST_OC_LIMIT     = 12'hFFF;
  localparam logic [7:0]          RST_OC_COUNT     = 8'd8;
  localparam verr_t               RST_OV_TH        = 10'sd200;
  localparam logic [7:0]          RST_OV_COUNT     = 8'd4;
  localparam verr_t               RST_UV_TH        = -10'sd200;
  localparam logic [7:0]          RST_UV_COUNT     = 8'd4;
  localparam u16_t                RST_VINUV_TH     = 16'd28800;
  localparam u16_t                RST_VINUV_HYST   = 16'd1600;
  localparam logic [3:0]          RST_HINT_MARGIN  = 4'd2;

  // ---------------------------------------------------------------------------
  // Interrupt enable and status bits
  // ---------------------------------------------------------------------------
  localparam int IRQ_RAIL_LSB    = 0;
  localparam int IRQ_PHASE_LSB   = 8;
  localparam int IRQ_HINT_EVENT  = 16;
  localparam int IRQ_HINT_ERROR  = 17;

  // Hint sticky errors in HINT_STATUS
  localparam int HSTICKY_LSB     = 16;
  localparam int HSTICKY_W       = 5;

  // ---------------------------------------------------------------------------
  // Telemetry read by the register file
  // ---------------------------------------------------------------------------
  typedef struct packed {
    loop_state_e                       loop_state;
    logic                              fast_active;
    logic                              ff_stale;
    logic                              vin_uv;
    logic [PH_CNT_W-1:0]               n_switching;
    logic [PH_CNT_W-1:0]               n_target;
    logic [NPH-1:0]                    usable;
    logic [NPH-1:0]                    switching;
    logic [NPH-1:0][2:0]               phase_state;
    logic [NPH-1:0][WEIGHT_W-1:0]      weight;
    logic [NPH-1:0]                    phase_en;
    logic [NPH-1:0]                    ready_sync;
    logic [NPH-1:0][WAKE_LAT_W-1:0]    wake_lat;
    logic [NPH-1:0][ICAL_W-1:0]        ical_avg;
    logic [NPH-1:0][IRAW_AVG_W-1:0]    iraw_avg;
    logic [NPH-1:0][TRIM_W-1:0]        trim;
    itot_t                             itotal;
    vinf_t                             vin_filt;
    ff_t                               ff;
    duty_t                             duty;
    ufix_t                             comp_u;
    ufix_t                             comp_i;
    itot_t                             est;
    share_t                            share;
    logic [15:0]                       drop_count;
    logic                              coef_pending;
  } stat_t;

endpackage
