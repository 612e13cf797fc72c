// =============================================================================
// dpc_ref.c : cycle model of the DPC, bit for bit
// =============================================================================

#include <stdio.h>
#include <string.h>

#include "dpc_ref.h"

// =============================================================================
// Register map
// =============================================================================

#define A_ID           0x000
#define A_CTRL         0x004
#define A_STATUS       0x008
#define A_CAUSE        0x00C
#define A_IRQ_EN       0x010
#define A_SNS_EN       0x014
#define A_THRESH       0x018
#define A_SEV_LEVEL1   0x01C
#define A_SEV_LEVEL2   0x020
#define A_SEV_LEVEL3   0x024
#define A_STALE_CFG    0x028
#define A_ALERT_LEVEL  0x02C
#define A_HOLD         0x030
#define A_RELEASE      0x034
#define A_CLASS_MAP    0x038
#define A_TLM_TIMEOUT  0x03C
#define A_CEIL         0x040
#define A_SAFE_DEMAND  0x050
#define A_AVG_K        0x054
#define A_PL1_LIMIT    0x058
#define A_PL1_KP       0x05C
#define A_PL1_KI       0x060
#define A_PL2_LIMIT    0x064
#define A_PL2_KP       0x068
#define A_PL2_KI       0x06C
#define A_ICC_LIMIT    0x070
#define A_ICC_HYST     0x074
#define A_ICC_STEP     0x078
#define A_OFFSET       0x080
#define A_CLUSTER      0x0C0
#define A_UPDATES      0x100
#define A_POWER        0x104
#define A_AVG_SHORT    0x108
#define A_AVG_LONG     0x10C
#define A_PEAK_CURR    0x110
#define A_CAP_DEMAND   0x114
#define A_PL1_DEMAND   0x118
#define A_PL2_DEMAND   0x11C
#define A_ICC_DEMAND   0x120
#define A_DMAX         0x124
#define A_OVERRUNS     0x128
#define A_TLM_LAST     0x12C
#define A_INTERVAL     0x130
#define A_ENERGY_LO    0x138
#define A_ENERGY_HI    0x13C
#define A_SNS_STAT     0x140
#define A_LEVEL        0x180
#define A_BLOCKED      0x200

#define DPC_ID_VALUE   0x4D524450u
#define RESP_DECERR    3

// Field positions and limits
#define CTRL_EN        0x01u
#define CTRL_DROOP_EN  0x02u
#define CTRL_PL1_EN    0x04u
#define CTRL_PL2_EN    0x08u
#define CTRL_ICC_EN    0x10u
#define CTRL_ALERT_EN  0x20u
#define CTRL_MASK      0x3Fu

#define CAUSE_SEV3      (1u << 8)
#define CAUSE_TLM_STALE (1u << 9)
#define CAUSE_OVERRUN   (1u << 10)
#define CAUSE_PL1       (1u << 11)
#define CAUSE_PL2       (1u << 12)
#define CAUSE_ICC       (1u << 13)
#define CAUSE_ALERT     (1u << 14)
#define CAUSE_MASK      0x7FFFu

#define LEVEL_MAX      256
#define DEMAND_MAX     4096
#define AVG_K_MAX      20
#define AVG_F          20
#define POWER_SHIFT    11
#define KP_SHIFT       12
#define PI_F           16
#define ERR_MAX        ((1 << 17) - 1)
#define ERR_MIN        (-(1 << 17))
#define CORR_NONE      511
#define SAT16          0xFFFFu

#define ACCESS_MAX     8

// =============================================================================
// State
// =============================================================================

// Operands of one update, copied at its launch edge
typedef struct {
  int      kind;
  int      stale;
  uint32_t volt, curr, interval;
  uint32_t ctrl, safe_demand, avg_k, class_map;
  uint32_t ceil[4];
  uint32_t pl_limit[2], pl_kp[2], pl_ki[2];
  uint32_t icc_limit, icc_hyst, icc_step;
} operands_t;

typedef struct {
  // registers
  uint32_t ctrl, irq_en, sns_en, thresh, sev_level[3], stale_cfg;
  uint32_t alert_level, hold, release, class_map, tlm_timeout, ceil[4];
  uint32_t safe_demand, avg_k, pl_limit[2], pl_kp[2], pl_ki[2];
  uint32_t icc_limit, icc_hyst, icc_step, offset[DPC_NS_MAX];
  uint32_t cluster[DPC_NC_MAX];
  uint32_t cause;
  int      irq;

  // synchronizers
  int      rst_sync[2];
  int      alert_stage[2];
  int      alert_prev;

  // droop path
  int      sns_valid_r[DPC_NS_MAX];
  int      sns_code_r[DPC_NS_MAX];
  int      thc[DPC_NS_MAX][3];
  int      sev_hold[DPC_NS_MAX];
  uint32_t stale_cnt[DPC_NS_MAX];
  int      stale_prev[DPC_NS_MAX];
  int      min_code[DPC_NS_MAX];
  uint32_t events[DPC_NS_MAX];
  int      cluster_sev[DPC_NC_MAX];

  // telemetry
  uint32_t since;
  int      tlm_valid_r;
  uint32_t volt_r, curr_r, interval_r;
  uint32_t peak_curr, overruns;
  int      hold_full;
  uint32_t hold_volt, hold_curr, hold_interval;
  int      tlm_stale_prev;

  // update sequence
  int        busy;
  int        seq_count;
  operands_t op;
  uint64_t   launches;

  // cap results
  uint32_t power, updates, cap_demand, dmax;
  uint64_t avg_acc[2];
  uint64_t energy;
  uint32_t pl_demand[2];
  uint32_t integ[2];
  uint32_t icc_demand;
  uint32_t cap_level[DPC_NC_MAX];
  uint32_t commits;
  int      committed, commit_kind;

  // throttle
  int      state;
  uint32_t level[DPC_NC_MAX];
  uint32_t hold_cnt[DPC_NC_MAX];
  uint32_t interval_cnt[DPC_NC_MAX];
  uint32_t issue_en;
  uint32_t counter;
  int      blocked_pipe[DPC_NC_MAX];
  uint64_t blocked[DPC_NC_MAX];
  uint32_t blocked_snap[DPC_NC_MAX];
  uint32_t energy_snap;
} state_t;

