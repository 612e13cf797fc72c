// =============================================================================
// mrm_dpc_regfile.sv : DPC register file, causes and interrupt
// =============================================================================

module mrm_dpc_regfile
  import mrm_axil_pkg::*;
  import mrm_dpc_pkg::*;
  import mrm_dpc_reg_pkg::*;
#(
    parameter int NS = NS_MAX,
    parameter int NC = NC_MAX
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_wr_req,
    input  addr_t                            i_wr_addr,
    input  data_t                            i_wr_data,
    input  logic       [   3:0]              i_wr_strb,
    output logic                             o_wr_done,
    output logic       [   1:0]              o_wr_resp,
    input  logic                             i_rd_req,
    input  addr_t                            i_rd_addr,
    output logic                             o_rd_done,
    output data_t                            o_rd_data,
    output logic       [   1:0]              o_rd_resp,
    output droop_cfg_t                       o_droop_cfg,
    output cap_cfg_t                         o_cap_cfg,
    output thr_cfg_t                         o_thr_cfg,
    output logic       [NS-1:0]              o_sns_stat_clr,
    output logic                             o_peak_clr,
    input  cause_t                           i_cause_set,
    input  dpc_state_e                       i_state,
    input  logic                             i_alert,
    input  logic                             i_tlm_stale,
    input  logic       [NS-1:0]              i_sns_stale,
    input  corr_t      [NS-1:0]              i_min_code,
    input  logic       [NS-1:0][EVENT_W-1:0] i_sns_events,
    input  logic       [  15:0]              i_updates,
    input  power_t                           i_power,
    input  power_t                           i_avg_short,
    input  power_t                           i_avg_long,
    input  curr_t                            i_peak_curr,
    input  demand_t                          i_cap_demand,
    input  demand_t                          i_pl1_demand,
    input  demand_t                          i_pl2_demand,
    input  demand_t                          i_icc_demand,
    input  demand_t                          i_dmax,
    input  logic       [  15:0]              i_overruns,
    input  volt_t                            i_last_volt,
    input  curr_t                            i_last_curr,
    input  interval_t                        i_last_interval,
    input  energy_t                          i_energy,
    input  level_t     [NC-1:0]              i_level,
    input  blocked_t   [NC-1:0]              i_blocked,
    output logic                             o_irq
);

  // ---------------------------------------------------------------------------
  // Map layout
  // ---------------------------------------------------------------------------
  localparam int INDEX_W = 6;
  localparam int WORDS = 1 << INDEX_W;
  localparam int HALF_W = DATA_W;
  localparam int SNS_MIN_W = SNS_STAT_EVT_LO - SNS_STAT_MIN_LO;
  localparam addr_t WORD_MASK = ~addr_t'(3);

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [WORDS-1:0] word_map_t;

  typedef enum logic [1:0] {
    SECTION_CFG     = 2'd0,
    SECTION_TELE    = 2'd1,
    SECTION_BLOCKED = 2'd2,
    SECTION_NONE    = 2'd3
  } section_e;

  // Configuration and causes below 0x100, telemetry up to 0x1FC, blocked
  // counters from 0x200 and nothing from 0x300
  function automatic section_e section_of(addr_t addr);
    return (addr >= 12'h300) ? SECTION_NONE : section_e'(2'(addr >> 8));
  endfunction

  function automatic index_t index_of(addr_t addr);
    return index_t'(addr >> 2);
  endfunction

  // Words that answer, which depend on NS and NC
  localparam word_map_t ONE = word_map_t'(1);
  localparam word_map_t SNS_WORDS = (ONE << NS) - ONE;
  localparam word_map_t CL_WORDS = (ONE << NC) - ONE;
  localparam int OFFSET_WORD = int'(index_of(DA_OFFSET_BASE));
  localparam int CLUSTER_WORD = int'(index_of(DA_CLUSTER_BASE));
  localparam int SNS_STAT_WORD = int'(index_of(DA_SNS_STAT_BASE));
  localparam int LEVEL_WORD = int'(index_of(DA_LEVEL_BASE));

  localparam int ICC_STEP_WORD = int'(index_of(DA_ICC_STEP));
  localparam int INTERVAL_WORD = int'(index_of(DA_INTERVAL));
  localparam int ENERGY_LO_WORD = int'(index_of(DA_ENERGY_LO));
  localparam int ENERGY_HI_WORD = int'(index_of(DA_ENERGY_HI));

  localparam word_map_t CFG_FIXED = (ONE << (ICC_STEP_WORD + 1)) - ONE;
  localparam word_map_t TELE_FIXED = ((ONE << (INTERVAL_WORD + 1)) - ONE)
                                   | (ONE << ENERGY_LO_WORD) | (ONE << ENERGY_HI_WORD);

  localparam word_map_t CFG_MAP = CFG_FIXED | (SNS_WORDS << OFFSET_WORD)
                                | (CL_WORDS << CLUSTER_WORD);
  localparam word_map_t TELE_MAP = TELE_FIXED | (SNS_WORDS << SNS_STAT_WORD)
                                 | (CL_WORDS << LEVEL_WORD);
  localparam word_map_t BLOCKED_MAP = (ONE << (2 * NC)) - ONE;

  // Sensor and cluster bits that exist
  localparam logic [NS_MAX-1:0] SNS_VALID = NS_MAX'((1 << NS) - 1);
  localparam logic [NC_MAX-1:0][CLASS_W-1:0] CLASS_VALID = (NC_MAX * CLASS_W)'(
      (64'd1 << (NC * CLASS_W)) - 64'd1);
  localparam cause_t CAUSE_VALID = {{(CAUSE_W - NS_MAX) {1'b1}}, SNS_VALID};

  // ---------------------------------------------------------------------------
  // Reset values
  // ---------------------------------------------------------------------------
  localparam droop_cfg_t DROOP_RESET = '{
      droop_en: 1'b0,
      sns_en: '0,
      offset: '0,
      th1: RST_TH1,
      th2: RST_TH2,
      th3: RST_TH3,
      stale_timeout: RST_STALE_TIMEOUT,
      stale_sev: RST_STALE_SEV,
      sns_mask: '0
  };

  localparam cap_cfg_t CAP_RESET = '{
      pl1_en: 1'b0,
      pl2_en: 1'b0,
      icc_en: 1'b0,
      tlm_timeout: RST_TLM_TIMEOUT,
      safe_demand: RST_SAFE_DEMAND,
      k_short: RST_K_SHORT,
      k_long: RST_K_LONG,
      pl1_limit: RST_PL_LIMIT,
      pl1_kp: RST_GAIN,
      pl1_ki: RST_GAIN,
      pl2_limit: RST_PL_LIMIT,
      pl2_kp: RST_GAIN,
      pl2_ki: RST_GAIN,
      icc_limit: RST_ICC_LIMIT,
      icc_hyst: RST_ICC_HYST,
      icc_step: RST_ICC_STEP,
      class_map: '0,
      ceil: {NCLASS{RST_CEIL}}
  };

  localparam thr_cfg_t THR_RESET = '{
      en: 1'b0,
      alert_en: 1'b0,
      lvl1: RST_LVL1,
      lvl2: RST_LVL2,
      lvl3: RST_LVL3,
      alert_level: RST_ALERT_LEVEL,
      floor_level: '0,
      hold: RST_HOLD,
      release_step: RST_RELEASE_STEP,
      release_interval: RST_RELEASE_INT
  };

  // ---------------------------------------------------------------------------
  // Field ranges
  // ---------------------------------------------------------------------------
  function automatic logic level_ok(level_t level);
    return level <= level_t'(LEVEL_MAX);
  endfunction

  function automatic logic demand_ok(demand_t demand);
    return demand <= demand_t'(DEMAND_MAX);
  endfunction

  function automatic logic avg_k_ok(avg_k_t k);
    return k <= avg_k_t'(AVG_K_MAX);
  endfunction

  function automatic logic release_ok(level_t step, logic [INTERVAL_CNT_W-1:0] interval);
    return (step != '0) && level_ok(step) && (interval != '0);
  endfunction

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  droop_cfg_t                          droop_cfg_r;
  droop_cfg_t                          droop_cfg_nxt;
  cap_cfg_t                            cap_cfg_r;
  cap_cfg_t                            cap_cfg_nxt;
  thr_cfg_t                            thr_cfg_r;
  thr_cfg_t                            thr_cfg_nxt;
  cause_t                              irq_en_r;
  cause_t                              irq_en_nxt;
  cause_t                              cause_r;
  cause_t                              cause_nxt;
  cause_t                              cause_clr;
  logic                                irq_r;
  logic                                wr_done_r;
  logic       [       1:0]             wr_resp_r;
  logic       [       1:0]             wr_resp;
  logic                                peak_clr;
  logic                                rd_done_r;
  logic       [       1:0]             rd_resp_r;
  logic       [       1:0]             rd_resp;
  data_t                               rd_data_r;
  data_t                               rd_data;
  logic       [HALF_W-1:0]             energy_snap_r;
  logic       [    NC-1:0][HALF_W-1:0] blocked_snap_r;

  // ---------------------------------------------------------------------------
  // Read-back words
  // ---------------------------------------------------------------------------
  data_t      [ WORDS-1:0]             cfg_word;
  data_t      [ WORDS-1:0]             tele_word;
  data_t      [ WORDS-1:0]             blocked_word;
  data_t                               status_word;

  always_comb begin
    status_word                       = '0;
    status_word[STATUS_STATE_LO+:2]   = i_state;
    status_word[STATUS_ALERT]         = i_alert;
    status_word[STATUS_TLM_STALE]     = i_tlm_stale;
    status_word[STATUS_SNS_STALE+:NS] = i_sns_stale;
  end

  always_comb begin
    cfg_word                                                       = '0;
    cfg_word[index_of(DA_ID)]                                      = DPC_ID_VALUE;

    cfg_word[index_of(DA_CTRL)][CTRL_EN]                           = thr_cfg_r.en;
    cfg_word[index_of(DA_CTRL)][CTRL_DROOP_EN]                     = droop_cfg_r.droop_en;
    cfg_word[index_of(DA_CTRL)][CTRL_PL1_EN]                       = cap_cfg_r.pl1_en;
    cfg_word[index_of(DA_CTRL)][CTRL_PL2_EN]                       = cap_cfg_r.pl2_en;
    cfg_word[index_of(DA_CTRL)][CTRL_ICC_EN]                       = cap_cfg_r.icc_en;
    cfg_word[index_of(DA_CTRL)][CTRL_ALERT_EN]                     = thr_cfg_r.alert_en;

    cfg_word[index_of(DA_STATUS)]                                  = status_word;
    cfg_word[index_of(DA_CAUSE)]                                   = DATA_W'(cause_r);
    cfg_word[index_of(DA_IRQ_EN)]                                  = DATA_W'(irq_en_r);
    cfg_word[index_of(DA_SNS_EN)]                                  = DATA_W'(droop_cfg_r.sns_en);

    cfg_word[index_of(DA_THRESH)][THRESH_TH1_LO+:CODE_W]           = droop_cfg_r.th1;
    cfg_word[index_of(DA_THRESH)][THRESH_TH2_LO+:CODE_W]           = droop_cfg_r.th2;
    cfg_word[index_of(DA_THRESH)][THRESH_TH3_LO+:CODE_W]           = droop_cfg_r.th3;

    cfg_word[index_of(DA_SEV_LEVEL1)]                              = DATA_W'(thr_cfg_r.lvl1);
    cfg_word[index_of(DA_SEV_LEVEL2)]                              = DATA_W'(thr_cfg_r.lvl2);
    cfg_word[index_of(DA_SEV_LEVEL3)]                              = DATA_W'(thr_cfg_r.lvl3);

    cfg_word[index_of(DA_STALE_CFG)][STALE_TIMEOUT_LO+:STALE_W]    = droop_cfg_r.stale_timeout;
    cfg_word[index_of(DA_STALE_CFG)][STALE_SEV_LO+:SEV_W]          = droop_cfg_r.stale_sev;

    cfg_word[index_of(DA_ALERT_LEVEL)]                             = DATA_W'(thr_cfg_r.alert_level);
    cfg_word[index_of(DA_HOLD)]                                    = DATA_W'(thr_cfg_r.hold);

    cfg_word[index_of(DA_RELEASE)][RELEASE_STEP_LO+:LEVEL_W]       = thr_cfg_r.release_step;
    cfg_word[index_of(DA_RELEASE)][RELEASE_INT_LO+:INTERVAL_CNT_W] = thr_cfg_r.release_interval;

    cfg_word[index_of(DA_CLASS_MAP)]                               = DATA_W'(cap_cfg_r.class_map);
    cfg_word[index_of(DA_TLM_TIMEOUT)]                             = DATA_W'(cap_cfg_r.tlm_timeout);
    for (int k = 0; k < NCLASS; k++) begin
      cfg_word[int'(index_of(DA_CEIL_BASE))+k] = DATA_W'(cap_cfg_r.ceil[k]);
    end
    cfg_word[index_of(DA_SAFE_DEMAND)]                    = DATA_W'(cap_cfg_r.safe_demand);

    cfg_word[index_of(DA_AVG_K)][AVG_K_SHORT_LO+:AVG_K_W] = cap_cfg_r.k_short;
    cfg_word[index_of(DA_AVG_K)][AVG_K_LONG_LO+:AVG_K_W]  = cap_cfg_r.k_long;

    cfg_word[index_of(DA_PL1_LIMIT)]                      = DATA_W'(cap_cfg_r.pl1_limit);
    cfg_word[index_of(DA_PL1_KP)]                         = DATA_W'(cap_cfg_r.pl1_kp);
    cfg_word[index_of(DA_PL1_KI)]                         = DATA_W'(cap_cfg_r.pl1_ki);
    cfg_word[index_of(DA_PL2_LIMIT)]                      = DATA_W'(cap_cfg_r.pl2_limit);
    cfg_word[index_of(DA_PL2_KP)]                         = DATA_W'(cap_cfg_r.pl2_kp);
    cfg_word[index_of(DA_PL2_KI)]                         = DATA_W'(cap_cfg_r.pl2_ki);
    cfg_word[index_of(DA_ICC_LIMIT)]                      = DATA_W'(cap_cfg_r.icc_limit);
    cfg_word[index_of(DA_ICC_HYST)]                       = DATA_W'(cap_cfg_r.icc_hyst);
    cfg_word[index_of(DA_ICC_STEP)]                       = DATA_W'(cap_cfg_r.icc_step);

    for (int s = 0; s < NS; s++) begin
      cfg_word[OFFSET_WORD+s] = DATA_W'(signed'(droop_cfg_r.offset[s]));
    end
    for (int c = 0; c < NC; c++) begin
      cfg_word[CLUSTER_WORD+c][CLUSTER_MASK_LO+:NS_MAX]   = droop_cfg_r.sns_mask[c];
      cfg_word[CLUSTER_WORD+c][CLUSTER_FLOOR_LO+:LEVEL_W] = thr_cfg_r.floor_level[c];
    end
  end

  always_comb begin
    tele_word                                               = '0;
    tele_word[index_of(DA_UPDATES)]                         = DATA_W'(i_updates);
    tele_word[index_of(DA_POWER)]                           = DATA_W'(i_power);
    tele_word[index_of(DA_AVG_SHORT)]                       = DATA_W'(i_avg_short);
    tele_word[index_of(DA_AVG_LONG)]                        = DATA_W'(i_avg_long);
    tele_word[index_of(DA_PEAK_CURR)]                       = DATA_W'(i_peak_curr);
    tele_word[index_of(DA_CAP_DEMAND)]                      = DATA_W'(i_cap_demand);
    tele_word[index_of(DA_PL1_DEMAND)]                      = DATA_W'(i_pl1_demand);
    tele_word[index_of(DA_PL2_DEMAND)]                      = DATA_W'(i_pl2_demand);
    tele_word[index_of(DA_ICC_DEMAND)]                      = DATA_W'(i_icc_demand);
    tele_word[index_of(DA_DMAX)]                            = DATA_W'(i_dmax);
    tele_word[index_of(DA_OVERRUNS)]                        = DATA_W'(i_overruns);
    tele_word[index_of(DA_TLM_LAST)][TLM_LAST_V_LO+:VOLT_W] = i_last_volt;
    tele_word[index_of(DA_TLM_LAST)][TLM_LAST_I_LO+:CURR_W] = i_last_curr;
    tele_word[index_of(DA_INTERVAL)]                        = DATA_W'(i_last_interval);
    tele_word[index_of(DA_ENERGY_LO)]                       = i_energy[HALF_W-1:0];
    tele_word[index_of(DA_ENERGY_HI)]                       = energy_snap_r;
    for (int s = 0; s < NS; s++) begin
      tele_word[SNS_STAT_WORD+s][SNS_STAT_MIN_LO+:SNS_MIN_W] = SNS_MIN_W'(signed'(i_min_code[s]));
      tele_word[SNS_STAT_WORD+s][SNS_STAT_EVT_LO+:EVENT_W]   = i_sns_events[s];
    end
    for (int c = 0; c < NC; c++) begin
      tele_word[LEVEL_WORD+c] = DATA_W'(i_level[c]);
    end
  end

  always_comb begin
    blocked_word = '0;
    for (int c = 0; c < NC; c++) begin
      blocked_word[2*c]   = i_blocked[c][HALF_W-1:0];
      blocked_word[2*c+1] = blocked_snap_r[c];
    end
  end

  // ---------------------------------------------------------------------------
  // Write decode
  // ---------------------------------------------------------------------------
  addr_t    wr_word;
  section_e wr_section;
  index_t   wr_index;
  data_t    wr_mask;
  data_t    wr_old;
  data_t    wr_new;

  assign wr_word    = i_wr_addr & WORD_MASK;
  assign wr_section = section_of(wr_word);
  assign wr_index   = index_of(wr_word);
  assign wr_mask    = strobe_mask(i_wr_strb);
  assign wr_old     = cfg_word[wr_index];
  assign wr_new     = merge(wr_old, i_wr_data, wr_mask);

  always_comb begin
    droop_cfg_nxt = droop_cfg_r;
    cap_cfg_nxt   = cap_cfg_r;
    thr_cfg_nxt   = thr_cfg_r;
    irq_en_nxt    = irq_en_r;
    cause_clr     = '0;
    peak_clr      = 1'b0;
    wr_resp       = RESP_OKAY;

    unique case (wr_section)
      SECTION_CFG: begin
        if (!CFG_MAP[wr_index]) begin
          wr_resp = RESP_DECERR;
        end else begin
          unique case (wr_word) inside
            DA_ID, DA_STATUS: wr_resp = RESP_SLVERR;

            DA_CTRL: begin
              thr_cfg_nxt.en         = wr_new[CTRL_EN];
              droop_cfg_nxt.droop_en = wr_new[CTRL_DROOP_EN];
              cap_cfg_nxt.pl1_en     = wr_new[CTRL_PL1_EN];
              cap_cfg_nxt.pl2_en     = wr_new[CTRL_PL2_EN];
              cap_cfg_nxt.icc_en     = wr_new[CTRL_ICC_EN];
              thr_cfg_nxt.alert_en   = wr_new[CTRL_ALERT_EN];
            end

            DA_CAUSE:  cause_clr = cause_t'(i_wr_data & wr_mask);
            DA_IRQ_EN: irq_en_nxt = cause_t'(wr_new) & CAUSE_VALID;
            DA_SNS_EN: droop_cfg_nxt.sns_en = NS_MAX'(wr_new) & SNS_VALID;

            DA_THRESH: begin
              if (wr_new[THRESH_TH1_LO+:CODE_W] >= wr_new[THRESH_TH2_LO+:CODE_W] &&
                  wr_new[THRESH_TH2_LO+:CODE_W] >= wr_new[THRESH_TH3_LO+:CODE_W]) begin
                droop_cfg_nxt.th1 = wr_new[THRESH_TH1_LO+:CODE_W];
                droop_cfg_nxt.th2 = wr_new[THRESH_TH2_LO+:CODE_W];
                droop_cfg_nxt.th3 = wr_new[THRESH_TH3_LO+:CODE_W];
              end else begin
                wr_resp = RESP_SLVERR;
              end
            end

            DA_SEV_LEVEL1, DA_SEV_LEVEL2, DA_SEV_LEVEL3, DA_ALERT_LEVEL: begin
              if (!level_ok(level_t'(wr_new))) begin
                wr_resp = RESP_SLVERR;
              end else if (wr_word == DA_SEV_LEVEL1) begin
                thr_cfg_nxt.lvl1 = level_t'(wr_new);
              end else if (wr_word == DA_SEV_LEVEL2) begin
                thr_cfg_nxt.lvl2 = level_t'(wr_new);
              end else if (wr_word == DA_SEV_LEVEL3) begin
                thr_cfg_nxt.lvl3 = level_t'(wr_new);
              end else begin
                thr_cfg_nxt.alert_level = level_t'(wr_new);
              end
            end

            DA_STALE_CFG: begin
              droop_cfg_nxt.stale_timeout = wr_new[STALE_TIMEOUT_LO+:STALE_W];
              droop_cfg_nxt.stale_sev     = wr_new[STALE_SEV_LO+:SEV_W];
            end

            DA_HOLD: thr_cfg_nxt.hold = HOLD_W'(wr_new);

            DA_RELEASE: begin
              if (release_ok(
                      wr_new[RELEASE_STEP_LO+:LEVEL_W], wr_new[RELEASE_INT_LO+:INTERVAL_CNT_W]
                  )) begin
                thr_cfg_nxt.release_step     = wr_new[RELEASE_STEP_LO+:LEVEL_W];
                thr_cfg_nxt.release_interval = wr_new[RELEASE_INT_LO+:INTERVAL_CNT_W];
              end else begin
                wr_resp = RESP_SLVERR;
              end
            end

            DA_CLASS_MAP:   cap_cfg_nxt.class_map = (NC_MAX * CLASS_W)'(wr_new) & CLASS_VALID;
            DA_TLM_TIMEOUT: cap_cfg_nxt.tlm_timeout = INTERVAL_W'(wr_new);

            [DA_CEIL_BASE : DA_CEIL_BASE + 12'h00C]: begin
              if (level_ok(level_t'(wr_new))) begin
                cap_cfg_nxt.ceil[CLASS_W'(wr_word>>2)] = level_t'(wr_new);
              end else begin
                wr_resp = RESP_SLVERR;
              end
            end

            DA_SAFE_DEMAND, DA_ICC_STEP: begin
              if (!demand_ok(demand_t'(wr_new))) begin
                wr_resp = RESP_SLVERR;
              end else if (wr_word == DA_SAFE_DEMAND) begin
                cap_cfg_nxt.safe_demand = demand_t'(wr_new);
              end else begin
                cap_cfg_nxt.icc_step = demand_t'(wr_new);
              end
            end

            DA_AVG_K: begin
              if (avg_k_ok(
                      wr_new[AVG_K_SHORT_LO+:AVG_K_W]
                  ) && avg_k_ok(
                      wr_new[AVG_K_LONG_LO+:AVG_K_W]
                  )) begin
                cap_cfg_nxt.k_short = wr_new[AVG_K_SHORT_LO+:AVG_K_W];
                cap_cfg_nxt.k_long  = wr_new[AVG_K_LONG_LO+:AVG_K_W];
              end else begin
                wr_resp = RESP_SLVERR;
              end
            end

            DA_PL1_LIMIT: cap_cfg_nxt.pl1_limit = power_t'(wr_new);
            DA_PL1_KP:    cap_cfg_nxt.pl1_kp = gain_t'(wr_new);
            DA_PL1_KI:    cap_cfg_nxt.pl1_ki = gain_t'(wr_new);
            DA_PL2_LIMIT: cap_cfg_nxt.pl2_limit = power_t'(wr_new);
            DA_PL2_KP:    cap_cfg_nxt.pl2_kp = gain_t'(wr_new);
            DA_PL2_KI:    cap_cfg_nxt.pl2_ki = gain_t'(wr_new);
            DA_ICC_LIMIT: cap_cfg_nxt.icc_limit = curr_t'(wr_new);
            DA_ICC_HYST:  cap_cfg_nxt.icc_hyst = curr_t'(wr_new);

            [DA_OFFSET_BASE : DA_OFFSET_BASE + 12'h01C]: begin
              droop_cfg_nxt.offset[3'(wr_word>>2)] = offset_t'(wr_new);
            end

            [DA_CLUSTER_BASE : DA_CLUSTER_BASE + 12'h03C]: begin
              if (level_ok(wr_new[CLUSTER_FLOOR_LO+:LEVEL_W])) begin
                droop_cfg_nxt.sns_mask[4'(wr_word>>2)]  = wr_new[CLUSTER_MASK_LO+:NS_MAX] &
                    SNS_VALID;
                thr_cfg_nxt.floor_level[4'(wr_word>>2)] = wr_new[CLUSTER_FLOOR_LO+:LEVEL_W];
              end else begin
                wr_resp = RESP_SLVERR;
              end
            end
          endcase
        end
      end

      SECTION_TELE: begin
        if (!TELE_MAP[wr_index]) begin
          wr_resp = RESP_DECERR;
        end else if (wr_word == DA_PEAK_CURR) begin
          peak_clr = 1'b1;
        end else begin
          wr_resp = RESP_SLVERR;
        end
      end

      SECTION_BLOCKED: wr_resp = BLOCKED_MAP[wr_index] ? RESP_SLVERR : RESP_DECERR;

      default: wr_resp = RESP_DECERR;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Causes
  // ---------------------------------------------------------------------------
  // A set in the cycle of its clear wins, so the clear is applied first
  assign cause_nxt = (cause_r & ~(i_wr_req ? cause_clr : '0)) | (i_cause_set & CAUSE_VALID);

  // ---------------------------------------------------------------------------
  // Read decode
  // ---------------------------------------------------------------------------
  addr_t             rd_word;
  section_e          rd_section;
  index_t            rd_index;
  logic     [NS-1:0] stat_read;
  logic              energy_read;
  logic     [NC-1:0] blocked_read;

  assign rd_word    = i_rd_addr & WORD_MASK;
  assign rd_section = section_of(rd_word);
  assign rd_index   = index_of(rd_word);

  always_comb begin
    rd_data      = '0;
    rd_resp      = RESP_OKAY;
    stat_read    = '0;
    energy_read  = 1'b0;
    blocked_read = '0;

    unique case (rd_section)
      SECTION_CFG: begin
        if (CFG_MAP[rd_index]) begin
          rd_data = cfg_word[rd_index];
        end else begin
          rd_resp = RESP_DECERR;
        end
      end

      SECTION_TELE: begin
        if (TELE_MAP[rd_index]) begin
          rd_data     = tele_word[rd_index];
          energy_read = (rd_word == DA_ENERGY_LO);
          for (int s = 0; s < NS; s++) begin
            stat_read[s] = (rd_word == DA_SNS_STAT_BASE + addr_t'(4 * s));
          end
        end else begin
          rd_resp = RESP_DECERR;
        end
      end

      SECTION_BLOCKED: begin
        if (BLOCKED_MAP[rd_index]) begin
          rd_data = blocked_word[rd_index];
          for (int c = 0; c < NC; c++) begin
            blocked_read[c] = (rd_word == DA_BLOCKED_BASE + addr_t'(8 * c));
          end
        end else begin
          rd_resp = RESP_DECERR;
        end
      end

      default: rd_resp = RESP_DECERR;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Register update
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      droop_cfg_r    <= DROOP_RESET;
      cap_cfg_r      <= CAP_RESET;
      thr_cfg_r      <= THR_RESET;
      irq_en_r       <= '0;
      cause_r        <= '0;
      irq_r          <= 1'b0;
      wr_done_r      <= 1'b0;
      wr_resp_r      <= RESP_OKAY;
      rd_done_r      <= 1'b0;
      rd_resp_r      <= RESP_OKAY;
      rd_data_r      <= '0;
      energy_snap_r  <= '0;
      blocked_snap_r <= '0;
    end else begin
      cause_r   <= cause_nxt;
      irq_r     <= |(cause_r & irq_en_r);
      wr_done_r <= i_wr_req;
      rd_done_r <= i_rd_req;

      if (i_wr_req) begin
        droop_cfg_r <= droop_cfg_nxt;
        cap_cfg_r   <= cap_cfg_nxt;
        thr_cfg_r   <= thr_cfg_nxt;
        irq_en_r    <= irq_en_nxt;
        wr_resp_r   <= wr_resp;
      end

      if (i_rd_req) begin
        rd_data_r <= rd_data;
        rd_resp_r <= rd_resp;
        if (energy_read) begin
          energy_snap_r <= i_energy[ENERGY_W-1:HALF_W];
        end
        for (int c = 0; c < NC; c++) begin
          if (blocked_read[c]) begin
            blocked_snap_r[c] <= i_blocked[c][BLOCKED_W-1:HALF_W];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_wr_done      = wr_done_r;
  assign o_wr_resp      = wr_resp_r;
  assign o_rd_done      = rd_done_r;
  assign o_rd_data      = rd_data_r;
  assign o_rd_resp      = rd_resp_r;
  assign o_droop_cfg    = droop_cfg_r;
  assign o_cap_cfg      = cap_cfg_r;
  assign o_thr_cfg      = thr_cfg_r;
  assign o_irq          = irq_r;

  // The read clears act at the edge of the read, as its data is registered
  assign o_sns_stat_clr = i_rd_req ? stat_read : '0;
  assign o_peak_clr     = i_wr_req & peak_clr;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic       wr_req_q;
  logic       rd_req_q;
  cause_t     cause_q;
  cause_t     cause_set_q;
  cause_t     cause_clr_q;
  cause_t     irq_en_q;
  droop_cfg_t droop_cfg_q;
  cap_cfg_t   cap_cfg_q;
  thr_cfg_t   thr_cfg_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_req_q    <= 1'b0;
      rd_req_q    <= 1'b0;
      cause_q     <= '0;
      cause_set_q <= '0;
      cause_clr_q <= '0;
      irq_en_q    <= '0;
      droop_cfg_q <= DROOP_RESET;
      cap_cfg_q   <= CAP_RESET;
      thr_cfg_q   <= THR_RESET;
    end else begin
      wr_req_q    <= i_wr_req;
      rd_req_q    <= i_rd_req;
      cause_q     <= cause_r;
      cause_set_q <= i_cause_set & CAUSE_VALID;
      cause_clr_q <= i_wr_req ? cause_clr : '0;
      irq_en_q    <= irq_en_r;
      droop_cfg_q <= droop_cfg_r;
      cap_cfg_q   <= cap_cfg_r;
      thr_cfg_q   <= thr_cfg_r;
    end
  end

  logic cfg_legal;

  always_comb begin
    cfg_legal = (droop_cfg_r.th1 >= droop_cfg_r.th2) && (droop_cfg_r.th2 >= droop_cfg_r.th3);
    cfg_legal &= level_ok(thr_cfg_r.lvl1) && level_ok(thr_cfg_r.lvl2);
    cfg_legal &= level_ok(thr_cfg_r.lvl3) && level_ok(thr_cfg_r.alert_level);
    cfg_legal &= release_ok(thr_cfg_r.release_step, thr_cfg_r.release_interval);
    cfg_legal &= demand_ok(cap_cfg_r.safe_demand) && demand_ok(cap_cfg_r.icc_step);
    cfg_legal &= avg_k_ok(cap_cfg_r.k_short) && avg_k_ok(cap_cfg_r.k_long);
    for (int k = 0; k < NCLASS; k++) begin
      cfg_legal &= level_ok(cap_cfg_r.ceil[k]);
    end
    for (int c = 0; c < NC_MAX; c++) begin
      cfg_legal &= level_ok(thr_cfg_r.floor_level[c]);
    end
  end

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Request and completion
  a_wr_done_follows :
  assert property (i_wr_req |=> o_wr_done);
  a_wr_done_owed :
  assert property (o_wr_done |-> wr_req_q);
  a_rd_done_follows :
  assert property (i_rd_req |=> o_rd_done);
  a_rd_done_owed :
  assert property (o_rd_done |-> rd_req_q);

  // Causes and interrupt
  a_cause_kept :
  assert property ((cause_r & cause_set_q) == cause_set_q);
  a_cause_rise_has_source :
  assert property ((cause_r & ~cause_q & ~cause_set_q) == '0);
  a_cause_fall_has_clear :
  assert property ((cause_q & ~cause_r & ~cause_clr_q) == '0);
  a_cause_absent_sensor :
  assert property ((cause_r & ~CAUSE_VALID) == '0);
  a_irq_follows :
  assert property (o_irq == |(cause_q & irq_en_q));

  // Configuration
  a_cfg_in_range :
  assert property (cfg_legal);
  a_refused_write_keeps :
  assert property (o_wr_done && o_wr_resp != RESP_OKAY |->
      droop_cfg_r == droop_cfg_q && cap_cfg_r == cap_cfg_q && thr_cfg_r == thr_cfg_q);
  a_cfg_changes_on_write :
  assert property (!wr_req_q |->
      droop_cfg_r == droop_cfg_q && cap_cfg_r == cap_cfg_q && thr_cfg_r == thr_cfg_q);

  // Side effects
  a_stat_clr_on_read :
  assert property (|o_sns_stat_clr |-> i_rd_req && rd_resp == RESP_OKAY);
  a_stat_clr_one :
  assert property ($onehot0(o_sns_stat_clr));
  a_peak_clr_on_write :
  assert property (o_peak_clr |-> i_wr_req && wr_resp == RESP_OKAY);
`endif

endmodule
