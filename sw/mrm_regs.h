// =============================================================================
// mrm_regs.h : register offsets, fields and codes
// =============================================================================

#ifndef MRM_REGS_H
#define MRM_REGS_H

// -----------------------------------------------------------------------------
// Block constants
// -----------------------------------------------------------------------------
#define MRM_NPH                         8u
#define MRM_ID_VALUE                    0x4D524D31u
#define MRM_PERIOD_MIN                  360u
#define MRM_PERIOD_MAX                  900u
#define MRM_N_MIN_LIMIT                 1u
#define MRM_N_MAX_LIMIT                 8u
#define MRM_EST_K_MIN                   6u
#define MRM_EST_K_MAX                   16u
#define MRM_SKIP_MARGIN_MIN             1u
#define MRM_SKIP_MARGIN_MAX             4095u
#define MRM_SETTLE_BAND_MIN             128u
#define MRM_SETTLE_BAND_MAX             512u
#define MRM_SETTLE_COUNT_MIN            10u
#define MRM_LL_K_MAX                    10u
#define MRM_NBANK                       4u
#define MRM_HINT_DEPTH                  16u
#define MRM_EVLOG_DEPTH                 32u
#define MRM_HINT_DUR_SHIFT              8u
#define MRM_TIME_BITS                   48u

// AXI responses
#define MRM_RESP_OKAY                   0u
#define MRM_RESP_SLVERR                 2u
#define MRM_RESP_DECERR                 3u

// -----------------------------------------------------------------------------
// Control and configuration offsets
// -----------------------------------------------------------------------------
#define MRM_ID                          0x000u
#define MRM_CTRL                        0x004u
#define MRM_PHASE_CFG                   0x008u
#define MRM_PERIOD                      0x00Cu
#define MRM_MIN_TIME                    0x010u
#define MRM_DUTY_LIM                    0x014u
#define MRM_VREF                        0x018u
#define MRM_SS_STEP                     0x01Cu
#define MRM_RLL                         0x020u
#define MRM_BANK_MAP                    0x024u
#define MRM_COEF_COMMIT                 0x028u
#define MRM_COEF_BASE                   0x030u
#define MRM_COEF_KI                     0x030u
#define MRM_COEF_B0                     0x034u
#define MRM_COEF_B1                     0x038u
#define MRM_COEF_B2                     0x03Cu
#define MRM_COEF_A1                     0x040u
#define MRM_COEF_A2                     0x044u
#define MRM_COEF_G                      0x048u
#define MRM_FP_ENTRY                    0x050u
#define MRM_FP_EXIT                     0x054u
#define MRM_FP_SLOPE                    0x058u
#define MRM_FP_TIME                     0x05Cu
#define MRM_FP_SETTLE                   0x0B8u
#define MRM_EST_CFG                     0x060u
#define MRM_HYST                        0x064u
#define MRM_DWELL                       0x068u
#define MRM_ADD_TH_BASE                 0x06Cu
#define MRM_ADD_TH_A                    0x06Cu
#define MRM_ADD_TH_B                    0x070u
#define MRM_ADD_TH_C                    0x074u
#define MRM_ADD_TH_D                    0x078u
#define MRM_WAKE_TIMEOUT                0x080u
#define MRM_WAKE_DEFAULT                0x084u
#define MRM_OFF_MIN                     0x088u
#define MRM_STUCK_TIMEOUT               0x08Cu
#define MRM_BAL_GAIN                    0x090u
#define MRM_BAL_LIM                     0x094u
#define MRM_SENSE_CFG                   0x098u
#define MRM_ZC_TH                       0x09Cu
#define MRM_OC_CFG                      0x0A0u
#define MRM_OV_CFG                      0x0A4u
#define MRM_UV_CFG                      0x0A8u
#define MRM_VINUV_CFG                   0x0ACu
#define MRM_HINT_CFG                    0x0B0u
#define MRM_SKIP_MARGIN                 0x0B4u
#define MRM_CAL_BASE                    0x0C0u
#define MRM_CAL(p)                      (MRM_CAL_BASE + 4u * (unsigned)(p))
#define MRM_OC_LIMIT_BASE               0x0E0u
#define MRM_OC_LIMIT(p)                 (MRM_OC_LIMIT_BASE + 4u * (unsigned)(p))

