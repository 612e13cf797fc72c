// =============================================================================
// mrm_design.c : type-III compensator bank design for the plant
// =============================================================================

#include <math.h>
#include <stddef.h>

#include "mrm_ref.h"

// -----------------------------------------------------------------------------
// Plant and sampling constants
// -----------------------------------------------------------------------------
#define DESIGN_PI        3.14159265358979323846
#define DESIGN_FCLK      360e6
#define DESIGN_TS        (36.0 / DESIGN_FCLK)
#define DESIGN_L         100e-9
#define DESIGN_C         4e-3
#define DESIGN_ESR       0.1e-3
#define DESIGN_DCR       0.5e-3
#define DESIGN_VREF      0.75
#define DESIGN_LATENCY   20.0
#define DESIGN_COEF_MAX  7.0e6
#define DESIGN_POINTS    3000
#define DESIGN_PM        50.0

// u LSB per e LSB for one unit of u per volt of error
#define DESIGN_SCALE     (4194304.0 / 128000.0)

typedef struct {
  double re, im;
} cplx_t;

static cplx_t cval(double re, double im)
{
  cplx_t r;
  r.re = re;
  r.im = im;
  return r;
}

static cplx_t cmul(cplx_t a, cplx_t b)
{
  return cval(a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re);
}

static cplx_t cdiv(cplx_t a, cplx_t b)
{
  double d = b.re * b.re + b.im * b.im;
  return cval((a.re * b.re + a.im * b.im) / d, (a.im * b.re - a.re * b.im) / d);
}

static cplx_t cpoly(double c0, double c1, double c2, cplx_t x)
{
  cplx_t x2 = cmul(x, x);
  return cval(c0 + c1 * x.re + c2 * x2.re, c1 * x.im + c2 * x2.im);
}

typedef struct {
  double ki;
  double b[3];
  double a[3];
  double fc;
  double pm;
  double gm;
  double peak;
} design_t;

// -----------------------------------------------------------------------------
// One candidate: continuous type III, bilinear biquad plus accumulator
// -----------------------------------------------------------------------------
static int candidate(int nphase, int period, double vin, double fc, double fz, double fp1,
                     double fp2, design_t *out)
{
  double le = DESIGN_L / nphase, re = DESIGN_DCR / nphase;
  double wz = 2 * DESIGN_PI * fz, wp1 = 2 * DESIGN_PI * fp1, wp2 = 2 * DESIGN_PI * fp2;
  double tsw = period / DESIGN_FCLK;
  double delay = DESIGN_TS + DESIGN_LATENCY / DESIGN_FCLK + (DESIGN_VREF / vin) * tsw +
                 tsw / (2.0 * nphase);
  double k = 2.0 / DESIGN_TS, alpha = 1 / wp1 + 1 / wp2, beta = 1 / (wp1 * wp2);
  double c1 = 2 / wz - alpha, c2 = 1 / (wz * wz) - beta;
  double d0, gain, wc = 2 * DESIGN_PI * fc;
  double phase_prev = 0, mag_prev = 0, unwrap = 0;
  int    crossings = 0, n, found_gm = 0;
  cplx_t s, plant, comp;

  // gain for unity loop at fc, continuous
  s     = cval(0, wc);
  plant = cdiv(cpoly(1, DESIGN_ESR * DESIGN_C, 0, s),
               cpoly(1, (re + DESIGN_ESR) * DESIGN_C, le * DESIGN_C, s));
  comp  = cdiv(cpoly(1, 2 / wz, 1 / (wz * wz), s),
               cmul(s, cpoly(1, alpha, beta, s)));
  gain  = 1.0 / (DESIGN_VREF * hypot(cmul(comp, plant).re, cmul(comp, plant).im));

  d0       = 1 + alpha * k + beta * k * k;
  out->a[0] = 1;
  out->a[1] = (2 - 2 * beta * k * k) / d0;
  out->a[2] = (1 - alpha * k + beta * k * k) / d0;
  out->ki   = gain * DESIGN_TS;
  out->b[0] = gain * (c1 + c2 * k) / d0 - out->ki / 2;
  out->b[1] = gain * 2 * c1 / d0 - out->ki / 2 * out->a[1];
  out->b[2] = gain * (c1 - c2 * k) / d0 - out->ki / 2 * out->a[2];
  out->fc = 0;
  out->pm = -360;
  out->gm = 99;
  out->peak = 0;

  for (n = 0; n < 3; n++) {
    double v = fabs(out->b[n]) * DESIGN_SCALE * 4096;
    if (v > out->peak) out->peak = v;
  }
  if (out->ki * DESIGN_SCALE * 4096 > out->peak) out->peak = out->ki * DESIGN_SCALE * 4096;

  // discrete loop with the computation and modulator delay
  for (n = 0; n < DESIGN_POINTS; n++) {
    double f = 100.0 * pow(4.99e6 / 100.0, (double)n / (DESIGN_POINTS - 1));
    double w = 2 * DESIGN_PI * f, mag, phase;
    cplx_t zi = cval(cos(w * DESIGN_TS), -sin(w * DESIGN_TS));
    cplx_t one_minus = cval(1 - zi.re, -zi.im);
    cplx_t loop, integ, biquad, lag;

    s      = cval(0, w);
    plant  = cdiv(cpoly(1, DESIGN_ESR * DESIGN_C, 0, s),
                  cpoly(1, (re + DESIGN_ESR) * DESIGN_C, le * DESIGN_C, s));
    integ  = cdiv(cval(out->ki, 0), one_minus);
    biquad = cdiv(cpoly(out->b[0], out->b[1], out->b[2], zi),
                  cpoly(1, out->a[1], out->a[2], zi));
    lag    = cval(cos(w * delay), -sin(w * delay));
    loop   = cmul(cmul(cval(integ.re + biquad.re, integ.im + biquad.im), plant), lag);
    loop.re *= DESIGN_VREF;
    loop.im *= DESIGN_VREF;

    mag   = hypot(loop.re, loop.im);
    phase = atan2(loop.im, loop.re) * 180 / DESIGN_PI;
    if (n == 0) {
      unwrap = phase - 360 * floor((phase + 90 + 180) / 360);
    } else {
      double step = phase - phase_prev;
      step -= 360 * floor((step + 180) / 360);
      unwrap += step;
    }
    if (n > 0 && mag_prev >= 1 && mag < 1) {
      crossings++;
      out->fc = f;
      out->pm = 180 + unwrap;
    }
    if (crossings > 0 && !found_gm && unwrap < -180) {
      out->gm = -20 * log10(mag);
      found_gm = 1;
    }
    phase_prev = phase;
    mag_prev   = mag;
  }
  return crossings == 1;
}

