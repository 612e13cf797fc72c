// =============================================================================
// mrm_ref.c : bit-exact reference model of the controller arithmetic
// =============================================================================

#include <string.h>

#include "mrm_ref.h"

// =============================================================================
// Operators
// =============================================================================

// Floor shift, written out because >> on a negative value is not portable C
int64_t ref_asr(int64_t x, int s)
{
  if (s <= 0) return x;
  if (x >= 0) return x >> s;
  return -((-(x + 1)) >> s) - 1;
}

int64_t ref_rnd(int64_t x, int s)
{
  if (s <= 0) return x;
  return ref_asr(x + ((int64_t)1 << (s - 1)), s);
}

int64_t ref_sat(int64_t x, int width)
{
  int64_t hi = ((int64_t)1 << (width - 1)) - 1;
  int64_t lo = -((int64_t)1 << (width - 1));
  return x > hi ? hi : x < lo ? lo : x;
}

int64_t ref_usat(int64_t x, int width)
{
  int64_t hi = ((int64_t)1 << width) - 1;
  return x > hi ? hi : x < 0 ? 0 : x;
}

int64_t ref_term(int64_t c, int64_t x, int s)
{
  return ref_rnd(c * x, s);
}

int64_t ref_sext(int64_t x, int width)
{
  int64_t mask = ((int64_t)1 << width) - 1;
  int64_t v    = x & mask;
  return (v >> (width - 1)) ? v - ((int64_t)1 << width) : v;
}

static int64_t clamp64(int64_t x, int64_t lo, int64_t hi)
{
  return x > hi ? hi : x < lo ? lo : x;
}

static int64_t shl(int64_t x, int s)
{
  return x * ((int64_t)1 << s);
}

// =============================================================================
// Sense front end
// =============================================================================

int64_t ref_ical(int64_t code, int64_t gain, int64_t offset)
{
  int64_t diff = (code & 0xFFF) - (offset & 0xFFF);
  return ref_sat(ref_rnd(diff * (gain & 0xFFFF), 12), 16);
}

int64_t ref_avg_acc(int64_t acc, int64_t ical, int shift)
{
  return acc + ref_asr(shl(ical, 8) - acc, shift);
}

int64_t ref_raw_acc(int64_t racc, int64_t code, int shift)
{
  return racc + ref_asr(shl(code & 0xFFF, 8) - racc, shift);
}

int64_t ref_err_acc(int64_t facc, int64_t verr, int shift)
{
  if (shift == 0) return shl(verr, 6);
  return facc + ref_asr(shl(verr, 6) - facc, shift);
}

int64_t ref_vin_acc(int64_t vacc, int64_t vin, int shift, int first)
{
  if (first) return shl(vin & 0xFFF, 12);
  return vacc + ref_asr(shl(vin & 0xFFF, 12) - vacc, shift);
}

int64_t ref_droop(int64_t itot, int64_t rll, int ll_en)
{
  int64_t d;
  if (!ll_en) return 0;
  d = ref_rnd((rll & 0xFFFF) * (itot > 0 ? itot : 0), 9);
  return d > 131071 ? 131071 : d;
}

// =============================================================================
// Divider and its clients
// =============================================================================

ref_div_t ref_div(int64_t a, int64_t d, int q_width)
{
  ref_div_t r;
  int64_t   qmax = ((int64_t)1 << q_width) - 1;

  memset(&r, 0, sizeof(r));
  if (d == 0) {
    r.div_zero = 1;
  } else {
    r.q     = a / d;
    r.rem   = a - r.q * d;
    r.q_rnd = r.q + (2 * r.rem >= d ? 1 : 0);
    r.overflow = r.q_rnd > qmax;
  }
  if (r.div_zero || r.overflow) {
    r.q     = qmax;
    r.q_rnd = qmax;
    r.rem   = 0;
  }
  return r;
}

int64_t ref_ff(int64_t vref, int64_t vinf)
{
  ref_div_t r = ref_div(shl(vref & 0xFFFF, 22), vinf & 0xFFFF, 24);
  return (r.div_zero || r.overflow) ? -1 : r.q_rnd;
}

int64_t ref_share(int64_t itot, int64_t n8)
{
  ref_div_t r;
  if (n8 == 0) return -1;
  r = ref_div(shl(itot > 0 ? itot : 0, 3), n8, 24);
  return (r.div_zero || r.overflow) ? -1 : r.q_rnd;
}

// =============================================================================
// DPWM
// =============================================================================