// -----------------------------------------------------------------------------
// Status, cause and time offsets
// -----------------------------------------------------------------------------
#define MRM_STATUS                      0x100u
#define MRM_RAIL_CAUSE                  0x104u
#define MRM_IRQ_EN                      0x10Cu
#define MRM_IRQ_STATUS                  0x110u
#define MRM_DROP_COUNT                  0x114u
#define MRM_TIME_LO                     0x118u
#define MRM_TIME_HI                     0x11Cu
#define MRM_PHASE_CAUSE_BASE            0x120u
#define MRM_PHASE_CAUSE(p)              (MRM_PHASE_CAUSE_BASE + 4u * (unsigned)(p))

// -----------------------------------------------------------------------------
// Telemetry offsets
// -----------------------------------------------------------------------------
#define MRM_PHASE_STATUS_BASE           0x140u
#define MRM_PHASE_STATUS(p)             (MRM_PHASE_STATUS_BASE + 4u * (unsigned)(p))
#define MRM_IMON_AVG_BASE               0x160u
#define MRM_IMON_AVG(p)                 (MRM_IMON_AVG_BASE + 4u * (unsigned)(p))
#define MRM_TRIM_BASE                   0x180u
#define MRM_TRIM(p)                     (MRM_TRIM_BASE + 4u * (unsigned)(p))
#define MRM_ITOTAL                      0x1A0u
#define MRM_VIN_FILT                    0x1A4u
#define MRM_FF                          0x1A8u
#define MRM_DUTY                        0x1ACu
#define MRM_COMP_U                      0x1B0u
#define MRM_COMP_I                      0x1B4u
#define MRM_EST                         0x1B8u
#define MRM_SHARE                       0x1BCu

// -----------------------------------------------------------------------------
// Hint offsets
// -----------------------------------------------------------------------------
#define MRM_HINT_TS_LO                  0x200u
#define MRM_HINT_TS_HI                  0x204u
#define MRM_HINT_CMD                    0x208u
#define MRM_HINT_CANCEL                 0x20Cu
#define MRM_HINT_EVENT                  0x210u
#define MRM_HINT_STATUS                 0x214u
#define MRM_HINT_DROPS                  0x218u

// -----------------------------------------------------------------------------
// Reset values
// -----------------------------------------------------------------------------
#define MRM_CTRL_RESET                  0x00000000u
#define MRM_PHASE_CFG_RESET             0x0000FF18u
#define MRM_PERIOD_RESET                360u
#define MRM_MIN_TIME_RESET              0x0000120Bu
#define MRM_DUTY_LIM_RESET              0x40000000u
#define MRM_VREF_RESET                  9600u
#define MRM_SS_STEP_RESET               0x00400040u
#define MRM_RLL_RESET                   0x00000000u
#define MRM_FP_ENTRY_RESET              0x0000FFFFu
#define MRM_FP_EXIT_RESET               0x00000000u
#define MRM_FP_SLOPE_RESET              0x0000FFFFu
#define MRM_FP_TIME_RESET               0x00400002u
#define MRM_FP_SETTLE_RESET             0x00190100u
#define MRM_EST_CFG_RESET               10u
#define MRM_DWELL_RESET                 36000u
#define MRM_WAKE_TIMEOUT_RESET          36000u
#define MRM_WAKE_DEFAULT_RESET          10800u
#define MRM_OFF_MIN_RESET               3600u
#define MRM_STUCK_TIMEOUT_RESET         36000u
#define MRM_SENSE_CFG_RESET             0x00000026u
#define MRM_OC_CFG_RESET                8u
#define MRM_OV_CFG_RESET                0x000400C8u
#define MRM_UV_CFG_RESET                0x00040338u
#define MRM_VINUV_CFG_RESET             0x06407080u
#define MRM_HINT_CFG_RESET              2u
#define MRM_SKIP_MARGIN_RESET           0x00720010u
#define MRM_CAL_RESET                   0x08004000u
#define MRM_OC_LIMIT_RESET              0x00000FFFu