typedef struct {
  int      write;
  uint32_t addr, data, strb;
} access_t;

typedef struct {
  int     rst_n, sns_valid, tlm_valid, tlm_volt, tlm_curr, alert;
  int64_t sns_code;
} inputs_t;

// One stepped edge, kept so that a late access can be replayed
typedef struct {
  state_t  before;
  inputs_t in;
  access_t access[ACCESS_MAX];
  int      count;
} edge_t;

static int      ns_cfg = DPC_NS_MAX;
static int      nc_cfg = DPC_NC_MAX;
static state_t  cur;
static edge_t   history[DPC_REF_LAG_MAX];
static int      history_len;
static access_t pending[ACCESS_MAX];
static int      pending_count;

// =============================================================================
// Helpers
// =============================================================================

static int64_t asr(int64_t x, int s)
{
  if (x >= 0) return x >> s;
  return -((-(x + 1)) >> s) - 1;
}

static int64_t clamp(int64_t x, int64_t lo, int64_t hi)
{
  return x > hi ? hi : x < lo ? lo : x;
}

static uint32_t sat_inc16(uint32_t x)
{
  return x >= SAT16 ? SAT16 : x + 1;
}

static uint32_t bitrev8(uint32_t x)
{
  uint32_t r = 0;
  for (int b = 0; b < 8; b++)
    if (x & (1u << b)) r |= 1u << (7 - b);
  return r;
}

static int sext(uint32_t x, int width)
{
  uint32_t mask = (1u << width) - 1;
  uint32_t v    = x & mask;
  return (v >> (width - 1)) ? (int)v - (1 << width) : (int)v;
}

static uint32_t field(uint32_t x, int lo, int width)
{
  return (x >> lo) & ((1u << width) - 1);
}

static uint32_t recip(int n)
{
  static const uint32_t table[17] = {
    0, 65536, 32768, 21845, 16384, 13107, 10922, 9362, 8192,
    7281, 6553, 5957, 5461, 5041, 4681, 4369, 4096
  };
  return (n >= 1 && n <= 16) ? table[n] : 0;
}

// =============================================================================
// Reset
// =============================================================================

static void reset_block(state_t *s)
{
  int rst_sync0 = s->rst_sync[0];
  int rst_sync1 = s->rst_sync[1];

  memset(s, 0, sizeof(*s));
  s->rst_sync[0] = rst_sync0;
  s->rst_sync[1] = rst_sync1;

  s->thresh      = 0;
  s->sev_level[0] = 64;
  s->sev_level[1] = 128;
  s->sev_level[2] = 256;
  s->stale_cfg   = 2u << 16;
  s->alert_level = 256;
  s->hold        = 256;
  s->release     = (16u << 16) | 8u;
  for (int c = 0; c < 4; c++) s->ceil[c] = 256;
  s->avg_k       = (12u << 8) | 4u;
  s->pl_limit[0] = 0x1FFFFF;
  s->pl_limit[1] = 0x1FFFFF;
  s->icc_limit   = 0xFFFF;

  for (int i = 0; i < DPC_NS_MAX; i++) s->min_code[i] = CORR_NONE;
  s->issue_en = (1u << nc_cfg) - 1;
  s->state    = DPC_STATE_OFF;
}

// =============================================================================
// Register access
// =============================================================================

static int addr_mapped(uint32_t a, int *index)
{
  *index = 0;
  if (a <= A_ICC_STEP) return 1;
  if (a >= A_OFFSET && a < A_OFFSET + 4 * DPC_NS_MAX) {
    *index = (a - A_OFFSET) / 4;
    return *index < ns_cfg;
  }
  if (a >= A_CLUSTER && a < A_CLUSTER + 4 * DPC_NC_MAX) {
    *index = (a - A_CLUSTER) / 4;
    return *index < nc_cfg;
  }
  if (a >= A_UPDATES && a <= A_INTERVAL) return 1;
  if (a == A_ENERGY_LO || a == A_ENERGY_HI) return 1;
  if (a >= A_SNS_STAT && a < A_SNS_STAT + 4 * DPC_NS_MAX) {
    *index = (a - A_SNS_STAT) / 4;
    return *index < ns_cfg;
  }
  if (a >= A_LEVEL && a < A_LEVEL + 4 * DPC_NC_MAX) {
    *index = (a - A_LEVEL) / 4;
    return *index < nc_cfg;
  }
  if (a >= A_BLOCKED && a < A_BLOCKED + 8 * DPC_NC_MAX) {
    *index = (a - A_BLOCKED) / 8;
    return *index < nc_cfg;
  }
  return 0;
}

static int sensor_stale(const state_t *s, int i);
static int tlm_stale(const state_t *s);

