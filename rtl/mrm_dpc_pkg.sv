// =============================================================================
// mrm_dpc_pkg.sv : DPC sizes, types and Q formats
// =============================================================================

package mrm_dpc_pkg;

  // ---------------------------------------------------------------------------
  // Block size
  // ---------------------------------------------------------------------------
  // The register map has room for these many sensors and clusters. The top
  // level takes NS and NC up to these values.
  localparam int NS_MAX = 8;
  localparam int NC_MAX = 16;
  localparam int NCLASS = 4;
  localparam int CLASS_W = 2;
  localparam int CL_CNT_W = 5;

  // ---------------------------------------------------------------------------
  // Droop path
  //   sensor code      u8, 2 mV per LSB above 0.5 V
  //   offset           s8, code LSB, added to the raw code
  //   corrected code   s10, raw code plus offset
  //   threshold        u8, corrected code at or below which it is crossed
  //   corrected thresh s10, threshold minus offset
  //   severity         u2, 0 to 3
  //   level            u9, 0 to 256 blocked cycles of 256
  // ---------------------------------------------------------------------------
  localparam int CODE_W = 8;
  localparam int OFFSET_W = 8;
  localparam int CORR_W = 10;
  localparam int SEV_W = 2;
  localparam int LEVEL_W = 9;
  localparam int LEVEL_MAX = 256;
  localparam int STALE_W = 16;
  localparam int EVENT_W = 16;

  typedef logic [CODE_W-1:0] code_t;
  typedef logic signed [OFFSET_W-1:0] offset_t;
  typedef logic signed [CORR_W-1:0] corr_t;
  typedef logic [SEV_W-1:0] sev_t;
  typedef logic [LEVEL_W-1:0] level_t;

  // Lowest corrected code after a read, before any sample
  localparam corr_t CORR_NONE = corr_t'(511);

  // ---------------------------------------------------------------------------
  // Telemetry and power
  //   voltage          u16, 2^-13 V per LSB
  //   current          u16, 2^-6 A per LSB
  //   interval         u16, clock cycles, saturating
  //   power            u21, 2^-8 W per LSB, (V x I) >> 11, truncated
  //   average          u41, power with AVG_F fraction bits
  //   energy           u64, power LSB x cycles, modular
  // ---------------------------------------------------------------------------
  localparam int VOLT_W = 16;
  localparam int CURR_W = 16;
  localparam int INTERVAL_W = 16;
  localparam int POWER_W = 21;
  localparam int POWER_SHIFT = 11;
  localparam int AVG_F = 20;
  localparam int AVG_W = POWER_W + AVG_F;
  localparam int AVG_K_W = 5;
  localparam int AVG_K_MAX = 20;
  localparam int ENERGY_W = 64;

  typedef logic [VOLT_W-1:0] volt_t;
  typedef logic [CURR_W-1:0] curr_t;
  typedef logic [INTERVAL_W-1:0] interval_t;
  typedef logic [POWER_W-1:0] power_t;
  typedef logic [AVG_W-1:0] avg_t;
  typedef logic [AVG_K_W-1:0] avg_k_t;
  typedef logic [ENERGY_W-1:0] energy_t;

  // ---------------------------------------------------------------------------
  // Limiters and demand
  //   demand           u13, cluster-levels, 0 to DMAX (at most 4096)
  //   error            s18, power LSB, average minus limit, clamped
  //   kp               u16, proportional term (kp x error) >>> KP_SHIFT
  //   ki               u16, integrator step ki x error
  //   integrator       u29, demand with PI_F fraction bits
  // ---------------------------------------------------------------------------
  localparam int DEMAND_W = 13;
  localparam int DEMAND_MAX = 4096;
  localparam int ERR_W = 18;
  localparam int GAIN_W = 16;
  localparam int KP_SHIFT = 12;
  localparam int PI_F = 16;
  localparam int INTEG_W = DEMAND_W + PI_F;

  typedef logic [DEMAND_W-1:0] demand_t;
  typedef logic signed [ERR_W-1:0] err_t;
  typedef logic [GAIN_W-1:0] gain_t;
  typedef logic [INTEG_W-1:0] integ_t;

  // ---------------------------------------------------------------------------
  // Shared multiplier, signed A x B in two stages
  // ---------------------------------------------------------------------------
  localparam int MUL_A_W = 22;
  localparam int MUL_B_W = 18;
  localparam int MUL_P_W = MUL_A_W + MUL_B_W;

  typedef logic signed [MUL_A_W-1:0] mul_a_t;
  typedef logic signed [MUL_B_W-1:0] mul_b_t;
  typedef logic signed [MUL_P_W-1:0] mul_p_t;

  // Update sequence, launch edge to commit edge
  localparam int SEQ_LEN = 32;

  // ---------------------------------------------------------------------------
  // Class split
  // ---------------------------------------------------------------------------
  localparam int RECIP_W = 17;
  localparam int RECIP_SHIFT = 16;

  typedef logic [RECIP_W-1:0] recip_t;

  // floor(2^16 / n), the first estimate of share / n, low by at most one
  function automatic recip_t class_recip(logic [CL_CNT_W-1:0] count);
    case (count)
      5'd1:    return recip_t'(65536);
      5'd2:    return recip_t'(32768);
      5'd3:    return recip_t'(21845);
      5'd4:    return recip_t'(16384);
      5'd5:    return recip_t'(13107);
      5'd6:    return recip_t'(10922);
      5'd7:    return recip_t'(9362);
      5'd8:    return recip_t'(8192);
      5'd9:    return recip_t'(7281);
      5'd10:   return recip_t'(6553);
      5'd11:   return recip_t'(5957);
      5'd12:   return recip_t'(5461);
      5'd13:   return recip_t'(5041);
      5'd14:   return recip_t'(4681);
      5'd15:   return recip_t'(4369);
      5'd16:   return recip_t'(4096);
      default: return recip_t'(0);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Throttle
  // ---------------------------------------------------------------------------
  localparam int PATTERN_W = 8;
  localparam int HOLD_W = 16;
  localparam int INTERVAL_CNT_W = 16;
  localparam int BLOCKED_W = 64;

  typedef logic [PATTERN_W-1:0] pattern_t;
  typedef logic [BLOCKED_W-1:0] blocked_t;

  typedef enum logic [1:0] {
    DPC_OFF   = 2'd0,
    DPC_ON    = 2'd1,
    DPC_DRAIN = 2'd2
  } dpc_state_e;

  function automatic pattern_t bitrev8(pattern_t value);
    pattern_t result;
    for (int b = 0; b < PATTERN_W; b++) begin
      result[b] = value[PATTERN_W-1-b];
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Cause bits
  // ---------------------------------------------------------------------------
  localparam int CAUSE_SNS_STALE = 0;  // 8 bits, one per sensor
  localparam int CAUSE_SEV3 = 8;
  localparam int CAUSE_TLM_STALE = 9;
  localparam int CAUSE_OVERRUN = 10;
  localparam int CAUSE_PL1 = 11;
  localparam int CAUSE_PL2 = 12;
  localparam int CAUSE_ICC = 13;
  localparam int CAUSE_ALERT = 14;
  localparam int CAUSE_W = 15;

  typedef logic [CAUSE_W-1:0] cause_t;

endpackage
