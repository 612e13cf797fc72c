// =============================================================================
// mrm_plant.c : switched eight-phase buck plant with ADC models
// =============================================================================

#include <math.h>
#include <stddef.h>
#include <stdio.h>
#include <string.h>

#include "mrm_plant.h"

#define PLANT_DIODE 0.7

// =============================================================================
// Noise
// =============================================================================

static uint64_t plant_rand(plant_t *p)
{
  uint64_t x = p->rng;
  x ^= x >> 12;
  x ^= x << 25;
  x ^= x >> 27;
  p->rng = x;
  return x * 0x2545F4914F6CDD1DULL;
}

static double plant_uniform(plant_t *p)
{
  return ((double)(plant_rand(p) >> 11) + 0.5) / 9007199254740992.0;
}

double plant_gauss(plant_t *p)
{
  double radius, angle;

  if (p->have_spare) {
    p->have_spare = 0;
    return p->spare;
  }
  radius = sqrt(-2.0 * log(plant_uniform(p)));
  angle  = 6.283185307179586 * plant_uniform(p);
  p->spare      = radius * sin(angle);
  p->have_spare = 1;
  return radius * cos(angle);
}

static int quantize(double x, int lo, int hi)
{
  double r = floor(x + 0.5);
  if (r < lo) return lo;
  if (r > hi) return hi;
  return (int)r;
}

// =============================================================================
// Set-up
// =============================================================================

void plant_init(plant_t *p, int seed)
{
  int k;

  memset(p, 0, sizeof(*p));
  p->fclk          = 360e6;
  p->vin           = 12.0;
  p->slew          = 1.0;
  p->vref          = 0.75;
  p->l             = 100e-9;
  p->cout          = 4e-3;
  p->esr           = 0.1e-3;
  p->ready_fall_us = 0.5;
  p->verr_noise    = 0.3;
  p->vin_noise     = 0.5;
  p->imon_noise    = 0.5;
  p->verr_period   = 36;
  p->vin_period    = 360;
  p->imon_period   = 8;
  p->imon_stagger  = 1;
  for (k = 0; k < PLANT_PHASES; k++) {
    p->dcr[k]     = 0.5e-3;
    p->wake_us[k] = 10.0;
  }
  p->rng = 0x9E3779B97F4A7C15ULL * ((uint64_t)(uint32_t)seed + 1);
  if (p->rng == 0) p->rng = 1;
}

typedef struct {
  const char *name;
  int         array;
  size_t      offset;
  int         is_int;
} plant_param_t;

#define PARAM(n, f, a, i) {n, a, offsetof(plant_t, f), i}

static const plant_param_t plant_params[] = {
  PARAM("fclk", fclk, 0, 0),
  PARAM("vin", vin, 0, 0),
  PARAM("iload", iload_target, 0, 0),
  PARAM("slew", slew, 0, 0),
  PARAM("vref", vref, 0, 0),
  PARAM("l", l, 0, 0),
  PARAM("cout", cout, 0, 0),
  PARAM("esr", esr, 0, 0),
  PARAM("rload", rload, 0, 0),
  PARAM("dcr", dcr, 1, 0),
  PARAM("gain_err", gain_err, 1, 0),
  PARAM("offset", offset, 1, 0),
  PARAM("wake_us", wake_us, 1, 0),
  PARAM("ready_fall_us", ready_fall_us, 0, 0),
  PARAM("stage_fault", stage_fault, 1, 1),
  PARAM("ready_stuck", ready_stuck, 1, 1),
  PARAM("ready_drop", ready_drop, 1, 1),
  PARAM("verr_noise", verr_noise, 0, 0),
  PARAM("vin_noise", vin_noise, 0, 0),
  PARAM("imon_noise", imon_noise, 0, 0),
  PARAM("verr_period", verr_period, 0, 1),
  PARAM("vin_period", vin_period, 0, 1),
  PARAM("imon_period", imon_period, 0, 1),
  PARAM("imon_stagger", imon_stagger, 0, 1)
};

// Name with an optional trailing phase digit, as in dcr3
static const plant_param_t *plant_find(const char *name, int *index)
{
  size_t len = strlen(name), n;
  int    digit = -1;

  if (len > 1 && name[len - 1] >= '0' && name[len - 1] <= '7') {
    digit = name[len - 1] - '0';
  }
  for (n = 0; n < sizeof(plant_params) / sizeof(plant_params[0]); n++) {
    const plant_param_t *q = &plant_params[n];
    if (q->array && digit >= 0 && strlen(q->name) == len - 1 &&
        strncmp(q->name, name, len - 1) == 0) {
      *index = digit;
      return q;
    }
    if (!q->array && strcmp(q->name, name) == 0) {
      *index = 0;
      return q;
    }
  }
  return NULL;
}

int plant_set(plant_t *p, const char *name, double value)
{
  int                  index;
  const plant_param_t *q = plant_find(name, &index);
  char                *base;

  // Presets the output capacitor, as for a pre-biased rail
  if (strcmp(name, "vc") == 0) {
    p->vc   = value;
    p->vout = value;
    return 1;
  }
  if (!q) return 0;
  base = (char *)p + q->offset;
  if (q->is_int) {
    int v = (int)floor(value + 0.5);
    if ((strstr(name, "period") != NULL) && v < 1) v = 1;
    ((int *)base)[index] = v;
  } else {
    ((double *)base)[index] = value;
  }
  return 1;
}