// -----------------------------------------------------------------------------
// Configuration fields
// -----------------------------------------------------------------------------
#define MRM_CTRL_RAIL_EN_SHIFT          0u
#define MRM_CTRL_RAIL_EN_MASK           0x00000001u
#define MRM_CTRL_AUTO_SHIFT             1u
#define MRM_CTRL_AUTO_MASK              0x00000002u
#define MRM_CTRL_SKIP_EN_SHIFT          2u
#define MRM_CTRL_SKIP_EN_MASK           0x00000004u
#define MRM_CTRL_LL_EN_SHIFT            3u
#define MRM_CTRL_LL_EN_MASK             0x00000008u
#define MRM_CTRL_PREFETCH_EN_SHIFT      4u
#define MRM_CTRL_PREFETCH_EN_MASK       0x00000010u
#define MRM_CTRL_SLOPE_EN_SHIFT         5u
#define MRM_CTRL_SLOPE_EN_MASK          0x00000020u

#define MRM_PHASE_CFG_N_CFG_SHIFT       0u
#define MRM_PHASE_CFG_N_CFG_MASK        0x0000000Fu
#define MRM_PHASE_CFG_N_MIN_SHIFT       4u
#define MRM_PHASE_CFG_N_MIN_MASK        0x000000F0u
#define MRM_PHASE_CFG_POPULATED_SHIFT   8u
#define MRM_PHASE_CFG_POPULATED_MASK    0x0000FF00u

#define MRM_PERIOD_P_SHIFT              0u
#define MRM_PERIOD_P_MASK               0x000003FFu

#define MRM_MIN_TIME_MIN_ON_SHIFT       0u
#define MRM_MIN_TIME_MIN_ON_MASK        0x000000FFu
#define MRM_MIN_TIME_MIN_OFF_SHIFT      8u
#define MRM_MIN_TIME_MIN_OFF_MASK       0x0000FF00u

#define MRM_DUTY_LIM_MIN_SHIFT          0u
#define MRM_DUTY_LIM_MIN_MASK           0x0000FFFFu
#define MRM_DUTY_LIM_MAX_SHIFT          16u
#define MRM_DUTY_LIM_MAX_MASK           0xFFFF0000u

#define MRM_RLL_RLL_SHIFT               0u
#define MRM_RLL_RLL_MASK                0x0000FFFFu
#define MRM_RLL_LL_K_SHIFT              16u
#define MRM_RLL_LL_K_MASK               0x000F0000u

#define MRM_BANK_MAP_SHIFT(n)           (2u * ((unsigned)(n) - 1u))
#define MRM_BANK_MAP_MASK(n)            (0x3u << MRM_BANK_MAP_SHIFT(n))

#define MRM_COEF_COMMIT_BANK_SHIFT      0u
#define MRM_COEF_COMMIT_BANK_MASK       0x00000003u
#define MRM_COEF_COMMIT_PENDING_SHIFT   8u
#define MRM_COEF_COMMIT_PENDING_MASK    0x00000100u
#define MRM_COEF_MASK                   0x00FFFFFFu

#define MRM_FP_TIME_MAX_ON_SHIFT        0u
#define MRM_FP_TIME_MAX_ON_MASK         0x0000FFFFu
#define MRM_FP_TIME_HOLDOFF_SHIFT       16u
#define MRM_FP_TIME_HOLDOFF_MASK        0xFFFF0000u
#define MRM_FP_SETTLE_BAND_SHIFT        0u
#define MRM_FP_SETTLE_BAND_MASK         0x00000FFFu
#define MRM_FP_SETTLE_COUNT_SHIFT       16u
#define MRM_FP_SETTLE_COUNT_MASK        0x00FF0000u

