// =============================================================================
// mrm_dpc_regs.h : DPC register offsets, fields and ranges
// =============================================================================

#ifndef MRM_DPC_REGS_H
#define MRM_DPC_REGS_H

// -----------------------------------------------------------------------------
// Block constants
// -----------------------------------------------------------------------------
#define MRM_DPC_NS_MAX                  8u
#define MRM_DPC_NC_MAX                  16u
#define MRM_DPC_NCLASS                  4u
#define MRM_DPC_ID_VALUE                0x4D524450u
#define MRM_DPC_LEVEL_MAX               256u
#define MRM_DPC_DEMAND_MAX              4096u
#define MRM_DPC_AVG_K_MAX               20u
#define MRM_DPC_RELEASE_STEP_MIN        1u
#define MRM_DPC_RELEASE_STEP_MAX        256u
#define MRM_DPC_RELEASE_INTERVAL_MIN    1u
#define MRM_DPC_RELEASE_INTERVAL_MAX    65535u
#define MRM_DPC_MIN_CODE_NONE           511u

// AXI responses
#define MRM_DPC_RESP_OKAY               0u
#define MRM_DPC_RESP_SLVERR             2u
#define MRM_DPC_RESP_DECERR             3u

// -----------------------------------------------------------------------------
// Control and configuration offsets
// -----------------------------------------------------------------------------
#define MRM_DPC_ID                      0x000u
#define MRM_DPC_CTRL                    0x004u
#define MRM_DPC_SNS_EN                  0x014u
#define MRM_DPC_THRESH                  0x018u
#define MRM_DPC_SEV_LEVEL1              0x01Cu
#define MRM_DPC_SEV_LEVEL2              0x020u
#define MRM_DPC_SEV_LEVEL3              0x024u
#define MRM_DPC_STALE_CFG               0x028u
#define MRM_DPC_ALERT_LEVEL             0x02Cu
#define MRM_DPC_HOLD                    0x030u
#define MRM_DPC_RELEASE                 0x034u
#define MRM_DPC_CLASS_MAP               0x038u
#define MRM_DPC_TLM_TIMEOUT             0x03Cu
#define MRM_DPC_CEIL_BASE               0x040u
#define MRM_DPC_CEIL(k)                 (MRM_DPC_CEIL_BASE + 4u * (unsigned)(k))
#define MRM_DPC_SAFE_DEMAND             0x050u
#define MRM_DPC_AVG_K                   0x054u
#define MRM_DPC_PL1_LIMIT               0x058u
#define MRM_DPC_PL1_KP                  0x05Cu
#define MRM_DPC_PL1_KI                  0x060u
#define MRM_DPC_PL2_LIMIT               0x064u
#define MRM_DPC_PL2_KP                  0x068u
#define MRM_DPC_PL2_KI                  0x06Cu
#define MRM_DPC_ICC_LIMIT               0x070u
#define MRM_DPC_ICC_HYST                0x074u
#define MRM_DPC_ICC_STEP                0x078u
#define MRM_DPC_OFFSET_BASE             0x080u
#define MRM_DPC_OFFSET(s)               (MRM_DPC_OFFSET_BASE + 4u * (unsigned)(s))
#define MRM_DPC_CLUSTER_BASE            0x0C0u
#define MRM_DPC_CLUSTER(c)              (MRM_DPC_CLUSTER_BASE + 4u * (unsigned)(c))

// -----------------------------------------------------------------------------
// Status and cause offsets
// -----------------------------------------------------------------------------
#define MRM_DPC_STATUS                  0x008u
#define MRM_DPC_CAUSE                   0x00Cu
#define MRM_DPC_IRQ_EN                  0x010u

// -----------------------------------------------------------------------------
// Telemetry and counter offsets
// -----------------------------------------------------------------------------
#define MRM_DPC_UPDATES                 0x100u
#define MRM_DPC_POWER                   0x104u
#define MRM_DPC_AVG_SHORT               0x108u
#define MRM_DPC_AVG_LONG                0x10Cu
#define MRM_DPC_PEAK_CURR               0x110u
#define MRM_DPC_CAP_DEMAND              0x114u
#define MRM_DPC_PL1_DEMAND              0x118u
#define MRM_DPC_PL2_DEMAND              0x11Cu
#define MRM_DPC_ICC_DEMAND              0x120u
#define MRM_DPC_DMAX                    0x124u
#define MRM_DPC_OVERRUNS                0x128u
#define MRM_DPC_TLM_LAST                0x12Cu
#define MRM_DPC_INTERVAL                0x130u
#define MRM_DPC_ENERGY_LO               0x138u
#define MRM_DPC_ENERGY_HI               0x13Cu
#define MRM_DPC_SNS_STAT_BASE           0x140u
#define MRM_DPC_SNS_STAT(s)             (MRM_DPC_SNS_STAT_BASE + 4u * (unsigned)(s))
#define MRM_DPC_LEVEL_BASE              0x180u
#define MRM_DPC_LEVEL(c)                (MRM_DPC_LEVEL_BASE + 4u * (unsigned)(c))
#define MRM_DPC_BLOCKED_BASE            0x200u
#define MRM_DPC_BLOCKED_LO(c)           (MRM_DPC_BLOCKED_BASE + 8u * (unsigned)(c))
#define MRM_DPC_BLOCKED_HI(c)           (MRM_DPC_BLOCKED_BASE + 8u * (unsigned)(c) + 4u)

