// =============================================================================
// mrm_pkg.sv : shared types, widths and Q formats
// =============================================================================

package mrm_pkg;

  // ---------------------------------------------------------------------------
  // Block size
  // ---------------------------------------------------------------------------
  localparam int NPH          = 8;
  localparam int PH_IDX_W     = 3;
  localparam int PH_CNT_W     = 4;
  localparam int WEIGHT_W     = 4;
  localparam int WEIGHT_FULL  = 8;
  localparam int N8_W         = 7;

  // ---------------------------------------------------------------------------
  // Time base and timers, all in clock ticks
  // ---------------------------------------------------------------------------
  localparam int TIME_W       = 48;
  localparam int TIMER_W      = 32;
  localparam int WAKE_LAT_W   = 20;

  typedef logic [TIME_W-1:0]  time_t;
  typedef logic [TIMER_W-1:0] timer_t;

  // ---------------------------------------------------------------------------
  // Sense formats
  //   IMON raw      u12, code = 2048 + 16 x I
  //   gain          u16 Q2.14
  //   offset        u12, raw code at zero current
  //   calibrated    s16, 1/64 A per LSB
  //   average acc   s24, calibrated LSB with 8 fraction bits
  //   raw average   u16 Q12.4 of the raw code
  //   total current s20, 1/64 A per LSB
  //   error sample  s10, 0.5 mV per LSB, Vout minus reference
  //   error filter  s16 Q10.6 of the error LSB
  //   Vin sample    u12, 5 mV per LSB
  //   Vin filter    u16 Q12.4, acc u24 Q12.12
  // ---------------------------------------------------------------------------
  localparam int IMON_W       = 12;
  localparam int GAIN_W       = 16;
  localparam int GAIN_FRAC    = 14;
  localparam int ICAL_W       = 16;
  localparam int ICAL_SHIFT   = 12;
  localparam int IAVG_ACC_W   = 24;
  localparam int IAVG_FRAC    = 8;
  localparam int IRAW_AVG_W   = 16;
  localparam int ITOT_W       = 20;
  localparam int VERR_W       = 10;
  localparam int VERRF_W      = 16;
  localparam int VERRF_FRAC   = 6;
  localparam int VIN_W        = 12;
  localparam int VINF_W       = 16;
  localparam int VINF_FRAC    = 4;
  localparam int VIN_ACC_W    = 24;
  localparam int VIN_ACC_FRAC = 12;

  typedef logic        [IMON_W-1:0]     imon_t;
  typedef logic signed [ICAL_W-1:0]     ical_t;
  typedef logic        [IRAW_AVG_W-1:0] iraw_avg_t;
  typedef logic signed [ITOT_W-1:0]     itot_t;
  typedef logic signed [VERR_W-1:0]     verr_t;
  typedef logic signed [VERRF_W-1:0]    verrf_t;
  typedef logic        [VIN_W-1:0]      vin_t;
  typedef logic        [VINF_W-1:0]     vinf_t;

  // ---------------------------------------------------------------------------
  // Compensator formats
  //   droop         u17, error filter LSB (2^-7 mV)
  //   e             s18, error filter LSB, positive when Vout is low
  //   coefficient   s24; ki, b0, b1, b2, g scaled by 2^-12; a1, a2 by 2^-22
  //   I             s36 Q2.34, exact sum of ki x e
  //   P             s32 Q2.30, eight guard bits below u
  //   u, um         s24 Q2.22
  //   target offset s18, error filter LSB
  //   RV            u24, 2^38 / (10 x VREF)
  //   FF            u24 Q0.24 = Vref / Vin
  //   duty          u16 Q0.16 of the period
  //   ramp          u17 Q1.16 soft-start fraction
  // ---------------------------------------------------------------------------
  localparam int DROOP_W      = 17;
  localparam int DROOP_SHIFT  = 9;
  localparam int XF_FRAC      = 11;
  localparam int E_W          = 18;
  localparam int COEF_W       = 24;
  localparam int B_SHIFT      = 12;
  localparam int A_SHIFT      = 22;
  localparam int PB_SHIFT     = 4;
  localparam int I_W          = 36;
  localparam int I_FRAC       = 34;
  localparam int P_W          = 32;
  localparam int P_FRAC       = 30;
  localparam int U_W          = 24;
  localparam int U_FRAC       = 22;
  localparam int TGT_W        = 18;
  localparam int RV_W         = 24;
  localparam int RV_SHIFT     = 16;
  localparam int TSTEP_SHIFT  = 16;
  localparam int VREF_TO_E    = 10;
  localparam int ERR_WINDOW_MIN = -512;
  localparam int FF_W         = 24;
  localparam int FF_FRAC      = 24;
  localparam int DUTY_W       = 16;
  localparam int RAMP_W       = 17;
  localparam int NBANK        = 4;
  localparam int BANK_W       = 2;
  localparam int NCOEF        = 7;

  typedef logic        [DROOP_W-1:0] droop_t;
  typedef logic signed [E_W-1:0]     err_t;
  typedef logic signed [COEF_W-1:0]  coef_t;
  typedef logic signed [U_W-1:0]     ufix_t;
  typedef logic signed [I_W-1:0]     integ_t;
  typedef logic signed [P_W-1:0]     pfix_t;
  typedef logic signed [TGT_W-1:0]   tgt_t;
  typedef logic        [RV_W-1:0]    rv_t;
  typedef logic        [FF_W-1:0]    ff_t;
  typedef logic        [DUTY_W-1:0]  duty_t;
  typedef logic        [BANK_W-1:0]  bank_t;

  typedef enum logic [2:0] {
    COEF_KI = 3'd0,
    COEF_B0 = 3'd1,
    COEF_B1 = 3'd2,
    COEF_B2 = 3'd3,
    COEF_A1 = 3'd4,
    COEF_A2 = 3'd5,
    COEF_G  = 3'd6
  } coef_sel_e;

  typedef struct packed {
    coef_t g;
    coef_t a2;
    coef_t a1;
    coef_t b2;
    coef_t b1;
    coef_t b0;
    coef_t ki;
  } coef_set_t;

  // Loop state. Bits [1:0] are the STATUS loop field, bit 2 marks the
  // closed ramp of soft start.
  typedef enum logic [2:0] {
    LOOP_OFF       = 3'd0,
    LOOP_WAIT      = 3'd1,
    LOOP_SS        = 3'd2,
    LOOP_CLOSED    = 3'd3,
    LOOP_SS_CLOSED = 3'd6
  } loop_state_e;

  // Minimum spacing of accepted error samples, in cycles
  localparam int SAMPLE_SPACING = 24;

  // ---------------------------------------------------------------------------
  // Compensator update schedule and shared multiplier
  //   steps     counted from the accepted sample
  //   products  read COMP_MUL_LAT steps after their issue
  //   operands  s25 by s33, three partial products of the wide operand
  // ---------------------------------------------------------------------------
  localparam int COMP_STEP_W      = 5;
  localparam int COMP_MUL_A_W     = 25;
  localparam int COMP_MUL_B_W     = 33;
  localparam int COMP_PROD_W      = COMP_MUL_A_W + COMP_MUL_B_W;
  localparam int COMP_SUM_W       = 40;
  localparam int COMP_MUL_LAT     = 3;
  localparam int COMP_STEP_E      = 1;
  localparam int COMP_STEP_B0     = 2;
  localparam int COMP_STEP_KI     = 3;
  localparam int COMP_STEP_UM     = COMP_STEP_E + COMP_MUL_LAT;
  localparam int COMP_STEP_P      = COMP_STEP_B0 + COMP_MUL_LAT;
  localparam int COMP_STEP_I      = COMP_STEP_KI + COMP_MUL_LAT;
  localparam int COMP_STEP_USUM   = COMP_STEP_I + 1;
  localparam int COMP_STEP_U      = COMP_STEP_USUM + 1;
  localparam int COMP_STEP_FF     = COMP_STEP_U + 1;
  localparam int COMP_STEP_REL    = COMP_STEP_FF + 1;
  localparam int COMP_STEP_DUTY   = COMP_STEP_FF + COMP_MUL_LAT;
  localparam int COMP_STEP_END    = COMP_STEP_DUTY + 1;
  localparam int COMP_STEP_G      = COMP_STEP_END + 1;
  localparam int COMP_STEP_B1     = COMP_STEP_G + 1;
  localparam int COMP_STEP_B2     = COMP_STEP_B1 + 1;
  localparam int COMP_STEP_PDC    = COMP_STEP_G + COMP_MUL_LAT;
  localparam int COMP_STEP_REINIT = COMP_STEP_PDC + 1;
  localparam int COMP_STEP_A1     = COMP_STEP_REINIT + 1;
  localparam int COMP_STEP_A2     = COMP_STEP_A1 + 1;
  localparam int COMP_STEP_LAST   = COMP_STEP_A2 + COMP_MUL_LAT;
  localparam int TSTEP_W          = 20;

  typedef logic        [COMP_STEP_W-1:0]  comp_step_t;
  typedef logic signed [COMP_MUL_A_W-1:0] comp_mul_a_t;
  typedef logic signed [COMP_MUL_B_W-1:0] comp_mul_b_t;
  typedef logic signed [COMP_PROD_W-1:0]  comp_prod_t;
  typedef logic signed [COMP_SUM_W-1:0]   comp_sum_t;
  typedef logic        [TSTEP_W-1:0]      tstep_t;

  // ---------------------------------------------------------------------------
  // Divider
  //   feedforward   (VREF << 22) / Vin filter, 40 / 16 bits, 24-bit quotient
  //   sharing       (total current << 3) / N8
  //   reciprocal    RCP_DIVIDEND / VREF, RCP_DIVIDEND = 2^38 / 10 rounded
  // ---------------------------------------------------------------------------
  localparam int DIV_DVD_W    = 40;
  localparam int DIV_DVS_W    = 16;
  localparam int DIV_Q_W      = 24;
  localparam int FF_DVD_SHIFT = 22;
  localparam logic [DIV_DVD_W-1:0] RCP_DIVIDEND = 40'd27487790694;
  localparam int SHARE_W      = 24;

  typedef logic [SHARE_W-1:0] share_t;

  // ---------------------------------------------------------------------------
  // DPWM
  //   period        u10 counts of the clock, 360 to 900
  //   trim          s16 Q0.16 duty
  //   slot offsets  round half up of j x P / N, reciprocal with 18 fraction bits
  // ---------------------------------------------------------------------------
  localparam int PERIOD_W     = 10;
  localparam int PERIOD_MIN   = 360;
  localparam int PERIOD_MAX   = 900;
  localparam int MINT_W       = 8;
  localparam int TRIM_W       = 16;
  localparam int SLOT_RCP_W   = 18;

  typedef logic        [PERIOD_W-1:0] period_t;
  typedef logic signed [TRIM_W-1:0]   trim_t;

  typedef enum logic [1:0] {
    PWM_TRI  = 2'b00,
    PWM_LOW  = 2'b01,
    PWM_HIGH = 2'b10
  } pwm_e;

  // ---------------------------------------------------------------------------
  // Phase manager
  //   estimate acc  s36, total current LSB with 16 fraction bits
  //   balance acc   s24, duty LSB with 8 fraction bits
  // ---------------------------------------------------------------------------
  localparam int EST_ACC_W    = 36;
  localparam int EST_FRAC     = 16;
  localparam int EST_K_MIN    = 6;
  localparam int EST_K_MAX    = 16;
  localparam int BAL_ACC_W    = 24;
  localparam int BAL_FRAC     = 8;
  localparam int BAL_GAIN_SHIFT = 10;
  localparam int RCP_SHIFT    = 16;
  localparam int COUNT_RCP_W  = 17;

  // Reciprocal of a phase count, 2^RCP_SHIFT / n rounded
  function automatic logic [COUNT_RCP_W-1:0] count_recip(input logic [PH_CNT_W-1:0] n);
    case (n)
      4'd1:    return 17'd65536;
      4'd2:    return 17'd32768;
      4'd3:    return 17'd21845;
      4'd4:    return 17'd16384;
      4'd5:    return 17'd13107;
      4'd6:    return 17'd10923;
      4'd7:    return 17'd9362;
      4'd8:    return 17'd8192;
      default: return '0;
    endcase
  endfunction

  typedef enum logic [2:0] {
    PH_OFF      = 3'd0,
    PH_WAKING   = 3'd1,
    PH_RAMP_IN  = 3'd2,
    PH_ON       = 3'd3,
    PH_RAMP_OUT = 3'd4,
    PH_OFF_WAIT = 3'd5
  } phase_state_e;

  // ---------------------------------------------------------------------------
  // Hints
  // ---------------------------------------------------------------------------
  localparam int HINT_DEPTH   = 16;
  localparam int HINT_IDX_W   = 4;
  localparam int HINT_TAG_W   = 6;
  localparam int HINT_LOAD_W  = 10;
  localparam int HINT_DUR_W   = 16;
  localparam int HINT_DUR_SHIFT = 8;
  localparam int HINT_FAR_BIT = 46;
  localparam int EVLOG_DEPTH  = 32;
  localparam int EVLOG_IDX_W  = 5;

  typedef logic [HINT_TAG_W-1:0]  hint_tag_t;
  typedef logic [HINT_LOAD_W-1:0] hint_load_t;
  typedef logic [HINT_DUR_W-1:0]  hint_dur_t;

  typedef enum logic [2:0] {
    HEV_NONE        = 3'd0,
    HEV_ACTED       = 3'd1,
    HEV_ACTED_LATE  = 3'd2,
    HEV_EXPIRED     = 3'd3,
    HEV_CANCELLED   = 3'd4,
    HEV_RELEASED    = 3'd5,
    HEV_CANCEL_MISS = 3'd6
  } hint_outcome_e;

  typedef enum logic [2:0] {
    HPUSH_OK          = 3'd0,
    HPUSH_EXPIRED     = 3'd1,
    HPUSH_FULL        = 3'd2,
    HPUSH_TAG_LIVE    = 3'd3,
    HPUSH_PREFETCH_OFF = 3'd4,
    HPUSH_TOO_FAR     = 3'd5,
    HPUSH_NO_LOG      = 3'd6
  } hint_push_e;

  typedef struct packed {
    hint_tag_t     tag;
    hint_outcome_e outcome;
  } hint_event_t;

  // ---------------------------------------------------------------------------
  // Protection causes
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic ss_timeout;
    logic no_phase;
    logic vin_uv;
    logic uv;
    logic ov;
  } rail_cause_t;

  typedef struct packed {
    logic ready_stuck;
    logic wake_timeout;
    logic ready_lost;
    logic stage_fault;
    logic overcurrent;
  } phase_cause_t;

  localparam int RAIL_CAUSE_W  = $bits(rail_cause_t);
  localparam int PHASE_CAUSE_W = $bits(phase_cause_t);

endpackage