#define MRM_EST_CFG_EST_K_SHIFT         0u
#define MRM_EST_CFG_EST_K_MASK          0x0000001Fu

#define MRM_ADD_TH_LO_SHIFT             0u
#define MRM_ADD_TH_LO_MASK              0x0000FFFFu
#define MRM_ADD_TH_HI_SHIFT             16u
#define MRM_ADD_TH_HI_MASK              0xFFFF0000u

#define MRM_WAKE_DEFAULT_MASK           0x000FFFFFu

#define MRM_BAL_GAIN_KP_SHIFT           0u
#define MRM_BAL_GAIN_KP_MASK            0x0000FFFFu
#define MRM_BAL_GAIN_KI_SHIFT           16u
#define MRM_BAL_GAIN_KI_MASK            0xFFFF0000u
#define MRM_BAL_LIM_MASK                0x00007FFFu

#define MRM_SENSE_CFG_AVG_SHIFT_SHIFT   0u
#define MRM_SENSE_CFG_AVG_SHIFT_MASK    0x0000000Fu
#define MRM_SENSE_CFG_VIN_SHIFT_SHIFT   4u
#define MRM_SENSE_CFG_VIN_SHIFT_MASK    0x000000F0u
#define MRM_SENSE_CFG_ERR_SHIFT_SHIFT   8u
#define MRM_SENSE_CFG_ERR_SHIFT_MASK    0x00000F00u

#define MRM_OC_CFG_COUNT_SHIFT          0u
#define MRM_OC_CFG_COUNT_MASK           0x000000FFu
#define MRM_OV_CFG_TH_SHIFT             0u
#define MRM_OV_CFG_TH_MASK              0x000003FFu
#define MRM_OV_CFG_COUNT_SHIFT          16u
#define MRM_OV_CFG_COUNT_MASK           0x00FF0000u
#define MRM_UV_CFG_TH_SHIFT             0u
#define MRM_UV_CFG_TH_MASK              0x000003FFu
#define MRM_UV_CFG_COUNT_SHIFT          16u
#define MRM_UV_CFG_COUNT_MASK           0x00FF0000u
#define MRM_VINUV_CFG_TH_SHIFT          0u
#define MRM_VINUV_CFG_TH_MASK           0x0000FFFFu
#define MRM_VINUV_CFG_HYST_SHIFT        16u
#define MRM_VINUV_CFG_HYST_MASK         0xFFFF0000u

#define MRM_HINT_CFG_MARGIN_SHIFT       0u
#define MRM_HINT_CFG_MARGIN_MASK        0x0000000Fu

#define MRM_SKIP_MARGIN_SHIFT           0u
#define MRM_SKIP_MARGIN_MASK            0x00000FFFu
#define MRM_SKIP_K_SHIFT                16u
#define MRM_SKIP_K_MASK                 0x00FF0000u

#define MRM_CAL_GAIN_SHIFT              0u
#define MRM_CAL_GAIN_MASK               0x0000FFFFu
#define MRM_CAL_OFFSET_SHIFT            16u
#define MRM_CAL_OFFSET_MASK             0x0FFF0000u
#define MRM_OC_LIMIT_MASK               0x00000FFFu
#define MRM_SS_STEP_STEP_SHIFT          0u
#define MRM_SS_STEP_STEP_MASK           0x0000FFFFu
#define MRM_SS_STEP_TIMEOUT_SHIFT       16u
#define MRM_SS_STEP_TIMEOUT_MASK        0xFFFF0000u