// -----------------------------------------------------------------------------
// Reset values
// -----------------------------------------------------------------------------
#define MRM_DPC_CTRL_RESET              0x00000000u
#define MRM_DPC_SNS_EN_RESET            0x00000000u
#define MRM_DPC_THRESH_RESET            0x00000000u
#define MRM_DPC_SEV_LEVEL1_RESET        0x00000040u
#define MRM_DPC_SEV_LEVEL2_RESET        0x00000080u
#define MRM_DPC_SEV_LEVEL3_RESET        0x00000100u
#define MRM_DPC_STALE_CFG_RESET         0x00020000u
#define MRM_DPC_ALERT_LEVEL_RESET       0x00000100u
#define MRM_DPC_HOLD_RESET              0x00000100u
#define MRM_DPC_RELEASE_RESET           0x00100008u
#define MRM_DPC_CLASS_MAP_RESET         0x00000000u
#define MRM_DPC_TLM_TIMEOUT_RESET       0x00000000u
#define MRM_DPC_CEIL_RESET              0x00000100u
#define MRM_DPC_SAFE_DEMAND_RESET       0x00000000u
#define MRM_DPC_AVG_K_RESET             0x00000C04u
#define MRM_DPC_PL_LIMIT_RESET          0x001FFFFFu
#define MRM_DPC_PL_GAIN_RESET           0x00000000u
#define MRM_DPC_ICC_LIMIT_RESET         0x0000FFFFu
#define MRM_DPC_ICC_HYST_RESET          0x00000000u
#define MRM_DPC_ICC_STEP_RESET          0x00000000u
#define MRM_DPC_OFFSET_RESET            0x00000000u
#define MRM_DPC_CLUSTER_RESET           0x00000000u
#define MRM_DPC_CAUSE_RESET             0x00000000u
#define MRM_DPC_IRQ_EN_RESET            0x00000000u

// -----------------------------------------------------------------------------
// Configuration fields
// -----------------------------------------------------------------------------
#define MRM_DPC_CTRL_EN_SHIFT           0u
#define MRM_DPC_CTRL_EN_MASK            0x00000001u
#define MRM_DPC_CTRL_DROOP_EN_SHIFT     1u
#define MRM_DPC_CTRL_DROOP_EN_MASK      0x00000002u
#define MRM_DPC_CTRL_PL1_EN_SHIFT       2u
#define MRM_DPC_CTRL_PL1_EN_MASK        0x00000004u
#define MRM_DPC_CTRL_PL2_EN_SHIFT       3u
#define MRM_DPC_CTRL_PL2_EN_MASK        0x00000008u
#define MRM_DPC_CTRL_ICC_EN_SHIFT       4u
#define MRM_DPC_CTRL_ICC_EN_MASK        0x00000010u
#define MRM_DPC_CTRL_ALERT_EN_SHIFT     5u
#define MRM_DPC_CTRL_ALERT_EN_MASK      0x00000020u

#define MRM_DPC_SNS_EN_MASK             0x000000FFu

#define MRM_DPC_THRESH_TH1_SHIFT        0u
#define MRM_DPC_THRESH_TH1_MASK         0x000000FFu
#define MRM_DPC_THRESH_TH2_SHIFT        8u
#define MRM_DPC_THRESH_TH2_MASK         0x0000FF00u
#define MRM_DPC_THRESH_TH3_SHIFT        16u
#define MRM_DPC_THRESH_TH3_MASK         0x00FF0000u

#define MRM_DPC_LEVEL_MASK              0x000001FFu

#define MRM_DPC_STALE_CFG_TIMEOUT_SHIFT 0u
#define MRM_DPC_STALE_CFG_TIMEOUT_MASK  0x0000FFFFu
#define MRM_DPC_STALE_CFG_SEV_SHIFT     16u
#define MRM_DPC_STALE_CFG_SEV_MASK      0x00030000u

#define MRM_DPC_HOLD_MASK               0x0000FFFFu