int64_t ref_slot_offset(int64_t j, int64_t period, int64_t n)
{
  return (2 * j * period + n) / (2 * n);
}

int64_t ref_oncount(int64_t dp, int64_t period, int64_t acc_in, int64_t min_on,
                    int64_t min_off, int skip_mode, int64_t *acc_out, int *skipped)
{
  int64_t prod = clamp64(dp, 0, 65535) * period;
  int64_t sum  = (acc_in & 0xFFFF) + (prod & 0xFFFF);
  int64_t on   = (prod >> 16) + (sum >> 16);

  *acc_out = sum & 0xFFFF;
  *skipped = 0;
  if (on < min_on) {
    if (skip_mode) {
      *skipped = 1;
      return 0;
    }
    on = min_on;
  }
  if (on > period - min_off) on = period - min_off;
  return on;
}

// =============================================================================
// Compensator
// =============================================================================

void ref_comp_reset(ref_comp_t *c)
{
  memset(c, 0, sizeof(*c));
  c->cfg.duty_max   = 0x4000;
  c->cfg.ss_step    = 64;
  c->cfg.fp_entry   = 0xFFFF;
  c->cfg.fp_slope   = 0xFFFF;
  c->cfg.fp_max_on  = 2;
  c->cfg.fp_holdoff = 64;
  c->ff_stale       = 1;
}

void ref_comp_cfg(ref_comp_t *c, const ref_comp_cfg_t *cfg)
{
  c->cfg = *cfg;
}

static void loop_clear(ref_comp_t *c)
{
  c->integ      = 0;
  c->e1         = 0;
  c->e2         = 0;
  c->p1         = 0;
  c->p2         = 0;
  c->clamp_high = 0;
  c->clamp_low  = 0;
  c->fp_state   = REF_FP_IDLE;
  c->fp_count   = 0;
}

// Commits and a bank change, with the re-initialization when asked for
static void apply_requests(ref_comp_t *c, int reinit_allowed, int64_t e, int64_t u)
{
  int reinit = 0;

  if (c->commit_pending) {
    c->bank[c->commit_bank] = c->commit_coef;
  }
  if (c->bank_pending) {
    c->active = c->bank_next;
    reinit    = 1;
  }
  if (c->commit_pending && c->commit_bank == c->active) reinit = 1;
  c->commit_pending = 0;
  c->bank_pending   = 0;

  if (reinit && reinit_allowed) {
    int64_t pdc = ref_sat(ref_term(c->bank[c->active].g, e, 12), 24);
    c->p1    = pdc;
    c->p2    = pdc;
    c->e1    = e;
    c->e2    = e;
    c->integ = ref_sat(u - pdc, 24);
    c->out_reinit = 1;
  }
}

static void fast_path(ref_comp_t *c, int64_t e)
{
  const ref_comp_cfg_t *k = &c->cfg;

  switch (c->fp_state) {
    case REF_FP_IDLE:
      if (e > k->fp_entry || (k->slope_en && e - c->e1 > k->fp_slope)) {
        c->fp_state = REF_FP_ACTIVE;
        c->fp_count = k->fp_max_on ? k->fp_max_on : 1;
      }
      break;
    case REF_FP_ACTIVE:
      c->fp_count--;
      if (e < k->fp_exit || c->fp_count == 0) {
        c->fp_count = k->fp_holdoff;
        c->fp_state = k->fp_holdoff ? REF_FP_HOLDOFF : REF_FP_IDLE;
      }
      break;
    default:
      c->fp_count--;
      if (c->fp_count == 0) c->fp_state = REF_FP_IDLE;
      break;
  }
}

static void closed_update(ref_comp_t *c, int64_t e)
{
  const ref_coef_t *k = &c->bank[c->active];
  int64_t p, inc, u, onepu, draw, duty;
  int     freeze;

  fast_path(c, e);

  p = ref_sat(ref_term(k->b0, e, 12) + ref_term(k->b1, c->e1, 12) + ref_term(k->b2, c->e2, 12)
              - ref_term(k->a1, c->p1, 22) - ref_term(k->a2, c->p2, 22), 24);
  inc    = ref_term(k->ki, e, 12);
  freeze = c->fp_state == REF_FP_ACTIVE || (c->clamp_high && inc > 0) ||
           (c->clamp_low && inc < 0);
  if (!freeze) c->integ = ref_sat(c->integ + inc, 24);
  u = ref_sat(c->integ + p, 24);

  onepu = ((int64_t)1 << 22) + u;
  draw  = onepu <= 0 ? 0 : (c->ff * onepu + ((int64_t)1 << 29)) >> 30;
  if (draw > 65535) draw = 65535;
  duty = draw > c->cfg.duty_max ? c->cfg.duty_max : draw < c->cfg.duty_min ? c->cfg.duty_min : draw;
  c->clamp_high = draw > c->cfg.duty_max;
  c->clamp_low  = draw < c->cfg.duty_min;

  c->e2 = c->e1;
  c->e1 = e;
  c->p2 = c->p1;
  c->p1 = p;

  c->out_duty    = duty;
  c->out_u       = u;
  c->out_i       = c->integ;
  c->out_p       = p;
  c->out_i_after = c->integ;

  if (c->bank_pending || c->commit_pending) {
    apply_requests(c, 1, e, u);
    c->out_i_after = c->integ;
  }
}