// -----------------------------------------------------------------------------
// Status and cause fields
// -----------------------------------------------------------------------------
#define MRM_STATUS_LOOP_SHIFT           0u
#define MRM_STATUS_LOOP_MASK            0x00000003u
#define MRM_STATUS_FAST_SHIFT           2u
#define MRM_STATUS_FAST_MASK            0x00000004u
#define MRM_STATUS_FF_STALE_SHIFT       3u
#define MRM_STATUS_FF_STALE_MASK        0x00000008u
#define MRM_STATUS_VIN_UV_SHIFT         4u
#define MRM_STATUS_VIN_UV_MASK          0x00000010u
#define MRM_STATUS_RAMP_CLOSED_SHIFT    5u
#define MRM_STATUS_RAMP_CLOSED_MASK     0x00000020u
#define MRM_STATUS_N_SWITCHING_SHIFT    8u
#define MRM_STATUS_N_SWITCHING_MASK     0x00000F00u
#define MRM_STATUS_N_TARGET_SHIFT       12u
#define MRM_STATUS_N_TARGET_MASK        0x0000F000u
#define MRM_STATUS_USABLE_SHIFT         16u
#define MRM_STATUS_USABLE_MASK          0x00FF0000u
#define MRM_STATUS_SWITCHING_SHIFT      24u
#define MRM_STATUS_SWITCHING_MASK       0xFF000000u

// Loop states
#define MRM_LOOP_OFF                    0u
#define MRM_LOOP_WAIT                   1u
#define MRM_LOOP_SOFT_START             2u
#define MRM_LOOP_CLOSED                 3u

// Rail causes
#define MRM_RAIL_CAUSE_OV               0x00000001u
#define MRM_RAIL_CAUSE_UV               0x00000002u
#define MRM_RAIL_CAUSE_VIN_UV           0x00000004u
#define MRM_RAIL_CAUSE_NO_PHASE         0x00000008u
#define MRM_RAIL_CAUSE_SS_TIMEOUT       0x00000010u
#define MRM_RAIL_CAUSE_MASK             0x0000001Fu

// Phase causes
#define MRM_PHASE_CAUSE_OVERCURRENT     0x00000001u
#define MRM_PHASE_CAUSE_STAGE_FAULT     0x00000002u
#define MRM_PHASE_CAUSE_READY_LOST      0x00000004u
#define MRM_PHASE_CAUSE_WAKE_TIMEOUT    0x00000008u
#define MRM_PHASE_CAUSE_READY_STUCK     0x00000010u
#define MRM_PHASE_CAUSE_MASK            0x0000001Fu

// IRQ_EN and IRQ_STATUS
#define MRM_IRQ_RAIL_SHIFT              0u
#define MRM_IRQ_RAIL_MASK               0x0000001Fu
#define MRM_IRQ_PHASE_SHIFT             8u
#define MRM_IRQ_EN_PHASE_MASK           0x00001F00u
#define MRM_IRQ_STATUS_PHASE_MASK       0x0000FF00u
#define MRM_IRQ_HINT_EVENT_SHIFT        16u
#define MRM_IRQ_HINT_EVENT_MASK         0x00010000u
#define MRM_IRQ_HINT_ERROR_SHIFT        17u
#define MRM_IRQ_HINT_ERROR_MASK         0x00020000u

#define MRM_DROP_COUNT_MASK             0x0000FFFFu
#define MRM_TIME_HI_MASK                0x0000FFFFu

// -----------------------------------------------------------------------------
// Telemetry fields
// -----------------------------------------------------------------------------
#define MRM_PHASE_STATUS_STATE_SHIFT    0u
#define MRM_PHASE_STATUS_STATE_MASK     0x00000007u
#define MRM_PHASE_STATUS_WEIGHT_SHIFT   4u
#define MRM_PHASE_STATUS_WEIGHT_MASK    0x000000F0u
#define MRM_PHASE_STATUS_ENABLE_SHIFT   8u
#define MRM_PHASE_STATUS_ENABLE_MASK    0x00000100u
#define MRM_PHASE_STATUS_READY_SHIFT    9u
#define MRM_PHASE_STATUS_READY_MASK     0x00000200u
#define MRM_PHASE_STATUS_USABLE_SHIFT   10u
#define MRM_PHASE_STATUS_USABLE_MASK    0x00000400u
#define MRM_PHASE_STATUS_WAKE_LAT_SHIFT 12u
#define MRM_PHASE_STATUS_WAKE_LAT_MASK  0xFFFFF000u

