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

static int64_t min_i64(int64_t a, int64_t b)
{
  return a < b ? a : b;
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

// One total-current update of the droop filter. rll_reg is the RLL register,
// LL_K in [19:16] and the load line in [15:0].
int64_t ref_droop_filter(int64_t *xf, int64_t itot, int64_t rll_reg, int ll_en)
{
  int     k = (int)((rll_reg >> 16) & 0xF);
  int64_t x = ll_en ? itot : 0;
  int64_t ifl, d;

  *xf = *xf + ref_asr(shl(x, 11) - *xf, k);
  ifl = ref_rnd(*xf, 11);
  d   = ref_rnd((rll_reg & 0xFFFF) * (ifl > 0 ? ifl : 0), 9);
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

int64_t ref_rcp(int64_t vref)
{
  ref_div_t r = ref_div(REF_RCP_DIVIDEND, vref & 0xFFFF, 24);
  return (r.div_zero || r.overflow) ? -1 : r.q_rnd;
}

// =============================================================================
// DPWM
// =============================================================================

int64_t ref_slot_offset(int64_t j, int64_t period, int64_t n)
{
  return (2 * j * period + n) / (2 * n);
}

// A period start decided by the first row that applies. The rows are the same
// with diode emulation on or off, and the dither accumulator advances in
// every row. step is the ramp step A of the phase, and first halves the
// product at the first start of a joining phase.
ref_pulse_t ref_pulse(int64_t dp, int64_t period, int first, int64_t step, int64_t acc_in,
                      int64_t carry_in, int64_t min_on, int64_t min_off, int oc_hold,
                      int open_skip, int output_rule)
{
  ref_pulse_t r;
  int64_t     prod = ((clamp64(dp, 0, 65535) * period) >> (first ? 1 : 0)) + step;
  int64_t     sum, on;

  if (prod < 0) prod = 0;
  sum = (acc_in & 0xFFFF) + (prod & 0xFFFF);
  on  = (prod >> 16) + (sum >> 16);

  r.acc     = sum & 0xFFFF;
  r.carry   = carry_in;
  r.on      = 0;
  r.skipped = 1;
  if (oc_hold) {
    r.row = REF_ROW_OC_HOLD;
  } else if (open_skip) {
    r.row = REF_ROW_OPEN_SKIP;
  } else if (output_rule) {
    r.row   = REF_ROW_OUTPUT;
    r.carry = 0;
  } else if (on >= min_on) {
    r.row     = REF_ROW_FULL;
    r.on      = on;
    r.skipped = 0;
  } else if (carry_in + on >= min_on) {
    r.row     = REF_ROW_CARRIED;
    r.on      = min_on;
    r.carry   = carry_in + on - min_on;
    r.skipped = 0;
  } else {
    r.row   = REF_ROW_COLLECT;
    r.carry = carry_in + on;
  }
  if (!r.skipped && r.on > period - min_off) r.on = period - min_off;
  return r;
}

// The on-count of a period start with an empty carry, no ramp and nothing forced
int64_t ref_oncount(int64_t dp, int64_t period, int64_t acc_in, int64_t min_on,
                    int64_t min_off, int skip_mode, int64_t *acc_out, int *skipped)
{
  ref_pulse_t r = ref_pulse(dp, period, 0, 0, acc_in, 0, min_on, min_off, 0, 0, 0);

  (void)skip_mode;
  *acc_out = r.acc;
  *skipped = r.skipped;
  return r.on;
}

// =============================================================================
// Ramp steps
// =============================================================================

static const int64_t ramp_rcp[9] = {0, 65536, 32768, 21845, 16384, 13107, 10923, 9362, 8192};

#define RAMP_STEP_MAX (((int64_t)1 << 22) - 1)

// Share per phase of a total-current update and the two steps, in on-counts
// with 16 fraction bits
ref_ramp_t ref_ramp_steps(int64_t itot, int n)
{
  ref_ramp_t r;

  r.q     = (n <= 0 || n > 8) ? 0 : ((itot > 0 ? itot : 0) * ramp_rcp[n] + 32768) >> 16;
  r.r_out = min_i64(384 * r.q, RAMP_STEP_MAX);
  r.r_in  = min_i64((3511 * r.q + 4) >> 3, RAMP_STEP_MAX);
  return r;
}

// Step of an ON phase, which takes the opposite of the ramping phases' steps
int64_t ref_ramp_on(int n_out, int64_t r_out, int n_in, int64_t r_in, int m)
{
  if (m <= 0 || m > 8) return 0;
  return ref_rnd(((int64_t)n_out * r_out - (int64_t)n_in * r_in) * ramp_rcp[m], 16);
}

// Output rule of a phase at its period start. dcm_mask holds the held flags of
// the other phases and, for this phase, the flag taken at this start.
int ref_output_rule(int skip_mode, int loop_state, int ss_skip, int ramp_in,
                    unsigned member_mask, unsigned dcm_mask)
{
  int closed = loop_state == REF_LOOP_SS_CLOSED || loop_state == REF_LOOP_CLOSED;

  return skip_mode && closed && ss_skip && !ramp_in && (member_mask & ~dcm_mask & 0xFFu) == 0;
}

// =============================================================================
// Compensator
// =============================================================================

#define Q22_ONE  ((int64_t)1 << 22)
#define U_MAX    (((int64_t)1 << 23) - 1)
#define RAMP_ONE 65536

void ref_comp_reset(ref_comp_t *c)
{
  memset(c, 0, sizeof(*c));
  c->cfg.duty_max   = 0x4000;
  c->cfg.ss_step    = 64;
  c->cfg.ss_timeout = 64;
  c->cfg.vref       = 9600;
  c->cfg.period     = 360;
  c->cfg.min_on     = 11;
  c->cfg.fp_entry   = 0xFFFF;
  c->cfg.fp_slope   = 0xFFFF;
  c->cfg.fp_max_on  = 2;
  c->cfg.fp_holdoff = 64;
  c->cfg.settle_band  = REF_SETTLE_BAND;
  c->cfg.settle_count = REF_SETTLE_COUNT;
  c->cfg.skip_margin  = REF_SKIP_MARGIN;
  c->cfg.skip_k       = REF_SKIP_K;
  c->pulse_term_due   = -1;
  c->ff_stale       = 1;
  c->rv_due         = -1;
  c->stop_cycle     = -1;
}

void ref_comp_cfg(ref_comp_t *c, const ref_comp_cfg_t *cfg)
{
  c->cfg = *cfg;
}

static int64_t min64(int64_t a, int64_t b)
{
  return a < b ? a : b;
}

static int64_t max64(int64_t a, int64_t b)
{
  return a > b ? a : b;
}

static int is_closed(int state)
{
  return state == REF_LOOP_SS_CLOSED || state == REF_LOOP_CLOSED;
}

static int64_t ss_step(const ref_comp_t *c)
{
  return c->cfg.ss_step ? c->cfg.ss_step : 1;
}

// State seen by requests, which an update changes with its duty
static int shown_state(const ref_comp_t *c, int64_t cycle)
{
  if (c->in_flight && cycle - c->last_accept <= REF_DUTY_LATENCY) return c->state_shown;
  return c->state;
}

// Window of the output-rule flag
static void window_clear(ref_comp_t *c)
{
  memset(c->window, 0, sizeof(c->window));
  c->window_sum = 0;
}

// Flag of a closed update from the window mean against the margin, with the
// window shifted by e[n]
static int output_flag(ref_comp_t *c, int64_t e)
{
  int64_t margin = c->cfg.skip_margin + c->pulse_term;
  int     k;

  c->window_sum = c->window_sum + e - c->window[REF_FLAG_WINDOW - 1];
  for (k = REF_FLAG_WINDOW - 1; k > 0; k--) c->window[k] = c->window[k - 1];
  c->window[0]  = e;
  c->out_margin = margin;
  c->out_flag   = c->window_sum + shl(margin, 4) <= 0 && e <= 0;
  return c->out_flag;
}

static void loop_clear(ref_comp_t *c)
{
  c->integ    = 0;
  c->e1       = 0;
  c->e2       = 0;
  c->p1       = 0;
  c->p2       = 0;
  c->ramp     = 0;
  c->tgt      = 0;
  c->high     = 0;
  c->low      = 0;
  c->fp_state = REF_FP_IDLE;
  c->fp_count = 0;
  c->settle   = 0;
  c->raw_prev = 0;
  window_clear(c);
}

// Re-initialization from update n, the integrator kept within its freeze rules
static void reinit(ref_comp_t *c, int64_t e, int64_t u, int trunc)
{
  int64_t pdc = ref_sat(ref_term(c->bank[c->active].g, e, 4), 32);
  int64_t ir  = ref_sat(shl(u, 12) - shl(pdc, 4), 36);
  int64_t iv  = ir;

  if (c->high || trunc) iv = min64(iv, c->integ);
  if (c->low) iv = max64(iv, c->integ);
  if (c->fp_state == REF_FP_ACTIVE) iv = c->integ;

  c->integ = iv;
  c->p1    = ref_sat(ref_asr(shl(u, 12) - iv, 4), 32);
  c->p2    = c->p1;
  c->e1    = e;
  c->e2    = e;
  c->out_reinit = 1;
}

// Shift of the DC part of P into the bank active after the boundary. The
// histories are kept, and nothing moves when the shift is zero, leaves its
// format or goes against a freeze rule of the integrator.
static void bank_shift(ref_comp_t *c, int64_t e, int64_t g_old, int trunc)
{
  int64_t gd = c->bank[c->active].g - g_old;
  int64_t d  = ref_term(gd, e, 4);
  int64_t p0 = c->p1 + d;
  int64_t p1 = c->p2 + d;
  int64_t is = c->integ - shl(d, 4);

  if (d == 0) return;
  if (p0 != ref_sat(p0, 32) || p1 != ref_sat(p1, 32) || is != ref_sat(is, 36)) return;
  if (c->fp_state == REF_FP_ACTIVE) return;
  if (d < 0 && (c->high || trunc)) return;
  if (d > 0 && c->low) return;
  c->p1    = p0;
  c->p2    = p1;
  c->integ = is;
  c->out_shift = 1;
}

// Commits and a bank change. In a closed update they shift the DC part of P
// (shift_allowed), and the last closed-ramp update re-initializes on its own.
static void apply_requests(ref_comp_t *c, int shift_allowed, int64_t e, int trunc)
{
  int     moved = 0;
  int64_t g_old = c->bank[c->active].g;

  if (c->commit_pending) c->bank[c->commit_bank] = c->commit_coef;
  if (c->bank_pending) {
    c->active = c->bank_next;
    moved     = 1;
  }
  if (c->commit_pending && c->commit_bank == c->active) moved = 1;
  c->commit_pending = 0;
  c->bank_pending   = 0;

  if (moved && shift_allowed) bank_shift(c, e, g_old, trunc);
}

// The slope trigger is armed by the settle count of the previous updates, and
// this update then counts itself in or out of the band
static void fast_path(ref_comp_t *c, int64_t e, int64_t err_raw)
{
  const ref_comp_cfg_t *k = &c->cfg;
  int64_t slope = shl(c->raw_prev - err_raw, 6);
  int     armed = c->settle >= k->settle_count;

  c->out_slope = slope;
  c->out_armed = armed;
  switch (c->fp_state) {
    case REF_FP_IDLE:
      if (e > k->fp_entry || (k->slope_en && armed && slope > k->fp_slope)) {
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

  if (e >= -k->settle_band && e <= k->settle_band) {
    c->settle = min64(c->settle + 1, REF_SETTLE_MAX);
  } else {
    c->settle = 0;
  }
  c->raw_prev = err_raw;
}

// Control law, duty and clamp flags of one closed update
static void law(ref_comp_t *c, int64_t e, int trunc)
{
  const ref_coef_t *k = &c->bank[c->active];
  int64_t p, inc, u, onepu, draw, duty;
  int     freeze;

  p = ref_sat(ref_term(k->b0, e, 4) + ref_term(k->b1, c->e1, 4) + ref_term(k->b2, c->e2, 4) -
                  ref_term(k->a1, c->p1, 22) - ref_term(k->a2, c->p2, 22),
              32);
  inc    = k->ki * e;
  freeze = c->fp_state == REF_FP_ACTIVE || (c->high && inc > 0) || (c->low && inc < 0) ||
           (trunc && inc > 0);
  if (!freeze) c->integ = ref_sat(c->integ + inc, 36);
  u = ref_sat(ref_rnd(c->integ + shl(p, 4), 12), 24);

  onepu = Q22_ONE + u;
  draw  = onepu <= 0 ? 0 : min64((c->ff * onepu + ((int64_t)1 << 29)) >> 30, 65535);
  duty  = draw > c->cfg.duty_max ? c->cfg.duty_max : draw < c->cfg.duty_min ? c->cfg.duty_min : draw;
  c->high = draw > c->cfg.duty_max || u == U_MAX;
  c->low  = draw < c->cfg.duty_min || onepu <= 0;

  c->e2 = c->e1;
  c->e1 = e;
  c->p2 = c->p1;
  c->p1 = p;

  c->out_duty    = duty;
  c->out_u       = u;
  c->out_i       = c->integ;
  c->out_p       = p;
  c->out_u_after = u;
}

// Hand-over preset from the open ramp
static void handover(ref_comp_t *c, int64_t err_raw, int64_t um)
{
  int64_t uc = shl(c->ramp, 6) - Q22_ONE;
  int64_t up = err_raw < 0 ? max64(uc, um) : uc;

  c->integ = shl(up, 12);
  c->p1    = 0;
  c->p2    = 0;
  c->e1    = 0;
  c->e2    = 0;
  c->tgt   = ref_sat(-(shl(err_raw, 6) + c->droop), 18);
  c->tstep = max64((10 * c->cfg.vref * ss_step(c) + ((int64_t)1 << 15)) >> 16, 1);
  c->high  = 0;
  c->low   = 0;
  c->state = REF_LOOP_SS_CLOSED;
  c->out_handover = 1;
}

static void open_update(ref_comp_t *c, int64_t err_raw, int64_t um)
{
  int64_t duty;
  int     inside = err_raw > -512 && err_raw < 511;

  window_clear(c);
  c->ramp = min64(c->ramp + ss_step(c), RAMP_ONE);
  duty    = (c->ff * c->ramp + ((int64_t)1 << 23)) >> 24;
  c->out_duty = min64(duty, c->cfg.duty_max);
  c->ss_skip  = err_raw >= 0;
  if ((c->rv_ok && inside) || (c->ramp == RAMP_ONE && err_raw < 0)) handover(c, err_raw, um);
}

// Band of the closed ramp, at least 1024 LSB (8 mV)
static int64_t ramp_band(const ref_comp_t *c)
{
  return max64(16 * c->tstep, 1024);
}

// Target offset of a closed-ramp update
static int64_t ramp_target(const ref_comp_t *c, int64_t ed, int trunc)
{
  int64_t prev = c->tgt;
  int64_t lag;

  if (prev == 0) return 0;
  lag = prev > 0 ? ed - prev : prev - ed;
  if (trunc || lag > ramp_band(c)) return prev;
  return prev > 0 ? max64(prev - c->tstep, 0) : min64(prev + c->tstep, 0);
}

static void closed_ramp_update(ref_comp_t *c, int64_t ed, int64_t um, int trunc)
{
  int64_t e, u;

  c->tgt = ramp_target(c, ed, trunc);
  e      = ref_sat(ed - c->tgt, 18);
  c->out_e = e;
  law(c, e, trunc);
  c->ss_skip = output_flag(c, e);

  // The ramp ends on the flag of the output rule, so no band lies between them
  u = c->out_u;
  if (c->tgt != 0 || trunc || c->ss_skip || e > ramp_band(c)) {
    if (c->bank_pending || c->commit_pending) apply_requests(c, 1, e, trunc);
    return;
  }

  // last closed-ramp update
  if (!c->cfg.skip_en && um > u) {
    u        = um;
    c->integ = ref_sat(shl(u, 12) - shl(c->p1, 4), 36);
    c->out_release = 1;
  }
  c->out_u_after = u;
  c->state       = REF_LOOP_CLOSED;

  // Pending requests take their bank first, so that one re-initialization
  // uses the g of the bank that is active after the boundary.
  if (c->bank_pending || c->commit_pending) apply_requests(c, 0, e, trunc);
  reinit(c, e, u, trunc);
}

static void closed_update(ref_comp_t *c, int64_t e, int64_t err_raw, int trunc)
{
  fast_path(c, e, err_raw);
  law(c, e, trunc);
  c->ss_skip = output_flag(c, e) && c->cfg.skip_en;
  if (c->bank_pending || c->commit_pending) apply_requests(c, 1, e, trunc);
}

int ref_comp_sample(ref_comp_t *c, int64_t cycle, int64_t err_raw, int64_t err_filt,
                    int phases_ready, int trunc)
{
  int64_t ed, um;

  while (c->droop_count > 0 && c->droop_due[c->droop_head] <= cycle) {
    c->droop      = c->droop_next[c->droop_head];
    c->droop_head = (c->droop_head + 1) % REF_DROOP_QUEUE;
    c->droop_count--;
  }
  if (c->rv_due >= 0 && c->rv_due <= cycle) {
    c->rv     = c->rv_next;
    c->rv_due = -1;
  }
  if (c->pulse_term_due >= 0 && c->pulse_term_due <= cycle) {
    c->pulse_term     = c->pulse_term_next;
    c->pulse_term_due = -1;
  }

  if (c->have_accept && cycle - c->last_accept < 24) {
    if (c->drops < 65535) c->drops++;
    return 0;
  }
  c->have_accept = 1;
  c->last_accept = cycle;
  c->in_flight   = 1;
  c->stop_cycle  = -1;
  c->state_shown = c->state;
  c->updates++;

  // soft-start timeout, the sample of the last closed-ramp update counted
  c->out_timeout = 0;
  if (c->state != REF_LOOP_OFF && c->state != REF_LOOP_CLOSED) {
    c->ss_count = min64(c->ss_count + 1, REF_SS_COUNT_MAX);
    if (c->cfg.ss_timeout != 0 && c->ss_count == shl(c->cfg.ss_timeout, 8)) c->out_timeout = 1;
  }

  ed = ref_sat(-(err_filt + c->droop), 18);
  um = ref_sat(ref_rnd(shl(err_raw, 6) * c->rv, 16), 24);
  c->out_ed       = ed;
  c->out_e        = ed;
  c->out_droop    = c->droop;
  c->out_um       = um;
  c->out_state    = c->state;
  c->out_trunc    = trunc != 0;
  c->out_u        = 0;
  c->out_i        = 0;
  c->out_p        = 0;
  c->out_i_after  = 0;
  c->out_u_after  = 0;
  c->out_duty     = 0;
  c->out_reinit   = 0;
  c->out_shift    = 0;
  c->out_handover = 0;
  c->out_release  = 0;
  c->out_aborted  = 0;
  c->out_slope    = 0;
  c->out_armed    = 0;
  c->out_flag     = 0;
  c->out_margin   = 0;
  c->ss_skip      = 0;
  if (c->state == REF_LOOP_WAIT) window_clear(c);

  if (c->state == REF_LOOP_WAIT && phases_ready && c->ff_seen && !c->ff_stale && c->rv_ok) {
    c->state = REF_LOOP_SS_OPEN;
  }

  switch (c->state) {
    case REF_LOOP_SS_OPEN:
      open_update(c, err_raw, um);
      break;
    case REF_LOOP_SS_CLOSED:
      closed_ramp_update(c, ed, um, trunc != 0);
      break;
    case REF_LOOP_CLOSED:
      closed_update(c, ed, err_raw, trunc != 0);
      break;
    default:
      break;
  }

  c->out_i_after = c->integ;
  c->out_fast    = c->fp_state == REF_FP_ACTIVE && c->state == REF_LOOP_CLOSED;
  return 1;
}

// An update is interrupted when the loop is OFF in a cycle after its accept
// cycle and before its duty, that is when the rail stopped two or more cycles
// before the duty.
void ref_comp_duty(ref_comp_t *c, int64_t cycle)
{
  if (c->stop_cycle >= 0 && c->stop_cycle <= cycle - 2) {
    c->out_duty    = 0;
    c->out_u       = 0;
    c->out_i       = 0;
    c->out_u_after = 0;
    c->out_i_after = 0;
    c->out_aborted = 1;
  }
  c->stop_cycle = -1;
  c->in_flight  = 0;

  // An update whose duty falls in an OFF cycle shows its values in that cycle
  // only, because OFF sets the registers to zero at the end of it
  if (c->state == REF_LOOP_OFF) {
    c->duty_reg = 0;
    c->u_reg    = 0;
    c->i_reg    = 0;
  } else {
    c->duty_reg = c->out_duty;
    c->u_reg    = c->out_u;
    c->i_reg    = c->out_i;
  }
}

void ref_comp_rail(ref_comp_t *c, int64_t cycle, int rail_run)
{
  if (!rail_run && c->state != REF_LOOP_OFF) {
    // OFF clears what an update under way has written back. The update keeps
    // its duty and reports only when it gives them within a cycle of the stop.
    if (c->in_flight && cycle - c->last_accept <= REF_DUTY_LATENCY) c->stop_cycle = cycle;
    c->in_flight = 0;
    c->state     = REF_LOOP_OFF;
    c->ss_count  = 0;
    c->ss_skip   = 0;
    c->out_fast  = 0;
    c->pulse_term     = 0;
    c->pulse_term_due = -1;
    c->duty_reg       = 0;
    c->u_reg          = 0;
    c->i_reg          = 0;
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

// Call before the sample of the same cycle. RV valid counts at once and a new
// RV from the next cycle.
void ref_comp_rv(ref_comp_t *c, int64_t cycle, int rv_valid, int64_t rv, int rv_ok)
{
  if (c->rv_due >= 0 && c->rv_due <= cycle) {
    c->rv     = c->rv_next;
    c->rv_due = -1;
  }
  if (rv_valid) {
    c->rv_next = rv & 0xFFFFFF;
    c->rv_due  = cycle + 1;
  }
  c->rv_ok = rv_ok != 0;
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
  c->droop_next[slot] = ref_droop_filter(&c->droop_xf, itot, rll, ll_en);
  c->droop_count++;
}

// A request is judged by the state shown in its own cycle
void ref_comp_bank(ref_comp_t *c, int64_t cycle, int bank)
{
  c->bank_pending = 1;
  c->bank_next    = bank & 3;
  if (!is_closed(shown_state(c, cycle))) apply_requests(c, 0, 0, 0);
}

// Pulse term of the flag margin from a sharing-quotient strobe, held from the
// third cycle after it and zero in OFF
void ref_comp_share(ref_comp_t *c, int64_t cycle, int64_t share, int64_t period, int64_t skip_k)
{
  if (c->state == REF_LOOP_OFF) return;
  c->pulse_term_next = (min64(share, 65535) * (period & 0x3FF) * (skip_k & 0xFF)) >> 16;
  c->pulse_term_due  = cycle + 3;
}

void ref_comp_commit(ref_comp_t *c, int64_t cycle, int bank, const ref_coef_t *coef)
{
  if (c->commit_pending) return;
  c->commit_pending = 1;
  c->commit_bank    = bank & 3;
  c->commit_coef    = *coef;
  if (!is_closed(shown_state(c, cycle))) apply_requests(c, 0, 0, 0);
}

int64_t ref_comp_get(const ref_comp_t *c, const char *name, int *found)
{
  struct {
    const char *name;
    int64_t     value;
  } table[] = {
    {"duty", c->out_duty},
    {"e", c->out_e},
    {"ed", c->out_ed},
    {"droop", c->out_droop},
    {"um", c->out_um},
    {"u", c->out_u},
    {"i", ref_asr(c->out_i, 12)},
    {"i36", c->out_i},
    {"p", c->out_p},
    {"i_after", c->out_i_after},
    {"u_after", c->out_u_after},
    {"state", c->state},
    {"used_state", c->out_state},
    {"trunc", c->out_trunc},
    {"fast", c->out_fast},
    {"ss_skip", c->ss_skip},
    {"drops", c->drops},
    {"updates", c->updates},
    {"reinit", c->out_reinit},
    {"shift", c->out_shift},
    {"droop_xf", c->droop_xf},
    {"handover", c->out_handover},
    {"release", c->out_release},
    {"aborted", c->out_aborted},
    {"duty_reg", c->duty_reg},
    {"u_reg", c->u_reg},
    {"i_reg", ref_asr(c->i_reg, 12)},
    {"ss_timeout", c->out_timeout},
    {"ss_count", c->ss_count},
    {"pending", c->commit_pending},
    {"bank_pending", c->bank_pending},
    {"bank", c->active},
    {"ramp", c->ramp},
    {"tgt", c->tgt},
    {"tstep", c->tstep},
    {"high", c->high},
    {"low", c->low},
    {"fp_state", c->fp_state},
    {"settle", c->settle},
    {"skip_margin", c->cfg.skip_margin},
    {"flag", c->out_flag},
    {"margin", c->out_margin},
    {"pulse_term", c->pulse_term},
    {"window_sum", c->window_sum},
    {"slope", c->out_slope},
    {"armed", c->out_armed},
    {"rv", c->rv_due >= 0 ? c->rv_next : c->rv},
    {"rv_ok", c->rv_ok},
    {"state_i", c->integ},
    {"state_p1", c->p1},
    {"state_p2", c->p2},
    {"state_e1", c->e1},
    {"state_e2", c->e2},
    {"ki", c->bank[c->active].ki},
    {"b0", c->bank[c->active].b0},
    {"b1", c->bank[c->active].b1},
    {"b2", c->bank[c->active].b2},
    {"a1", c->bank[c->active].a1},
    {"a2", c->bank[c->active].a2},
    {"g", c->bank[c->active].g},
    {"droop_held", c->droop_count > 0
                       ? c->droop_next[(c->droop_head + c->droop_count - 1) % REF_DROOP_QUEUE]
                       : c->droop},
  };
  size_t n;

  for (n = 0; n < sizeof(table) / sizeof(table[0]); n++) {
    if (strcmp(name, table[n].name) == 0) {
      if (found) *found = 1;
      return table[n].value;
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

// held: truncated or skipped by the output rule since the previous update
void ref_bal_phase(ref_bal_t *bal, int phase, int64_t avg, int state, int held)
{
  bal->avg[phase & 7]   = avg;
  bal->state[phase & 7] = state;
  bal->held[phase & 7]  = held;
}

void ref_bal_update(ref_bal_t *bal, int64_t share, int64_t kp, int64_t ki, int64_t lim,
                    int fast)
{
  int64_t err[8], sum = 0, mean = 0, limit = lim * 256;
  int     integrate[8], on_count = 0, p;

  for (p = 0; p < 8; p++) {
    err[p]       = ref_sat(share - bal->avg[p], 21);
    integrate[p] = bal->state[p] == REF_PH_ON && !fast && !bal->held[p];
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