// -----------------------------------------------------------------------------
// Search: highest crossover with 50 degrees and 8 dB, else the best margin
// -----------------------------------------------------------------------------
static int search(int nphase, int period, double vin, design_t *best)
{
  static const double fcs[]   = {80e3, 70e3, 60e3, 50e3, 40e3, 30e3, 20e3};
  static const double zeros[] = {0.25, 0.2, 0.15, 0.1};
  static const double fp1s[]  = {100e3, 150e3, 200e3, 300e3, 400e3};
  static const double fp2s[]  = {0.3e6, 0.6e6, 1.0e6, 1.5e6, 2.5e6};
  double   ripple = nphase * DESIGN_FCLK / period;
  design_t trial;
  int      have = 0;
  size_t   i, z, j, m;

  // highest crossover, then the highest zeros for a short integral tail
  // Keep the gain peak well below the ripple frequency, at which the modulator samples
  for (i = 0; i < sizeof(fcs) / sizeof(fcs[0]); i++) {
    if (fcs[i] > ripple / 10) continue;
    for (z = 0; z < sizeof(zeros) / sizeof(zeros[0]); z++) {
      for (j = 0; j < sizeof(fp1s) / sizeof(fp1s[0]); j++) {
        for (m = 0; m < sizeof(fp2s) / sizeof(fp2s[0]); m++) {
          if (fp1s[j] > ripple / 4 || fp2s[m] < fp1s[j]) continue;
          if (!candidate(nphase, period, vin, fcs[i], zeros[z] * fcs[i], fp1s[j], fp2s[m],
                         &trial)) {
            continue;
          }
          if (trial.peak > DESIGN_COEF_MAX || trial.gm < 8) continue;
          if (!have || trial.pm > best->pm) {
            *best = trial;
            have  = 1;
          }
        }
      }
      if (have && best->pm >= DESIGN_PM) return 1;
    }
  }
  return have;
}

// -----------------------------------------------------------------------------
// Bank in the fixed-point scaling
// -----------------------------------------------------------------------------
void ref_design(int nphase, int period, double vin, ref_coef_t *coef)
{
  design_t best;
  double   a1, a2;

  if (nphase < 1) nphase = 1;
  if (nphase > 8) nphase = 8;
  if (vin < 1.0) vin = 1.0;

  coef->ki = coef->b0 = coef->b1 = coef->b2 = coef->a1 = coef->a2 = coef->g = 0;
  if (!search(nphase, period, vin, &best)) return;

  coef->ki = (int64_t)llround(best.ki * DESIGN_SCALE * 4096);
  coef->b0 = (int64_t)llround(best.b[0] * DESIGN_SCALE * 4096);
  coef->b1 = (int64_t)llround(best.b[1] * DESIGN_SCALE * 4096);
  coef->b2 = (int64_t)llround(best.b[2] * DESIGN_SCALE * 4096);
  coef->a1 = (int64_t)llround(best.a[1] * 4194304.0);
  coef->a2 = (int64_t)llround(best.a[2] * 4194304.0);

  // DC gain of P from the rounded coefficients
  a1 = (double)coef->a1 / 4194304.0;
  a2 = (double)coef->a2 / 4194304.0;
  coef->g = (int64_t)llround((double)(coef->b0 + coef->b1 + coef->b2) / (1 + a1 + a2));
}

void ref_design_margins(int nphase, int period, double vin, double *fc, double *pm, double *gm)
{
  design_t best;

  *fc = *pm = *gm = 0;
  if (!search(nphase, period, vin, &best)) return;
  *fc = best.fc;
  *pm = best.pm;
  *gm = best.gm;
}