// Value held in the cycle, as a read returns it
static uint32_t read_value(const state_t *s, uint32_t a)
{
  int i;
  addr_mapped(a, &i);

  if (a >= A_CEIL && a < A_CEIL + 16) return s->ceil[(a - A_CEIL) / 4];
  if (a >= A_OFFSET && a < A_OFFSET + 4 * DPC_NS_MAX) return (uint32_t)sext(s->offset[i], 8);
  if (a >= A_CLUSTER && a < A_CLUSTER + 4 * DPC_NC_MAX) return s->cluster[i];
  if (a >= A_SNS_STAT && a < A_SNS_STAT + 4 * DPC_NS_MAX)
    return ((uint32_t)s->min_code[i] & 0xFFFF) | (s->events[i] << 16);
  if (a >= A_LEVEL && a < A_LEVEL + 4 * DPC_NC_MAX) return s->level[i];
  if (a >= A_BLOCKED && a < A_BLOCKED + 8 * DPC_NC_MAX)
    return (a & 4) ? s->blocked_snap[i] : (uint32_t)s->blocked[i];

  switch (a) {
  case A_ID:          return DPC_ID_VALUE;
  case A_CTRL:        return s->ctrl;
  case A_STATUS: {
    uint32_t v = (uint32_t)s->state | ((uint32_t)s->alert_stage[1] << 2) |
                 ((uint32_t)tlm_stale(s) << 3);
    for (int k = 0; k < ns_cfg; k++) v |= (uint32_t)sensor_stale(s, k) << (8 + k);
    return v;
  }
  case A_CAUSE:       return s->cause;
  case A_IRQ_EN:      return s->irq_en;
  case A_SNS_EN:      return s->sns_en;
  case A_THRESH:      return s->thresh;
  case A_SEV_LEVEL1:  return s->sev_level[0];
  case A_SEV_LEVEL2:  return s->sev_level[1];
  case A_SEV_LEVEL3:  return s->sev_level[2];
  case A_STALE_CFG:   return s->stale_cfg;
  case A_ALERT_LEVEL: return s->alert_level;
  case A_HOLD:        return s->hold;
  case A_RELEASE:     return s->release;
  case A_CLASS_MAP:   return s->class_map;
  case A_TLM_TIMEOUT: return s->tlm_timeout;
  case A_SAFE_DEMAND: return s->safe_demand;
  case A_AVG_K:       return s->avg_k;
  case A_PL1_LIMIT:   return s->pl_limit[0];
  case A_PL1_KP:      return s->pl_kp[0];
  case A_PL1_KI:      return s->pl_ki[0];
  case A_PL2_LIMIT:   return s->pl_limit[1];
  case A_PL2_KP:      return s->pl_kp[1];
  case A_PL2_KI:      return s->pl_ki[1];
  case A_ICC_LIMIT:   return s->icc_limit;
  case A_ICC_HYST:    return s->icc_hyst;
  case A_ICC_STEP:    return s->icc_step;
  case A_UPDATES:     return s->updates;
  case A_POWER:       return s->power;
  case A_AVG_SHORT:   return (uint32_t)(s->avg_acc[0] >> AVG_F);
  case A_AVG_LONG:    return (uint32_t)(s->avg_acc[1] >> AVG_F);
  case A_PEAK_CURR:   return s->peak_curr;
  case A_CAP_DEMAND:  return s->cap_demand;
  case A_PL1_DEMAND:  return s->pl_demand[0];
  case A_PL2_DEMAND:  return s->pl_demand[1];
  case A_ICC_DEMAND:  return s->icc_demand;
  case A_DMAX:        return s->dmax;
  case A_OVERRUNS:    return s->overruns;
  case A_TLM_LAST:    return s->volt_r | (s->curr_r << 16);
  case A_INTERVAL:    return s->interval_r;
  case A_ENERGY_LO:   return (uint32_t)s->energy;
  case A_ENERGY_HI:   return s->energy_snap;
  default:            return 0;
  }
}

static uint32_t sensor_bits(void)
{
  return (1u << ns_cfg) - 1;
}

static uint32_t cause_bits(void)
{
  return CAUSE_MASK & ~(0xFFu & ~sensor_bits());
}

static int read_only(uint32_t a)
{
  if (a == A_ID || a == A_STATUS) return 1;
  if (a == A_PEAK_CURR) return 0;
  return a >= A_UPDATES;
}

// Writable bits of every register; the others read as zero
static uint32_t write_mask(uint32_t a)
{
  if (a >= A_CEIL && a < A_CEIL + 16) return 0x1FF;
  if (a >= A_OFFSET && a < A_OFFSET + 4 * DPC_NS_MAX) return 0xFF;
  if (a >= A_CLUSTER && a < A_CLUSTER + 4 * DPC_NC_MAX) return 0x01FF0000 | sensor_bits();

  switch (a) {
  case A_CTRL:        return CTRL_MASK;
  case A_CAUSE:
  case A_IRQ_EN:      return cause_bits();
  case A_SNS_EN:      return sensor_bits();
  case A_THRESH:      return 0xFFFFFF;
  case A_SEV_LEVEL1:
  case A_SEV_LEVEL2:
  case A_SEV_LEVEL3:
  case A_ALERT_LEVEL: return 0x1FF;
  case A_STALE_CFG:   return 0x3FFFF;
  case A_HOLD:        return 0xFFFF;
  case A_RELEASE:     return 0xFFFF01FF;
  case A_CLASS_MAP:   return nc_cfg == 16 ? 0xFFFFFFFFu : (1u << (2 * nc_cfg)) - 1;
  case A_TLM_TIMEOUT: return 0xFFFF;
  case A_SAFE_DEMAND:
  case A_ICC_STEP:    return 0x1FFF;
  case A_AVG_K:       return 0x1F1F;
  case A_PL1_LIMIT:
  case A_PL2_LIMIT:   return 0x1FFFFF;
  case A_PL1_KP:
  case A_PL1_KI:
  case A_PL2_KP:
  case A_PL2_KI:
  case A_ICC_LIMIT:
  case A_ICC_HYST:    return 0xFFFF;
  default:            return 0;
  }
}

// Range of every field after the byte strobes are merged
static int in_range(uint32_t a, uint32_t v)
{
  if (a >= A_CEIL && a < A_CEIL + 16) return v <= LEVEL_MAX;
  if (a >= A_CLUSTER && a < A_CLUSTER + 4 * DPC_NC_MAX)
    return field(v, 16, 9) <= LEVEL_MAX;

  switch (a) {
  case A_THRESH:
    return field(v, 0, 8) >= field(v, 8, 8) && field(v, 8, 8) >= field(v, 16, 8);
  case A_SEV_LEVEL1:
  case A_SEV_LEVEL2:
  case A_SEV_LEVEL3:
  case A_ALERT_LEVEL:
    return v <= LEVEL_MAX;
  case A_RELEASE:
    return field(v, 0, 9) >= 1 && field(v, 0, 9) <= LEVEL_MAX && field(v, 16, 16) >= 1;
  case A_SAFE_DEMAND:
  case A_ICC_STEP:
    return v <= DEMAND_MAX;
  case A_AVG_K:
    return field(v, 0, 5) <= AVG_K_MAX && field(v, 8, 5) <= AVG_K_MAX;
  default:
    return 1;
  }
}