int ref_comp_sample(ref_comp_t *c, int64_t cycle, int64_t err_raw, int64_t err_filt,
                    int phases_ready)
{
  int64_t e;

  while (c->droop_count > 0 && c->droop_due[c->droop_head] <= cycle) {
    c->droop = c->droop_next[c->droop_head];
    c->droop_head = (c->droop_head + 1) % REF_DROOP_QUEUE;
    c->droop_count--;
  }

  if (c->have_accept && cycle - c->last_accept < 24) {
    if (c->drops < 65535) c->drops++;
    return 0;
  }
  c->have_accept = 1;
  c->last_accept = cycle;
  c->updates++;

  e = ref_sat(-(err_filt + c->droop), 18);
  c->out_e      = e;
  c->out_droop  = c->droop;
  c->out_state  = c->state;
  c->out_u      = 0;
  c->out_i      = 0;
  c->out_p      = 0;
  c->out_i_after = 0;
  c->out_duty   = 0;
  c->out_reinit = 0;
  c->ss_skip    = 0;

  if (c->state == REF_LOOP_WAIT && phases_ready && c->ff_seen && !c->ff_stale) {
    c->state = REF_LOOP_SS;
  }

  if (c->state == REF_LOOP_SS) {
    c->ramp += c->cfg.ss_step;
    if (c->ramp > 65536) c->ramp = 65536;
    c->out_duty = (c->ff * c->ramp + ((int64_t)1 << 23)) >> 24;
    if (c->out_duty > c->cfg.duty_max) c->out_duty = c->cfg.duty_max;
    c->ss_skip = err_raw >= 0;
    if (c->ramp == 65536) {
      c->ss_skip = 0;
      loop_clear(c);
      c->state = REF_LOOP_CLOSED;
    }
  } else if (c->state == REF_LOOP_CLOSED) {
    closed_update(c, e);
  }

  c->out_fast = c->fp_state == REF_FP_ACTIVE;
  return 1;
}

void ref_comp_rail(ref_comp_t *c, int64_t cycle, int rail_run)
{
  (void)cycle;
  if (!rail_run && c->state != REF_LOOP_OFF) {
    c->state   = REF_LOOP_OFF;
    c->ramp    = 0;
    c->ss_skip = 0;
    loop_clear(c);
    apply_requests(c, 0, 0, 0);
  } else if (rail_run && c->state == REF_LOOP_OFF) {
    c->state = REF_LOOP_WAIT;
  }
}

void ref_comp_ff(ref_comp_t *c, int64_t cycle, int ff_valid, int64_t ff, int ff_stale)
{
  (void)cycle;
  if (ff_stale && !c->ff_stale) c->ff_seen = 0;
  if (ff_valid) {
    c->ff      = ff & 0xFFFFFF;
    c->ff_seen = 1;
  }
  c->ff_stale = ff_stale;
}

void ref_comp_itot(ref_comp_t *c, int64_t cycle, int64_t itot, int64_t rll, int ll_en)
{
  int slot;
  if (c->droop_count == REF_DROOP_QUEUE) {
    c->droop_head = (c->droop_head + 1) % REF_DROOP_QUEUE;
    c->droop_count--;
  }
  slot = (c->droop_head + c->droop_count) % REF_DROOP_QUEUE;
  c->droop_due[slot]  = cycle + 4;
  c->droop_next[slot] = ref_droop(itot, rll, ll_en);
  c->droop_count++;
}

void ref_comp_bank(ref_comp_t *c, int64_t cycle, int bank)
{
  (void)cycle;
  c->bank_pending = 1;
  c->bank_next    = bank & 3;
  if (c->state != REF_LOOP_CLOSED) apply_requests(c, 0, 0, 0);
}