double plant_get(plant_t *p, const char *name, int *found)
{
  int k;

  *found = 1;
  if (strcmp(name, "vout") == 0) return p->vout;
  if (strcmp(name, "vc") == 0) return p->vc;
  if (strcmp(name, "iload") == 0) return p->iload;
  if (strcmp(name, "iload_r") == 0) return p->rload > 0.0 ? p->vc / p->rload : 0.0;
  if (strcmp(name, "vin") == 0) return p->vin;
  if (strcmp(name, "time_us") == 0) return (double)p->cycle / p->fclk * 1e6;
  for (k = 0; k < PLANT_PHASES; k++) {
    char il[8], ipk[8];
    snprintf(il, sizeof(il), "il%d", k);
    snprintf(ipk, sizeof(ipk), "ipk%d", k);
    if (strcmp(name, il) == 0) return p->il[k];
    if (strcmp(name, ipk) == 0) {
      double v = p->ipk[k];
      p->ipk[k] = p->il[k];
      return v;
    }
  }
  // any real parameter by name, as in dcr3
  {
    const plant_param_t *q = plant_find(name, &k);
    if (q && !q->is_int) return ((double *)((char *)p + q->offset))[k];
  }
  *found = 0;
  return 0.0;
}

// =============================================================================
// One clock cycle
// =============================================================================

static void stage_step(plant_t *p, int k, int en)
{
  if (en != p->en[k]) {
    p->stage_count[k] = 0;
    p->en[k]          = en;
  }
  p->stage_count[k]++;
  if (en && !p->ready[k] && p->stage_count[k] >= (int64_t)floor(p->wake_us[k] * 1e-6 * p->fclk + 0.5)) {
    p->ready[k] = 1;
  }
  if (!en && p->ready[k] && !p->ready_stuck[k] &&
      p->stage_count[k] >= (int64_t)floor(p->ready_fall_us * 1e-6 * p->fclk + 0.5)) {
    p->ready[k] = 0;
  }
}

void plant_step(plant_t *p, int pwm, int en)
{
  double dt = 1.0 / p->fclk, itotal = 0.0, step, iout;
  int    k;

  for (k = 0; k < PLANT_PHASES; k++) {
    int    drive = (pwm >> (2 * k)) & 3;
    int    on    = p->en[k] && p->ready[k] && !p->ready_drop[k] && !p->stage_fault[k];
    double il    = p->il[k], vsw, next;

    if (!on || drive == 0 || drive == 3) {
      // body diodes; no current flows while the switch node sits between the rails
      if (il > 0) {
        vsw = -PLANT_DIODE;
      } else if (il < 0) {
        vsw = p->vin + PLANT_DIODE;
      } else if (p->vout > p->vin + PLANT_DIODE) {
        vsw = p->vin + PLANT_DIODE;
      } else if (p->vout < -PLANT_DIODE) {
        vsw = -PLANT_DIODE;
      } else {
        vsw = p->vout + il * p->dcr[k];
      }
      next = il + (vsw - il * p->dcr[k] - p->vout) * dt / p->l;
      if ((il > 0 && next < 0) || (il < 0 && next > 0)) next = 0;
    } else {
      vsw  = drive == 2 ? p->vin : 0.0;
      next = il + (vsw - il * p->dcr[k] - p->vout) * dt / p->l;
    }
    p->il[k] = next;
    if (next > p->ipk[k]) p->ipk[k] = next;
    itotal += next;
    stage_step(p, k, (en >> k) & 1);
  }

  step = p->slew * 1e9 * dt;
  if (p->iload < p->iload_target) {
    p->iload = p->iload + step > p->iload_target ? p->iload_target : p->iload + step;
  } else if (p->iload > p->iload_target) {
    p->iload = p->iload - step < p->iload_target ? p->iload_target : p->iload - step;
  }

  // resistive load in parallel with the current load
  iout    = p->iload + (p->rload > 0.0 ? p->vc / p->rload : 0.0);
  p->vc  += (itotal - iout) * dt / p->cout;
  p->vout = p->vc + p->esr * (itotal - iout);
  p->cycle++;

  // converter strobes for the next cycle
  p->verr_valid = 0;
  p->vin_valid  = 0;
  p->imon_valid = 0;
  if (++p->verr_count >= p->verr_period) {
    p->verr_count = 0;
    p->verr_valid = 1;
    p->verr_data  = quantize((p->vout - p->vref) / 0.5e-3 + p->verr_noise * plant_gauss(p),
                             -512, 511);
  }
  if (++p->vin_count >= p->vin_period) {
    p->vin_count = 0;
    p->vin_valid = 1;
    p->vin_data  = quantize(p->vin / 5e-3 + p->vin_noise * plant_gauss(p), 0, 4095);
  }
  if (++p->imon_count >= p->imon_period) p->imon_count = 0;
  for (k = 0; k < PLANT_PHASES; k++) {
    int slot = p->imon_stagger ? k % p->imon_period : 0;
    if (p->imon_count == slot) {
      p->imon_valid |= 1 << k;
      p->imon_data[k] = quantize(2048.0 + 16.0 * (p->il[k] * (1.0 + p->gain_err[k]) +
                                                  p->offset[k]) +
                                     p->imon_noise * plant_gauss(p),
                                 0, 4095);
    }
  }
}

int plant_ready(const plant_t *p)
{
  int k, bits = 0;
  for (k = 0; k < PLANT_PHASES; k++) {
    if (p->ready[k] && !p->ready_drop[k]) bits |= 1 << k;
  }
  return bits;
}

int plant_fault(const plant_t *p)
{
  int k, bits = 0;
  for (k = 0; k < PLANT_PHASES; k++) {
    if (p->stage_fault[k]) bits |= 1 << k;
  }
  return bits;
}