static uint32_t *reg_ptr(state_t *s, uint32_t a)
{
  if (a >= A_CEIL && a < A_CEIL + 16) return &s->ceil[(a - A_CEIL) / 4];
  if (a >= A_OFFSET && a < A_OFFSET + 4 * DPC_NS_MAX) return &s->offset[(a - A_OFFSET) / 4];
  if (a >= A_CLUSTER && a < A_CLUSTER + 4 * DPC_NC_MAX) return &s->cluster[(a - A_CLUSTER) / 4];

  switch (a) {
  case A_CTRL:        return &s->ctrl;
  case A_IRQ_EN:      return &s->irq_en;
  case A_SNS_EN:      return &s->sns_en;
  case A_THRESH:      return &s->thresh;
  case A_SEV_LEVEL1:  return &s->sev_level[0];
  case A_SEV_LEVEL2:  return &s->sev_level[1];
  case A_SEV_LEVEL3:  return &s->sev_level[2];
  case A_STALE_CFG:   return &s->stale_cfg;
  case A_ALERT_LEVEL: return &s->alert_level;
  case A_HOLD:        return &s->hold;
  case A_RELEASE:     return &s->release;
  case A_CLASS_MAP:   return &s->class_map;
  case A_TLM_TIMEOUT: return &s->tlm_timeout;
  case A_SAFE_DEMAND: return &s->safe_demand;
  case A_AVG_K:       return &s->avg_k;
  case A_PL1_LIMIT:   return &s->pl_limit[0];
  case A_PL1_KP:      return &s->pl_kp[0];
  case A_PL1_KI:      return &s->pl_ki[0];
  case A_PL2_LIMIT:   return &s->pl_limit[1];
  case A_PL2_KP:      return &s->pl_kp[1];
  case A_PL2_KI:      return &s->pl_ki[1];
  case A_ICC_LIMIT:   return &s->icc_limit;
  case A_ICC_HYST:    return &s->icc_hyst;
  case A_ICC_STEP:    return &s->icc_step;
  default:            return NULL;
  }
}

static uint32_t strobe_mask(uint32_t strb)
{
  uint32_t m = 0;
  for (int b = 0; b < 4; b++)
    if (strb & (1u << b)) m |= 0xFFu << (8 * b);
  return m;
}

static int write_response(const state_t *s, const access_t *w)
{
  int i;
  if (!addr_mapped(w->addr, &i)) return RESP_DECERR;
  if (w->addr == A_PEAK_CURR || w->addr == A_CAUSE) return DPC_RESP_OKAY;
  if (read_only(w->addr)) return DPC_RESP_SLVERR;

  uint32_t m      = strobe_mask(w->strb);
  uint32_t merged = ((read_value(s, w->addr) & ~m) | (w->data & m)) & write_mask(w->addr);
  return in_range(w->addr, merged) ? DPC_RESP_OKAY : DPC_RESP_SLVERR;
}

// =============================================================================
// Droop path
// =============================================================================

static int sensor_enabled(const state_t *s, int i)
{
  return (s->ctrl & CTRL_DROOP_EN) && ((s->sns_en >> i) & 1);
}

static int sensor_stale(const state_t *s, int i)
{
  uint32_t timeout = field(s->stale_cfg, 0, 16);
  return sensor_enabled(s, i) && timeout != 0 && s->stale_cnt[i] >= timeout;
}

static int sample_sev(const state_t *s, int i)
{
  int x = s->sns_code_r[i];
  if (x <= s->thc[i][2]) return 3;
  if (x <= s->thc[i][1]) return 2;
  if (x <= s->thc[i][0]) return 1;
  return 0;
}

static int present_sev(const state_t *s, int i)
{
  if (!sensor_enabled(s, i)) return 0;
  if (s->sns_valid_r[i]) return sample_sev(s, i);
  if (sensor_stale(s, i)) return (int)field(s->stale_cfg, 16, 2);
  return s->sev_hold[i];
}

static uint32_t droop_level(const state_t *s, int c)
{
  int sev = s->cluster_sev[c];
  return sev == 0 ? 0 : s->sev_level[sev - 1];
}

// =============================================================================
// Telemetry and cap update
// =============================================================================

static int tlm_stale(const state_t *s)
{
  return s->tlm_timeout != 0 && s->since >= s->tlm_timeout;
}

static void take_operands(const state_t *s, operands_t *op, int kind,
                          uint32_t volt, uint32_t curr, uint32_t interval)
{
  op->kind        = kind;
  op->stale       = tlm_stale(s);
  op->volt        = volt;
  op->curr        = curr;
  op->interval    = interval;
  op->ctrl        = s->ctrl;
  op->safe_demand = s->safe_demand;
  op->avg_k       = s->avg_k;
  op->class_map   = s->class_map;
  for (int c = 0; c < 4; c++) op->ceil[c] = s->ceil[c];
  for (int j = 0; j < 2; j++) {
    op->pl_limit[j] = s->pl_limit[j];
    op->pl_kp[j]    = s->pl_kp[j];
    op->pl_ki[j]    = s->pl_ki[j];
  }
  op->icc_limit = s->icc_limit;
  op->icc_hyst  = s->icc_hyst;
  op->icc_step  = s->icc_step;
}

static uint32_t pi_update(uint32_t *integ, int64_t e, uint32_t kp, uint32_t ki, int64_t dmax)
{
  int64_t q0   = clamp(*integ, 0, dmax << PI_F);
  int64_t prop = asr((int64_t)kp * e, KP_SHIFT);
  int64_t pre  = (q0 >> PI_F) + prop;
  int64_t q1;

  if ((pre >= dmax && e > 0) || (pre <= 0 && e < 0))
    q1 = q0;
  else
    q1 = clamp(q0 + (int64_t)ki * e, 0, dmax << PI_F);

  *integ = (uint32_t)q1;
  return (uint32_t)clamp((q1 >> PI_F) + prop, 0, dmax);
}