void ref_comp_commit(ref_comp_t *c, int64_t cycle, int bank, const ref_coef_t *coef)
{
  (void)cycle;
  c->commit_pending = 1;
  c->commit_bank    = bank & 3;
  c->commit_coef    = *coef;
  if (c->state != REF_LOOP_CLOSED) apply_requests(c, 0, 0, 0);
}

int64_t ref_comp_get(const ref_comp_t *c, const char *name, int *found)
{
  static const char *const names[] = {
    "duty", "e", "droop", "u", "i", "p", "state", "fast", "ss_skip", "drops", "updates",
    "i_after", "reinit", "used_state", "pending", "bank", "ramp", "fp_state", "droop_held"
  };
  int64_t values[19];
  size_t  n;

  values[0]  = c->out_duty;
  values[1]  = c->out_e;
  values[2]  = c->out_droop;
  values[3]  = c->out_u;
  values[4]  = c->out_i;
  values[5]  = c->out_p;
  values[6]  = c->state;
  values[7]  = c->out_fast;
  values[8]  = c->ss_skip;
  values[9]  = c->drops;
  values[10] = c->updates;
  values[11] = c->out_i_after;
  values[12] = c->out_reinit;
  values[13] = c->out_state;
  values[14] = c->commit_pending;
  values[15] = c->active;
  values[16] = c->ramp;
  values[17] = c->fp_state;
  values[18] = c->droop_count > 0
                   ? c->droop_next[(c->droop_head + c->droop_count - 1) % REF_DROOP_QUEUE]
                   : c->droop;

  for (n = 0; n < sizeof(names) / sizeof(names[0]); n++) {
    if (strcmp(name, names[n]) == 0) {
      if (found) *found = 1;
      return values[n];
    }
  }
  if (found) *found = 0;
  return 0;
}

// =============================================================================
// Load estimate
// =============================================================================

void ref_est_reset(ref_est_t *est)
{
  est->acc = 0;
}

int64_t ref_est_update(ref_est_t *est, int64_t itot, int k)
{
  if (itot > ref_asr(est->acc, 16)) {
    est->acc = shl(itot, 16);
  } else {
    est->acc = est->acc + ref_asr(shl(itot, 16) - est->acc, k);
  }
  return ref_asr(est->acc, 16);
}

// =============================================================================
// Current balance
// =============================================================================

static const int64_t bal_rcp[9] = {0, 65536, 32768, 21845, 16384, 13107, 10923, 9362, 8192};

void ref_bal_reset(ref_bal_t *bal)
{
  memset(bal, 0, sizeof(*bal));
}

void ref_bal_phase(ref_bal_t *bal, int phase, int64_t avg, int state, int truncated)
{
  bal->avg[phase & 7]       = avg;
  bal->state[phase & 7]     = state;
  bal->truncated[phase & 7] = truncated;
}

void ref_bal_update(ref_bal_t *bal, int64_t share, int64_t kp, int64_t ki, int64_t lim,
                    int fast)
{
  int64_t err[8], sum = 0, mean = 0, limit = lim * 256;
  int     integrate[8], on_count = 0, p;

  for (p = 0; p < 8; p++) {
    err[p]       = ref_sat(share - bal->avg[p], 21);
    integrate[p] = bal->state[p] == REF_PH_ON && !fast && !bal->truncated[p];
    if (integrate[p]) bal->tacc[p] = ref_sat(bal->tacc[p] + ref_asr(ki * err[p], 10), 24);
    if (bal->state[p] == REF_PH_ON) {
      sum += bal->tacc[p];
      on_count++;
    }
  }

  if (on_count > 0) mean = ref_asr(sum * bal_rcp[on_count] + 32768, 16);

  for (p = 0; p < 8; p++) {
    switch (bal->state[p]) {
      case REF_PH_ON:
        bal->tacc[p] = clamp64(bal->tacc[p] - mean, -limit, limit);
        bal->trim[p] = clamp64(ref_asr(bal->tacc[p], 8) +
                               (integrate[p] ? ref_asr(kp * err[p], 10) : 0), -lim, lim);
        break;
      case REF_PH_RAMP_IN:
      case REF_PH_RAMP_OUT:
        bal->trim[p] = clamp64(ref_asr(bal->tacc[p], 8), -lim, lim);
        break;
      default:
        bal->tacc[p] = 0;
        bal->trim[p] = 0;
        break;
    }
  }
}