// Phase states
#define MRM_PH_OFF                      0u
#define MRM_PH_WAKING                   1u
#define MRM_PH_RAMP_IN                  2u
#define MRM_PH_ON                       3u
#define MRM_PH_RAMP_OUT                 4u
#define MRM_PH_OFF_WAIT                 5u

#define MRM_IMON_AVG_CAL_SHIFT          0u
#define MRM_IMON_AVG_CAL_MASK           0x0000FFFFu
#define MRM_IMON_AVG_RAW_SHIFT          16u
#define MRM_IMON_AVG_RAW_MASK           0xFFFF0000u
#define MRM_TRIM_MASK                   0x0000FFFFu
#define MRM_VIN_FILT_MASK               0x0000FFFFu
#define MRM_FF_MASK                     0x00FFFFFFu
#define MRM_DUTY_MASK                   0x0000FFFFu
#define MRM_SHARE_MASK                  0x00FFFFFFu

// -----------------------------------------------------------------------------
// Hint fields and codes
// -----------------------------------------------------------------------------
#define MRM_HINT_TS_HI_MASK             0x0000FFFFu

#define MRM_HINT_CMD_TAG_SHIFT          0u
#define MRM_HINT_CMD_TAG_MASK           0x0000003Fu
#define MRM_HINT_CMD_LOAD_SHIFT         6u
#define MRM_HINT_CMD_LOAD_MASK          0x0000FFC0u
#define MRM_HINT_CMD_DUR_SHIFT          16u
#define MRM_HINT_CMD_DUR_MASK           0xFFFF0000u
#define MRM_HINT_CMD_RESULT_MASK        0x00000007u

#define MRM_HINT_CANCEL_TAG_MASK        0x0000003Fu

#define MRM_HINT_EVENT_TAG_SHIFT        0u
#define MRM_HINT_EVENT_TAG_MASK         0x0000003Fu
#define MRM_HINT_EVENT_OUTCOME_SHIFT    8u
#define MRM_HINT_EVENT_OUTCOME_MASK     0x00000700u
#define MRM_HINT_EVENT_VALID_SHIFT      31u
#define MRM_HINT_EVENT_VALID_MASK       0x80000000u

#define MRM_HINT_STATUS_LIVE_SHIFT      0u
#define MRM_HINT_STATUS_LIVE_MASK       0x0000001Fu
#define MRM_HINT_STATUS_LOGGED_SHIFT    8u
#define MRM_HINT_STATUS_LOGGED_MASK     0x00003F00u
#define MRM_HINT_STATUS_STICKY_SHIFT    16u
#define MRM_HINT_STATUS_STICKY_MASK     0x001F0000u
#define MRM_HINT_STATUS_FULL            0x00010000u
#define MRM_HINT_STATUS_TAG_LIVE        0x00020000u
#define MRM_HINT_STATUS_PREFETCH_OFF    0x00040000u
#define MRM_HINT_STATUS_TOO_FAR         0x00080000u
#define MRM_HINT_STATUS_NO_LOG          0x00100000u

#define MRM_HINT_DROPS_MASK             0x0000FFFFu

// Push results read from HINT_CMD
#define MRM_HPUSH_OK                    0u
#define MRM_HPUSH_EXPIRED               1u
#define MRM_HPUSH_FULL                  2u
#define MRM_HPUSH_TAG_LIVE              3u
#define MRM_HPUSH_PREFETCH_OFF          4u
#define MRM_HPUSH_TOO_FAR               5u
#define MRM_HPUSH_NO_LOG                6u

// Event outcomes read from HINT_EVENT
#define MRM_HEV_NONE                    0u
#define MRM_HEV_ACTED                   1u
#define MRM_HEV_ACTED_LATE              2u
#define MRM_HEV_EXPIRED                 3u
#define MRM_HEV_CANCELLED               4u
#define MRM_HEV_RELEASED                5u
#define MRM_HEV_CANCEL_MISS             6u

#endif