static uint32_t commit(state_t *ns, const state_t *s, int nc)
{
  const operands_t *op  = &s->op;
  uint32_t          set = 0;
  int64_t           n[4], span[4], base[4], dmax = 0;

  // Classes
  for (int c = 0; c < 4; c++) n[c] = 0;
  for (int k = 0; k < nc; k++) n[field(op->class_map, 2 * k, 2)]++;
  for (int c = 0; c < 4; c++) {
    span[c] = n[c] * op->ceil[c];
    base[c] = dmax;
    dmax += span[c];
  }

  // Power, energy and averages
  if (op->kind == 1) {
    int64_t p = ((int64_t)op->volt * op->curr) >> POWER_SHIFT;
    ns->power   = (uint32_t)p;
    ns->energy  = s->energy + (uint64_t)p * op->interval;
    ns->updates = (s->updates + 1) & 0xFFFF;
    for (int j = 0; j < 2; j++) {
      int     k = (int)field(op->avg_k, 8 * j, 5);
      int64_t a = (int64_t)s->avg_acc[j];
      ns->avg_acc[j] = (uint64_t)(a + asr((p << AVG_F) - a, k));
    }
  }

  // Limiters
  int64_t demand;
  if (op->kind == 1 && !op->stale) {
    for (int j = 0; j < 2; j++) {
      int      avg_index = j == 0 ? 1 : 0;
      int64_t  avg       = (int64_t)(ns->avg_acc[avg_index] >> AVG_F);
      int64_t  e         = clamp(avg - (int64_t)op->pl_limit[j], ERR_MIN, ERR_MAX);
      uint32_t enable    = j == 0 ? CTRL_PL1_EN : CTRL_PL2_EN;
      if (op->ctrl & enable) {
        ns->pl_demand[j] = pi_update(&ns->integ[j], e, op->pl_kp[j], op->pl_ki[j], dmax);
      } else {
        ns->pl_demand[j] = 0;
        ns->integ[j]     = 0;
      }
    }

    if (op->ctrl & CTRL_ICC_EN) {
      int64_t c    = s->icc_demand < dmax ? s->icc_demand : dmax;
      int64_t i    = op->curr;
      int64_t step = op->icc_step;
      if (i > (int64_t)op->icc_limit)
        c = c + step < dmax ? c + step : dmax;
      else if (i < (int64_t)op->icc_limit - (int64_t)op->icc_hyst)
        c = c - step > 0 ? c - step : 0;
      ns->icc_demand = (uint32_t)c;
    } else {
      ns->icc_demand = 0;
    }

    demand = ns->pl_demand[0];
    if (ns->pl_demand[1] > demand) demand = ns->pl_demand[1];
    if (ns->icc_demand > demand) demand = ns->icc_demand;

    if (ns->pl_demand[0] > 0) set |= CAUSE_PL1;
    if (ns->pl_demand[1] > 0) set |= CAUSE_PL2;
    if (ns->icc_demand > 0) set |= CAUSE_ICC;
  } else {
    demand = op->safe_demand < dmax ? op->safe_demand : dmax;
  }

  // Class split
  for (int c = 0; c < 4; c++) {
    if (n[c] == 0) continue;
    int64_t share = clamp(demand - base[c], 0, span[c]);
    int64_t q     = (share * recip((int)n[c])) >> 16;
    if ((q + 1) * n[c] <= share) q++;
    int64_t r     = share - q * n[c];
    int     taken = 0;
    for (int k = 0; k < nc; k++) {
      if ((int64_t)field(op->class_map, 2 * k, 2) != c) continue;
      ns->cap_level[k] = (uint32_t)(taken < r ? q + 1 : q);
      taken++;
    }
  }

  ns->cap_demand  = (uint32_t)demand;
  ns->dmax        = (uint32_t)dmax;
  ns->commits     = s->commits + 1;
  ns->committed   = 1;
  ns->commit_kind = op->kind;
  return set;
}

// =============================================================================
// One clock edge
// =============================================================================

static void apply_accesses(state_t *ns, const state_t *s, const access_t *acc, int count,
                           uint32_t *cause_clear, int *peak_clear, uint32_t *read_data)
{
  for (int k = 0; k < count; k++) {
    const access_t *x = &acc[k];
    int i;

    if (!x->write) {
      if (!addr_mapped(x->addr, &i)) {
        read_data[k] = 0;
        continue;
      }
      read_data[k] = read_value(s, x->addr);
      if (x->addr >= A_SNS_STAT && x->addr < A_SNS_STAT + 4 * DPC_NS_MAX) {
        ns->min_code[i] = CORR_NONE;
        ns->events[i]   = 0;
      }
      if (x->addr >= A_BLOCKED && x->addr < A_BLOCKED + 8 * DPC_NC_MAX && !(x->addr & 4))
        ns->blocked_snap[i] = (uint32_t)(s->blocked[i] >> 32);
      if (x->addr == A_ENERGY_LO) ns->energy_snap = (uint32_t)(s->energy >> 32);
      continue;
    }

    if (write_response(ns, x) != DPC_RESP_OKAY) continue;
    uint32_t m = strobe_mask(x->strb);
    if (x->addr == A_CAUSE) {
      *cause_clear |= x->data & m & cause_bits();
    } else if (x->addr == A_PEAK_CURR) {
      *peak_clear = 1;
    } else {
      uint32_t *reg = reg_ptr(ns, x->addr);
      *reg = ((*reg & ~m) | (x->data & m)) & write_mask(x->addr);
    }
  }
}

