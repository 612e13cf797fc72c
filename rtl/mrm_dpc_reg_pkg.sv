// =============================================================================
// mrm_dpc_reg_pkg.sv : DPC register addresses, fields and reset values
// =============================================================================

package mrm_dpc_reg_pkg;

  import mrm_axil_pkg::*;
  import mrm_dpc_pkg::*;

  // ---------------------------------------------------------------------------
  // Addresses
  // ---------------------------------------------------------------------------
  localparam addr_t DA_ID = 12'h000;
  localparam addr_t DA_CTRL = 12'h004;
  localparam addr_t DA_STATUS = 12'h008;
  localparam addr_t DA_CAUSE = 12'h00C;
  localparam addr_t DA_IRQ_EN = 12'h010;
  localparam addr_t DA_SNS_EN = 12'h014;
  localparam addr_t DA_THRESH = 12'h018;
  localparam addr_t DA_SEV_LEVEL1 = 12'h01C;
  localparam addr_t DA_SEV_LEVEL2 = 12'h020;
  localparam addr_t DA_SEV_LEVEL3 = 12'h024;
  localparam addr_t DA_STALE_CFG = 12'h028;
  localparam addr_t DA_ALERT_LEVEL = 12'h02C;
  localparam addr_t DA_HOLD = 12'h030;
  localparam addr_t DA_RELEASE = 12'h034;
  localparam addr_t DA_CLASS_MAP = 12'h038;
  localparam addr_t DA_TLM_TIMEOUT = 12'h03C;
  localparam addr_t DA_CEIL_BASE = 12'h040;  // 4 words, one per class
  localparam addr_t DA_SAFE_DEMAND = 12'h050;
  localparam addr_t DA_AVG_K = 12'h054;
  localparam addr_t DA_PL1_LIMIT = 12'h058;
  localparam addr_t DA_PL1_KP = 12'h05C;
  localparam addr_t DA_PL1_KI = 12'h060;
  localparam addr_t DA_PL2_LIMIT = 12'h064;
  localparam addr_t DA_PL2_KP = 12'h068;
  localparam addr_t DA_PL2_KI = 12'h06C;
  localparam addr_t DA_ICC_LIMIT = 12'h070;
  localparam addr_t DA_ICC_HYST = 12'h074;
  localparam addr_t DA_ICC_STEP = 12'h078;
  localparam addr_t DA_OFFSET_BASE = 12'h080;  // 8 words, one per sensor
  localparam addr_t DA_CLUSTER_BASE = 12'h0C0;  // 16 words, one per cluster

  // Read-only
  localparam addr_t DA_UPDATES = 12'h100;
  localparam addr_t DA_POWER = 12'h104;
  localparam addr_t DA_AVG_SHORT = 12'h108;
  localparam addr_t DA_AVG_LONG = 12'h10C;
  localparam addr_t DA_PEAK_CURR = 12'h110;  // a write clears it
  localparam addr_t DA_CAP_DEMAND = 12'h114;
  localparam addr_t DA_PL1_DEMAND = 12'h118;
  localparam addr_t DA_PL2_DEMAND = 12'h11C;
  localparam addr_t DA_ICC_DEMAND = 12'h120;
  localparam addr_t DA_DMAX = 12'h124;
  localparam addr_t DA_OVERRUNS = 12'h128;
  localparam addr_t DA_TLM_LAST = 12'h12C;
  localparam addr_t DA_INTERVAL = 12'h130;
  localparam addr_t DA_ENERGY_LO = 12'h138;
  localparam addr_t DA_ENERGY_HI = 12'h13C;
  localparam addr_t DA_SNS_STAT_BASE = 12'h140;  // 8 words, read clears
  localparam addr_t DA_LEVEL_BASE = 12'h180;  // 16 words
  localparam addr_t DA_BLOCKED_BASE = 12'h200;  // 16 pairs, low word first

  localparam logic [31:0] DPC_ID_VALUE = 32'h4D52_4450;

  // ---------------------------------------------------------------------------
  // Fields
  // ---------------------------------------------------------------------------
  // CTRL
  localparam int CTRL_EN = 0;
  localparam int CTRL_DROOP_EN = 1;
  localparam int CTRL_PL1_EN = 2;
  localparam int CTRL_PL2_EN = 3;
  localparam int CTRL_ICC_EN = 4;
  localparam int CTRL_ALERT_EN = 5;

  // STATUS
  localparam int STATUS_STATE_LO = 0;  // 2 bits, dpc_state_e
  localparam int STATUS_ALERT = 2;
  localparam int STATUS_TLM_STALE = 3;
  localparam int STATUS_SNS_STALE = 8;  // 8 bits

  // THRESH
  localparam int THRESH_TH1_LO = 0;
  localparam int THRESH_TH2_LO = 8;
  localparam int THRESH_TH3_LO = 16;

  // STALE_CFG
  localparam int STALE_TIMEOUT_LO = 0;
  localparam int STALE_SEV_LO = 16;

  // RELEASE
  localparam int RELEASE_STEP_LO = 0;
  localparam int RELEASE_INT_LO = 16;

  // AVG_K
  localparam int AVG_K_SHORT_LO = 0;
  localparam int AVG_K_LONG_LO = 8;

  // CLUSTER
  localparam int CLUSTER_MASK_LO = 0;
  localparam int CLUSTER_FLOOR_LO = 16;

  // SNS_STAT
  localparam int SNS_STAT_MIN_LO = 0;
  localparam int SNS_STAT_EVT_LO = 16;

  // TLM_LAST
  localparam int TLM_LAST_V_LO = 0;
  localparam int TLM_LAST_I_LO = 16;

  // ---------------------------------------------------------------------------
  // Configuration seen by the units
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                          droop_en;
    logic [NS_MAX-1:0]             sns_en;
    offset_t [NS_MAX-1:0]          offset;
    code_t                         th1;
    code_t                         th2;
    code_t                         th3;
    logic [STALE_W-1:0]            stale_timeout;
    sev_t                          stale_sev;
    logic [NC_MAX-1:0][NS_MAX-1:0] sns_mask;
  } droop_cfg_t;

  typedef struct packed {
    logic                           pl1_en;
    logic                           pl2_en;
    logic                           icc_en;
    logic [INTERVAL_W-1:0]          tlm_timeout;
    demand_t                        safe_demand;
    avg_k_t                         k_short;
    avg_k_t                         k_long;
    power_t                         pl1_limit;
    gain_t                          pl1_kp;
    gain_t                          pl1_ki;
    power_t                         pl2_limit;
    gain_t                          pl2_kp;
    gain_t                          pl2_ki;
    curr_t                          icc_limit;
    curr_t                          icc_hyst;
    demand_t                        icc_step;
    logic [NC_MAX-1:0][CLASS_W-1:0] class_map;
    level_t [NCLASS-1:0]            ceil;
  } cap_cfg_t;

  typedef struct packed {
    logic                      en;
    logic                      alert_en;
    level_t                    lvl1;
    level_t                    lvl2;
    level_t                    lvl3;
    level_t                    alert_level;
    level_t [NC_MAX-1:0]       floor_level;
    logic [HOLD_W-1:0]         hold;
    level_t                    release_step;
    logic [INTERVAL_CNT_W-1:0] release_interval;
  } thr_cfg_t;

  // ---------------------------------------------------------------------------
  // Reset values
  // ---------------------------------------------------------------------------
  localparam code_t RST_TH1 = 8'd0;
  localparam code_t RST_TH2 = 8'd0;
  localparam code_t RST_TH3 = 8'd0;
  localparam level_t RST_LVL1 = 9'd64;
  localparam level_t RST_LVL2 = 9'd128;
  localparam level_t RST_LVL3 = 9'd256;
  localparam logic [STALE_W-1:0] RST_STALE_TIMEOUT = 16'd0;
  localparam sev_t RST_STALE_SEV = 2'd2;
  localparam level_t RST_ALERT_LEVEL = 9'd256;
  localparam logic [HOLD_W-1:0] RST_HOLD = 16'd256;
  localparam level_t RST_RELEASE_STEP = 9'd8;
  localparam logic [15:0] RST_RELEASE_INT = 16'd16;
  localparam level_t RST_CEIL = 9'd256;
  localparam logic [15:0] RST_TLM_TIMEOUT = 16'd0;
  localparam demand_t RST_SAFE_DEMAND = 13'd0;
  localparam avg_k_t RST_K_SHORT = 5'd4;
  localparam avg_k_t RST_K_LONG = 5'd12;
  localparam power_t RST_PL_LIMIT = 21'h1F_FFFF;
  localparam gain_t RST_GAIN = 16'd0;
  localparam curr_t RST_ICC_LIMIT = 16'hFFFF;
  localparam curr_t RST_ICC_HYST = 16'd0;
  localparam demand_t RST_ICC_STEP = 13'd0;

endpackage