#define MRM_DPC_RELEASE_STEP_SHIFT      0u
#define MRM_DPC_RELEASE_STEP_MASK       0x000001FFu
#define MRM_DPC_RELEASE_INTERVAL_SHIFT  16u
#define MRM_DPC_RELEASE_INTERVAL_MASK   0xFFFF0000u

#define MRM_DPC_CLASS_MAP_SHIFT(c)      (2u * (unsigned)(c))
#define MRM_DPC_CLASS_MAP_MASK(c)       (0x3u << MRM_DPC_CLASS_MAP_SHIFT(c))

#define MRM_DPC_TLM_TIMEOUT_MASK        0x0000FFFFu
#define MRM_DPC_DEMAND_MASK             0x00001FFFu

#define MRM_DPC_AVG_K_SHORT_SHIFT       0u
#define MRM_DPC_AVG_K_SHORT_MASK        0x0000001Fu
#define MRM_DPC_AVG_K_LONG_SHIFT        8u
#define MRM_DPC_AVG_K_LONG_MASK         0x00001F00u

#define MRM_DPC_PL_LIMIT_MASK           0x001FFFFFu
#define MRM_DPC_PL_GAIN_MASK            0x0000FFFFu
#define MRM_DPC_ICC_LIMIT_MASK          0x0000FFFFu
#define MRM_DPC_ICC_HYST_MASK           0x0000FFFFu
#define MRM_DPC_OFFSET_MASK             0x000000FFu

#define MRM_DPC_CLUSTER_MASK_SHIFT      0u
#define MRM_DPC_CLUSTER_MASK_MASK       0x000000FFu
#define MRM_DPC_CLUSTER_FLOOR_SHIFT     16u
#define MRM_DPC_CLUSTER_FLOOR_MASK      0x01FF0000u

// -----------------------------------------------------------------------------
// Status and cause fields
// -----------------------------------------------------------------------------
#define MRM_DPC_STATUS_STATE_SHIFT      0u
#define MRM_DPC_STATUS_STATE_MASK       0x00000003u
#define MRM_DPC_STATUS_ALERT_SHIFT      2u
#define MRM_DPC_STATUS_ALERT_MASK       0x00000004u
#define MRM_DPC_STATUS_TLM_STALE_SHIFT  3u
#define MRM_DPC_STATUS_TLM_STALE_MASK   0x00000008u
#define MRM_DPC_STATUS_SNS_STALE_SHIFT  8u
#define MRM_DPC_STATUS_SNS_STALE_MASK   0x0000FF00u

// Throttle states
#define MRM_DPC_STATE_OFF               0u
#define MRM_DPC_STATE_ON                1u
#define MRM_DPC_STATE_DRAIN             2u

// CAUSE and IRQ_EN
#define MRM_DPC_CAUSE_SNS_STALE_SHIFT   0u
#define MRM_DPC_CAUSE_SNS_STALE_MASK    0x000000FFu
#define MRM_DPC_CAUSE_SNS_STALE(s)      (1u << (unsigned)(s))
#define MRM_DPC_CAUSE_SEV3              0x00000100u
#define MRM_DPC_CAUSE_TLM_STALE         0x00000200u
#define MRM_DPC_CAUSE_OVERRUN           0x00000400u
#define MRM_DPC_CAUSE_PL1               0x00000800u
#define MRM_DPC_CAUSE_PL2               0x00001000u
#define MRM_DPC_CAUSE_ICC               0x00002000u
#define MRM_DPC_CAUSE_ALERT             0x00004000u
#define MRM_DPC_CAUSE_MASK              0x00007FFFu

// -----------------------------------------------------------------------------
// Telemetry fields
// -----------------------------------------------------------------------------
#define MRM_DPC_UPDATES_MASK            0x0000FFFFu
#define MRM_DPC_POWER_MASK              0x001FFFFFu
#define MRM_DPC_PEAK_CURR_MASK          0x0000FFFFu
#define MRM_DPC_OVERRUNS_MASK           0x0000FFFFu
#define MRM_DPC_INTERVAL_MASK           0x0000FFFFu

#define MRM_DPC_TLM_LAST_V_SHIFT        0u
#define MRM_DPC_TLM_LAST_V_MASK         0x0000FFFFu
#define MRM_DPC_TLM_LAST_I_SHIFT        16u
#define MRM_DPC_TLM_LAST_I_MASK         0xFFFF0000u

// SNS_STAT, MIN sign-extended from bit 9
#define MRM_DPC_SNS_STAT_MIN_SHIFT      0u
#define MRM_DPC_SNS_STAT_MIN_MASK       0x0000FFFFu
#define MRM_DPC_SNS_STAT_EVENTS_SHIFT   16u
#define MRM_DPC_SNS_STAT_EVENTS_MASK    0xFFFF0000u

#endif