static void edge(state_t *s, const inputs_t *in, const access_t *acc, int count,
                 uint32_t *read_data)
{
  state_t  ns = *s;
  int      ns_n = ns_cfg, nc = nc_cfg;
  uint32_t set = 0;

  // Reset through the two-flop synchronizer
  if (!in->rst_n || !s->rst_sync[1]) {
    for (int k = 0; k < count; k++) read_data[k] = 0;
    reset_block(&ns);
    ns.rst_sync[1] = in->rst_n ? s->rst_sync[0] : 0;
    ns.rst_sync[0] = in->rst_n ? 1 : 0;
    *s = ns;
    return;
  }

  ns.committed = 0;

  // Bus accesses, with the hardware updates of the same edge below
  uint32_t cause_clear = 0;
  int      peak_clear  = 0;
  apply_accesses(&ns, s, acc, count, &cause_clear, &peak_clear, read_data);

  // Alert synchronizer
  ns.alert_stage[0] = in->alert & 1;
  ns.alert_stage[1] = s->alert_stage[0];
  ns.alert_prev     = s->alert_stage[1];
  if (s->alert_stage[1] && !s->alert_prev) set |= CAUSE_ALERT;

  // Sensors
  int present[DPC_NS_MAX] = {0};
  for (int i = 0; i < ns_n; i++) {
    int en    = sensor_enabled(s, i);
    int stale = sensor_stale(s, i);
    present[i] = present_sev(s, i);

    if (!en) {
      ns.sev_hold[i]  = 0;
      ns.stale_cnt[i] = 0;
    } else if (s->sns_valid_r[i]) {
      int sev  = sample_sev(s, i);
      int corr = s->sns_code_r[i] + sext(s->offset[i], 8);
      ns.sev_hold[i]  = sev;
      ns.stale_cnt[i] = 0;
      if (corr < ns.min_code[i]) ns.min_code[i] = corr;
      if (sev >= 2 && s->sev_hold[i] <= 1) ns.events[i] = sat_inc16(ns.events[i]);
      if (sev == 3) set |= CAUSE_SEV3;
    } else {
      ns.stale_cnt[i] = sat_inc16(s->stale_cnt[i]);
    }

    ns.stale_prev[i] = stale;
    if (stale && !s->stale_prev[i]) set |= 1u << i;

    for (int j = 0; j < 3; j++)
      ns.thc[i][j] = (int)field(s->thresh, 8 * j, 8) - sext(s->offset[i], 8);

    ns.sns_valid_r[i] = (in->sns_valid >> i) & 1;
    ns.sns_code_r[i]  = (int)(((uint64_t)in->sns_code >> (8 * i)) & 0xFF);
  }

  for (int c = 0; c < nc; c++) {
    int sev = 0;
    for (int i = 0; i < ns_n; i++)
      if (((s->cluster[c] >> i) & 1) && present[i] > sev) sev = present[i];
    ns.cluster_sev[c] = sev;
  }

  // Telemetry capture
  int stale_now = tlm_stale(s);
  ns.tlm_stale_prev = stale_now;
  if (stale_now && !s->tlm_stale_prev) set |= CAUSE_TLM_STALE;

  if (peak_clear) ns.peak_curr = 0;
  if (in->tlm_valid & 1) {
    ns.tlm_valid_r = 1;
    ns.volt_r      = (uint32_t)in->tlm_volt & 0xFFFF;
    ns.curr_r      = (uint32_t)in->tlm_curr & 0xFFFF;
    ns.interval_r  = sat_inc16(s->since);
    ns.since       = 0;
    if (ns.curr_r > ns.peak_curr) ns.peak_curr = ns.curr_r;
  } else {
    ns.tlm_valid_r = 0;
    ns.since       = sat_inc16(s->since);
  }

  // Update sequence
  if (s->busy) {
    if (s->seq_count == DPC_SEQ_LEN - 1) {
      ns.busy = 0;
      set |= commit(&ns, s, nc);
    } else {
      ns.seq_count = s->seq_count + 1;
    }
    if (s->tlm_valid_r) {
      if (s->hold_full) {
        ns.overruns = sat_inc16(s->overruns);
        set |= CAUSE_OVERRUN;
      }
      ns.hold_full     = 1;
      ns.hold_volt     = s->volt_r;
      ns.hold_curr     = s->curr_r;
      ns.hold_interval = s->interval_r;
    }
  } else {
    int kind = 0;
    if (s->hold_full) {
      take_operands(s, &ns.op, 1, s->hold_volt, s->hold_curr, s->hold_interval);
      kind = 1;
      ns.hold_full = 0;
      if (s->tlm_valid_r) {
        ns.hold_full     = 1;
        ns.hold_volt     = s->volt_r;
        ns.hold_curr     = s->curr_r;
        ns.hold_interval = s->interval_r;
      }
    } else if (s->tlm_valid_r) {
      take_operands(s, &ns.op, 1, s->volt_r, s->curr_r, s->interval_r);
      kind = 1;
    } else if (stale_now) {
      take_operands(s, &ns.op, 2, 0, 0, 0);
      kind = 2;
    }
    if (kind) {
      ns.busy      = 1;
      ns.seq_count = 0;
      ns.launches  = s->launches + 1;
    }
  }

  // Throttle
  uint32_t en       = s->ctrl & CTRL_EN;
  int      all_zero = 1;
  for (int c = 0; c < nc; c++)
    if (s->level[c] != 0 || droop_level(s, c) != 0) all_zero = 0;

  switch (s->state) {
  case DPC_STATE_OFF:   ns.state = en ? DPC_STATE_ON : DPC_STATE_OFF; break;
  case DPC_STATE_ON:    ns.state = en ? DPC_STATE_ON : DPC_STATE_DRAIN; break;
  default:              ns.state = en ? DPC_STATE_ON : all_zero ? DPC_STATE_OFF : DPC_STATE_DRAIN;
  }

  uint32_t hold_cfg = field(s->hold, 0, 16);
  uint32_t step     = field(s->release, 0, 9);
  uint32_t interval = field(s->release, 16, 16);
  int      alert_on = s->alert_stage[1] && (s->ctrl & CTRL_ALERT_EN);
  uint32_t issue    = 0;

  for (int c = 0; c < nc; c++) {
    uint32_t target = 0;
    if (s->state == DPC_STATE_ON) {
      target = droop_level(s, c);
      if (s->cap_level[c] > target) target = s->cap_level[c];
      if (alert_on && s->alert_level > target) target = s->alert_level;
      if (field(s->cluster[c], 16, 9) > target) target = field(s->cluster[c], 16, 9);
    } else if (s->state == DPC_STATE_DRAIN) {
      target = droop_level(s, c);
    }

    uint32_t level = s->level[c];
    if (target >= level) {
      ns.level[c]        = target;
      ns.hold_cnt[c]     = hold_cfg;
      ns.interval_cnt[c] = (interval - 1) & 0xFFFF;
    } else if (s->hold_cnt[c] > 0) {
      ns.hold_cnt[c]     = s->hold_cnt[c] - 1;
      ns.interval_cnt[c] = (interval - 1) & 0xFFFF;
    } else if (s->interval_cnt[c] > 0) {
      ns.interval_cnt[c] = s->interval_cnt[c] - 1;
    } else {
      ns.level[c]        = level > target + step ? level - step : target;
      ns.interval_cnt[c] = (interval - 1) & 0xFFFF;
    }

    uint32_t phase = (bitrev8(s->counter) + (uint32_t)c * 256 / nc) & 0xFF;
    if (phase >= ns.level[c]) issue |= 1u << c;

    ns.blocked_pipe[c] = !((s->issue_en >> c) & 1);
    ns.blocked[c]      = s->blocked[c] + (uint64_t)s->blocked_pipe[c];
  }
  ns.issue_en = issue;
  ns.counter  = (s->counter + 1) & 0xFF;

  // Causes and interrupt
  ns.cause = ((ns.cause & ~cause_clear) | set) & CAUSE_MASK;
  ns.irq   = (s->cause & s->irq_en & CAUSE_MASK) != 0;

  ns.rst_sync[0] = 1;
  ns.rst_sync[1] = 1;
  *s = ns;
}

