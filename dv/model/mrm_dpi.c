// =============================================================================
// mrm_dpi.c : DPI wrappers of the reference model and plant
// =============================================================================

// The simulators are given this one file, so the model sources are built here
#include "mrm_ref.c"
#include "mrm_plant.c"
#include "mrm_design.c"
#include "mrm_twin.c"

#include <stdio.h>

// Verilator builds this file as C++
#ifdef __cplusplus
extern "C" {
#endif

// -----------------------------------------------------------------------------
// Instances
// -----------------------------------------------------------------------------
static plant_t    dpi_plant;
static int        dpi_plant_ready;
static ref_comp_t dpi_comp;
static int        dpi_comp_ready;
static ref_est_t  dpi_est;
static ref_bal_t  dpi_bal;
static ref_twin_t dpi_twin;

static plant_t *plant(void)
{
  if (!dpi_plant_ready) {
    plant_init(&dpi_plant, 1);
    dpi_plant_ready = 1;
  }
  return &dpi_plant;
}

static ref_comp_t *comp(void)
{
  if (!dpi_comp_ready) {
    ref_comp_reset(&dpi_comp);
    dpi_comp_ready = 1;
  }
  return &dpi_comp;
}

// =============================================================================
// Plant
// =============================================================================
void mrm_plant_init(int seed)
{
  plant_init(&dpi_plant, seed);
  dpi_plant_ready = 1;
}

void mrm_plant_set(const char *name, double value)
{
  if (!plant_set(plant(), name, value)) {
    fprintf(stderr, "mrm_plant_set: unknown parameter '%s'\n", name);
  }
}

double mrm_plant_get(const char *name)
{
  int    found;
  double v = plant_get(plant(), name, &found);
  if (!found) fprintf(stderr, "mrm_plant_get: unknown value '%s'\n", name);
  return v;
}

void mrm_plant_step(int pwm, int en)
{
  plant_step(plant(), pwm, en);
}

int mrm_plant_ready(void)
{
  return plant_ready(plant());
}

int mrm_plant_fault(void)
{
  return plant_fault(plant());
}

int mrm_plant_verr_valid(void)
{
  return plant()->verr_valid;
}

int mrm_plant_verr_data(void)
{
  return plant()->verr_data;
}

int mrm_plant_vin_valid(void)
{
  return plant()->vin_valid;
}

int mrm_plant_vin_data(void)
{
  return plant()->vin_data;
}

int mrm_plant_imon_valid(void)
{
  return plant()->imon_valid;
}

int mrm_plant_imon_data(int phase)
{
  return plant()->imon_data[phase & 7];
}

// =============================================================================
// Sense, divider and DPWM arithmetic
// =============================================================================
int mrm_ref_ical(int code, int gain, int offset)
{
  return (int)ref_ical(code, gain, offset);
}

int mrm_ref_avg_acc(int acc, int ical, int shift)
{
  return (int)ref_avg_acc(acc, ical, shift);
}

int mrm_ref_raw_acc(int racc, int code, int shift)
{
  return (int)ref_raw_acc(racc, code, shift);
}

int mrm_ref_err_acc(int facc, int verr, int shift)
{
  return (int)ref_err_acc(facc, verr, shift);
}

int mrm_ref_vin_acc(int vacc, int vin, int shift, int first)
{
  return (int)ref_vin_acc(vacc, vin, shift, first);
}

int mrm_ref_droop(int itot, int rll, int ll_en)
{
  return (int)ref_droop(itot, rll, ll_en);
}

void mrm_ref_div(int64_t a, int64_t d, int q_w, int64_t *q, int64_t *r, int64_t *q_rnd,
                 int *div_zero, int *overflow)
{
  ref_div_t res = ref_div(a, d, q_w);
  *q        = res.q;
  *r        = res.rem;
  *q_rnd    = res.q_rnd;
  *div_zero = res.div_zero;
  *overflow = res.overflow;
}

int mrm_ref_ff(int vref, int vinf)
{
  return (int)ref_ff(vref, vinf);
}

int mrm_ref_share(int itot, int n8)
{
  return (int)ref_share(itot, n8);
}

int mrm_ref_rcp(int vref)
{
  return (int)ref_rcp(vref);
}

int mrm_ref_slot_offset(int j, int period, int n)
{
  return (int)ref_slot_offset(j, period, n);
}

int mrm_ref_oncount(int dp, int period, int acc_in, int min_on, int min_off, int skip_mode,
                    int *acc_out, int *skipped)
{
  int64_t acc;
  int     on = (int)ref_oncount(dp, period, acc_in, min_on, min_off, skip_mode, &acc, skipped);
  *acc_out = (int)acc;
  return on;
}

int mrm_ref_pulse(int dp, int period, int first, int step, int acc_in, int carry_in,
                  int min_on, int min_off, int oc_hold, int open_skip, int output_rule,
                  int *acc_out, int *carry_out, int *skipped, int *row)
{
  ref_pulse_t r = ref_pulse(dp, period, first != 0, step, acc_in, carry_in & 0xFF, min_on, min_off,
                            oc_hold != 0, open_skip != 0, output_rule != 0);
  *acc_out   = (int)r.acc;
  *carry_out = (int)r.carry;
  *skipped   = r.skipped;
  *row       = r.row;
  return (int)r.on;
}

void mrm_ref_ramp_steps(int itot, int n, int *r_out, int *r_in)
{
  ref_ramp_t r = ref_ramp_steps(itot, n);
  *r_out = (int)r.r_out;
  *r_in  = (int)r.r_in;
}

int mrm_ref_ramp_on(int n_out, int r_out, int n_in, int r_in, int m)
{
  return (int)ref_ramp_on(n_out, r_out, n_in, r_in, m);
}

int mrm_ref_output_rule(int skip_mode, int loop_state, int ss_skip, int ramp_in, int member_mask,
                        int dcm_mask)
{
  return ref_output_rule(skip_mode != 0, loop_state, ss_skip != 0, ramp_in != 0,
                         (unsigned)member_mask, (unsigned)dcm_mask);
}

// =============================================================================
// Compensator
// =============================================================================
void mrm_ref_comp_reset(void)
{
  ref_comp_reset(&dpi_comp);
  dpi_comp_ready = 1;
}

void mrm_ref_comp_cfg(int duty_min, int duty_max, int ss_step, int ss_timeout, int vref,
                      int skip_en, int period, int min_on, int fp_entry, int fp_exit,
                      int fp_slope, int slope_en, int fp_max_on, int fp_holdoff)
{
  ref_comp_cfg_t cfg;
  cfg.duty_min   = duty_min & 0xFFFF;
  cfg.duty_max   = duty_max & 0xFFFF;
  cfg.ss_step    = ss_step & 0xFFFF;
  cfg.ss_timeout = ss_timeout & 0xFFFF;
  cfg.vref       = vref & 0xFFFF;
  cfg.skip_en    = skip_en != 0;
  cfg.period     = period & 0x3FF;
  cfg.min_on     = min_on & 0xFF;
  cfg.fp_entry   = fp_entry & 0xFFFF;
  cfg.fp_exit    = ref_sext(fp_exit, 16);
  cfg.fp_slope   = fp_slope & 0xFFFF;
  cfg.slope_en   = slope_en != 0;
  cfg.fp_max_on  = fp_max_on & 0xFFFF;
  cfg.fp_holdoff = fp_holdoff & 0xFFFF;
  cfg.settle_band  = comp()->cfg.settle_band;
  cfg.settle_count = comp()->cfg.settle_count;
  cfg.skip_margin  = comp()->cfg.skip_margin;
  ref_comp_cfg(comp(), &cfg);
}

void mrm_ref_comp_settle(int settle_band, int settle_count)
{
  comp()->cfg.settle_band  = settle_band & 0xFFF;
  comp()->cfg.settle_count = settle_count & 0xFF;
}

void mrm_ref_comp_skip_margin(int skip_margin)
{
  comp()->cfg.skip_margin = skip_margin & 0xFFF;
}

void mrm_ref_comp_share(int64_t cycle, int share, int period, int skip_k)
{
  ref_comp_share(comp(), cycle, share & 0xFFFFFF, period, skip_k);
}

int mrm_ref_comp_sample(int64_t cycle, int err_raw, int err_filt, int phases_ready, int trunc)
{
  return ref_comp_sample(comp(), cycle, err_raw, err_filt, phases_ready != 0, trunc != 0);
}

void mrm_ref_comp_duty(int64_t cycle)
{
  ref_comp_duty(comp(), cycle);
}

void mrm_ref_comp_rail(int64_t cycle, int rail_run)
{
  ref_comp_rail(comp(), cycle, rail_run != 0);
}

void mrm_ref_comp_ff(int64_t cycle, int ff_valid, int ff, int ff_stale)
{
  ref_comp_ff(comp(), cycle, ff_valid != 0, ff, ff_stale != 0);
}

void mrm_ref_comp_rv(int64_t cycle, int rv_valid, int rv, int rv_ok)
{
  ref_comp_rv(comp(), cycle, rv_valid != 0, rv, rv_ok != 0);
}

void mrm_ref_comp_itot(int64_t cycle, int itot, int rll, int ll_en, int ll_k)
{
  ref_comp_itot(comp(), cycle, itot, (rll & 0xFFFF) | ((int64_t)(ll_k & 0xF) << 16), ll_en != 0);
}

void mrm_ref_comp_bank(int64_t cycle, int bank)
{
  ref_comp_bank(comp(), cycle, bank);
}

void mrm_ref_comp_commit(int64_t cycle, int bank, int ki, int b0, int b1, int b2, int a1,
                         int a2, int g)
{
  ref_coef_t coef;
  coef.ki = ref_sext(ki, 24);
  coef.b0 = ref_sext(b0, 24);
  coef.b1 = ref_sext(b1, 24);
  coef.b2 = ref_sext(b2, 24);
  coef.a1 = ref_sext(a1, 24);
  coef.a2 = ref_sext(a2, 24);
  coef.g  = ref_sext(g, 24);
  ref_comp_commit(comp(), cycle, bank, &coef);
}

int64_t mrm_ref_comp_get(const char *name)
{
  int     found;
  int64_t v = ref_comp_get(comp(), name, &found);
  if (!found) fprintf(stderr, "mrm_ref_comp_get: unknown value '%s'\n", name);
  return v;
}

// =============================================================================
// Load estimate and current balance
// =============================================================================
void mrm_ref_est_reset(void)
{
  ref_est_reset(&dpi_est);
}

int mrm_ref_est_update(int itot, int k)
{
  return (int)ref_est_update(&dpi_est, itot, k);
}

void mrm_ref_bal_reset(void)
{
  ref_bal_reset(&dpi_bal);
}

void mrm_ref_bal_phase(int phase, int avg, int state, int held)
{
  ref_bal_phase(&dpi_bal, phase, avg, state, held != 0);
}

void mrm_ref_bal_update(int share, int kp, int ki, int lim, int fast)
{
  ref_bal_update(&dpi_bal, share, kp & 0xFFFF, ki & 0xFFFF, lim & 0x7FFF, fast != 0);
}

int mrm_ref_bal_trim(int phase)
{
  return (int)dpi_bal.trim[phase & 7];
}

int mrm_ref_bal_acc(int phase)
{
  return (int)dpi_bal.tacc[phase & 7];
}

// =============================================================================
// Compensator design and real-valued twin
// =============================================================================
void mrm_ref_design(int nphase, int period, double vin, int *ki, int *b0, int *b1, int *b2,
                    int *a1, int *a2, int *g)
{
  ref_coef_t coef;
  ref_design(nphase, period, vin, &coef);
  *ki = (int)coef.ki;
  *b0 = (int)coef.b0;
  *b1 = (int)coef.b1;
  *b2 = (int)coef.b2;
  *a1 = (int)coef.a1;
  *a2 = (int)coef.a2;
  *g  = (int)coef.g;
}

void mrm_twin_reset(void)
{
  ref_twin_reset(&dpi_twin);
}

void mrm_twin_load(int ki, int b0, int b1, int b2, int a1, int a2)
{
  ref_coef_t coef;
  coef.ki = ref_sext(ki, 24);
  coef.b0 = ref_sext(b0, 24);
  coef.b1 = ref_sext(b1, 24);
  coef.b2 = ref_sext(b2, 24);
  coef.a1 = ref_sext(a1, 24);
  coef.a2 = ref_sext(a2, 24);
  coef.g  = 0;
  ref_twin_load(&dpi_twin, &coef);
}

void mrm_twin_state(int64_t integ, int64_t p1, int64_t p2, int64_t e1, int64_t e2)
{
  ref_twin_state(&dpi_twin, integ, p1, p2, e1, e2);
}

double mrm_twin_update(double e)
{
  return ref_twin_update(&dpi_twin, e);
}

double mrm_twin_duty(double u, int ff)
{
  return ref_twin_duty(u, ff & 0xFFFFFF);
}

#ifdef __cplusplus
}
#endif