// =============================================================================
// Interface
// =============================================================================

void dpc_ref_reset(int32_t ns, int32_t nc)
{
  ns_cfg = ns < 1 ? 1 : ns > DPC_NS_MAX ? DPC_NS_MAX : ns;
  nc_cfg = nc < 2 ? 2 : nc > DPC_NC_MAX ? DPC_NC_MAX : nc;
  memset(&cur, 0, sizeof(cur));
  reset_block(&cur);
  history_len   = 0;
  pending_count = 0;
}

// Restores the state before the edge lag steps back, adds the access there
// and replays the later edges. Returns the read data of that access.
static uint32_t replay_with(const access_t *x, int lag)
{
  int      first = history_len - lag;
  uint32_t data  = 0;
  edge_t  *e     = &history[first];

  if (e->count < ACCESS_MAX) e->access[e->count++] = *x;
  cur = e->before;
  for (int k = first; k < history_len; k++) {
    uint32_t read_data[ACCESS_MAX];
    history[k].before = cur;
    edge(&cur, &history[k].in, history[k].access, history[k].count, read_data);
    if (k == first) data = read_data[history[k].count - 1];
  }
  return data;
}

static int add_access(int write, int32_t addr, int32_t data, int32_t strb, int32_t lag,
                      uint32_t *read_data)
{
  access_t x;
  x.write = write;
  x.addr  = (uint32_t)addr & 0xFFC;
  x.data  = (uint32_t)data;
  x.strb  = (uint32_t)strb & 0xF;

  if (lag < 0 || lag > history_len) {
    fprintf(stderr, "dpc_ref: access lag %d beyond the %d edges kept\n", lag, history_len);
    return -1;
  }

  // The response is found on the state before the access edge
  const state_t *before = lag == 0 ? &cur : &history[history_len - lag].before;
  int            resp;
  if (write) {
    resp = write_response(before, &x);
  } else {
    int i;
    resp = addr_mapped(x.addr, &i) ? DPC_RESP_OKAY : RESP_DECERR;
  }

  if (lag == 0) {
    if (pending_count < ACCESS_MAX) pending[pending_count++] = x;
    if (!write) *read_data = resp == DPC_RESP_OKAY ? read_value(&cur, x.addr) : 0;
  } else {
    uint32_t value = replay_with(&x, lag);
    if (!write) *read_data = resp == DPC_RESP_OKAY ? value : 0;
  }
  return resp;
}

int32_t dpc_ref_write(int32_t addr, int32_t data, int32_t strb, int32_t lag)
{
  uint32_t unused = 0;
  return add_access(1, addr, data, strb, lag, &unused);
}

int32_t dpc_ref_read(int32_t addr, int32_t *data, int32_t lag)
{
  uint32_t value = 0;
  int      resp  = add_access(0, addr, 0, 0xF, lag, &value);
  *data = (int32_t)value;
  return resp;
}

void dpc_ref_step(int32_t rst_n, int32_t sns_valid, int64_t sns_code, int32_t tlm_valid,
                  int32_t tlm_volt, int32_t tlm_curr, int32_t alert)
{
  edge_t e;
  uint32_t read_data[ACCESS_MAX];

  e.before       = cur;
  e.in.rst_n     = rst_n;
  e.in.sns_valid = sns_valid;
  e.in.sns_code  = sns_code;
  e.in.tlm_valid = tlm_valid;
  e.in.tlm_volt  = tlm_volt;
  e.in.tlm_curr  = tlm_curr;
  e.in.alert     = alert;
  e.count        = pending_count;
  memcpy(e.access, pending, sizeof(pending));
  pending_count = 0;

  edge(&cur, &e.in, e.access, e.count, read_data);

  if (history_len == DPC_REF_LAG_MAX) {
    memmove(&history[0], &history[1], sizeof(edge_t) * (DPC_REF_LAG_MAX - 1));
    history_len--;
  }
  history[history_len++] = e;
}

int32_t dpc_ref_level(int32_t cluster)
{
  return (cluster >= 0 && cluster < nc_cfg) ? (int32_t)cur.level[cluster] : 0;
}

int32_t dpc_ref_issue_en(void) { return (int32_t)cur.issue_en; }
int32_t dpc_ref_irq(void) { return cur.irq; }
int32_t dpc_ref_state(void) { return cur.state; }
int32_t dpc_ref_cause(void) { return (int32_t)cur.cause; }
int32_t dpc_ref_commits(void) { return (int32_t)cur.commits; }
int32_t dpc_ref_committed(void) { return cur.committed; }
int32_t dpc_ref_commit_kind(void) { return cur.commit_kind; }

// Target of cluster c for the next edge
static uint32_t target_of(const state_t *s, int c)
{
  uint32_t target = 0;
  if (s->state == DPC_STATE_ON) {
    target = droop_level(s, c);
    if (s->cap_level[c] > target) target = s->cap_level[c];
    if (s->alert_stage[1] && (s->ctrl & CTRL_ALERT_EN) && s->alert_level > target)
      target = s->alert_level;
    if (field(s->cluster[c], 16, 9) > target) target = field(s->cluster[c], 16, 9);
  } else if (s->state == DPC_STATE_DRAIN) {
    target = droop_level(s, c);
  }
  return target;
}

int64_t dpc_ref_get(const char *name, int32_t index)
{
  const state_t *s = &cur;
  int            c = index < 0 ? 0 : index >= DPC_NC_MAX ? DPC_NC_MAX - 1 : index;
  int            i = index < 0 ? 0 : index >= DPC_NS_MAX ? DPC_NS_MAX - 1 : index;

  if (!strcmp(name, "ns")) return ns_cfg;
  if (!strcmp(name, "nc")) return nc_cfg;
  if (!strcmp(name, "power")) return s->power;
  if (!strcmp(name, "avg_short")) return (int64_t)(s->avg_acc[0] >> AVG_F);
  if (!strcmp(name, "avg_long")) return (int64_t)(s->avg_acc[1] >> AVG_F);
  if (!strcmp(name, "avg_short_acc")) return (int64_t)s->avg_acc[0];
  if (!strcmp(name, "avg_long_acc")) return (int64_t)s->avg_acc[1];
  if (!strcmp(name, "energy")) return (int64_t)s->energy;
  if (!strcmp(name, "pl1_demand")) return s->pl_demand[0];
  if (!strcmp(name, "pl2_demand")) return s->pl_demand[1];
  if (!strcmp(name, "icc_demand")) return s->icc_demand;
  if (!strcmp(name, "cap_demand")) return s->cap_demand;
  if (!strcmp(name, "dmax")) return s->dmax;
  if (!strcmp(name, "updates")) return s->updates;
  if (!strcmp(name, "pl1_integ")) return s->integ[0];
  if (!strcmp(name, "pl2_integ")) return s->integ[1];
  if (!strcmp(name, "cap_level")) return s->cap_level[c];
  if (!strcmp(name, "cluster_sev")) return s->cluster_sev[c];
  if (!strcmp(name, "blocked")) return (int64_t)s->blocked[c];
  if (!strcmp(name, "level")) return s->level[c];
  if (!strcmp(name, "target")) return target_of(s, c);
  if (!strcmp(name, "sev")) return present_sev(s, i);
  if (!strcmp(name, "sns_stale")) return sensor_stale(s, i);
  if (!strcmp(name, "min_code")) return s->min_code[i];
  if (!strcmp(name, "events")) return s->events[i];
  if (!strcmp(name, "tlm_stale")) return tlm_stale(s);
  if (!strcmp(name, "tlm_last")) return s->volt_r | (s->curr_r << 16);
  if (!strcmp(name, "interval")) return s->interval_r;
  if (!strcmp(name, "peak_curr")) return s->peak_curr;
  if (!strcmp(name, "overruns")) return s->overruns;
  if (!strcmp(name, "hold_full")) return s->hold_full;
  if (!strcmp(name, "busy")) return s->busy;
  if (!strcmp(name, "since")) return s->since;
  if (!strcmp(name, "alert_sync")) return s->alert_stage[1];
  if (!strcmp(name, "counter")) return s->counter;
  if (!strcmp(name, "state")) return s->state;
  if (!strcmp(name, "cause")) return s->cause;
  if (!strcmp(name, "irq")) return s->irq;
  if (!strcmp(name, "issue_en")) return s->issue_en;
  if (!strcmp(name, "launches")) return (int64_t)s->launches;

  fprintf(stderr, "dpc_ref_get: unknown name %s\n", name);
  return -1;
}

int64_t dpc_ref_peek(int32_t item, int32_t index)
{
  const state_t *s = &cur;
  int            c = index < 0 ? 0 : index >= DPC_NC_MAX ? DPC_NC_MAX - 1 : index;
  int            i = index < 0 ? 0 : index >= DPC_NS_MAX ? DPC_NS_MAX - 1 : index;
  int            k = index & 3;
  int            unused;

  switch (item) {
  case DPC_PEEK_REG:
    return addr_mapped((uint32_t)index & 0xFFC, &unused) ? read_value(s, (uint32_t)index & 0xFFC) : 0;
  case DPC_PEEK_RESET_DONE:     return s->rst_sync[1];
  case DPC_PEEK_STATE:          return s->state;
  case DPC_PEEK_CAUSE:          return s->cause;
  case DPC_PEEK_ALERT_SYNC:     return s->alert_stage[1];
  case DPC_PEEK_TARGET:         return target_of(s, c);
  case DPC_PEEK_DROOP_LEVEL:    return droop_level(s, c);
  case DPC_PEEK_CAP_LEVEL:      return s->cap_level[c];
  case DPC_PEEK_LEVEL:          return s->level[c];
  case DPC_PEEK_HOLD_CNT:       return s->hold_cnt[c];
  case DPC_PEEK_CLUSTER_SEV:    return s->cluster_sev[c];
  case DPC_PEEK_SEV:            return present_sev(s, i);
  case DPC_PEEK_SNS_STALE:      return sensor_stale(s, i);
  case DPC_PEEK_SNS_VALID:      return s->sns_valid_r[i];
  case DPC_PEEK_SAMPLE_SEV:     return sample_sev(s, i);
  case DPC_PEEK_TLM_STALE:      return tlm_stale(s);
  case DPC_PEEK_SINCE:          return s->since;
  case DPC_PEEK_HOLD_FULL:      return s->hold_full;
  case DPC_PEEK_LAUNCHES:       return (int64_t)s->launches;
  case DPC_PEEK_OVERRUNS:       return s->overruns;
  case DPC_PEEK_COMMITTED:      return s->committed;
  case DPC_PEEK_COMMIT_KIND:    return s->commit_kind;
  case DPC_PEEK_OP_STALE:       return s->op.stale;
  case DPC_PEEK_OP_CLASS_MAP:   return s->op.class_map;
  case DPC_PEEK_OP_CEIL:        return s->op.ceil[k];
  case DPC_PEEK_OP_SAFE_DEMAND: return s->op.safe_demand;
  case DPC_PEEK_OP_CTRL:        return s->op.ctrl;
  case DPC_PEEK_CAP_DEMAND:     return s->cap_demand;
  case DPC_PEEK_PL1_DEMAND:     return s->pl_demand[0];
  case DPC_PEEK_PL2_DEMAND:     return s->pl_demand[1];
  case DPC_PEEK_ICC_DEMAND:     return s->icc_demand;
  case DPC_PEEK_DMAX:           return s->dmax;
  case DPC_PEEK_PL1_INTEG:      return s->integ[0];
  case DPC_PEEK_PL2_INTEG:      return s->integ[1];
  case DPC_PEEK_ENERGY:         return (int64_t)s->energy;
  case DPC_PEEK_ENERGY_SNAP:    return s->energy_snap;
  default:
    fprintf(stderr, "dpc_ref_peek: unknown item %d\n", item);
    return -1;
  }
}
