// =============================================================================
// mrm_twin.c : real-valued twin of the compensator law
// =============================================================================

#include <string.h>

#include "mrm_ref.h"

// The twin works in LSB of u (Q2.22): I and P of the fixed-point law are
// scaled down by 2^12 and 2^8 when it is loaded.

void ref_twin_reset(ref_twin_t *t)
{
  t->integ = 0;
  t->e1    = 0;
  t->e2    = 0;
  t->p1    = 0;
  t->p2    = 0;
}

void ref_twin_load(ref_twin_t *t, const ref_coef_t *coef)
{
  t->ki = (double)coef->ki / 4096.0;
  t->b0 = (double)coef->b0 / 4096.0;
  t->b1 = (double)coef->b1 / 4096.0;
  t->b2 = (double)coef->b2 / 4096.0;
  t->a1 = (double)coef->a1 / 4194304.0;
  t->a2 = (double)coef->a2 / 4194304.0;
}

void ref_twin_state(ref_twin_t *t, int64_t integ, int64_t p1, int64_t p2, int64_t e1, int64_t e2)
{
  t->integ = (double)integ / 4096.0;
  t->p1    = (double)p1 / 256.0;
  t->p2    = (double)p2 / 256.0;
  t->e1    = (double)e1;
  t->e2    = (double)e2;
}

double ref_twin_update(ref_twin_t *t, double e)
{
  double p = t->b0 * e + t->b1 * t->e1 + t->b2 * t->e2 - t->a1 * t->p1 - t->a2 * t->p2;

  t->integ += t->ki * e;
  t->e2 = t->e1;
  t->e1 = e;
  t->p2 = t->p1;
  t->p1 = p;
  return t->integ + p;
}

// D = FF x (1 + u) in LSB of Q0.16
double ref_twin_duty(double u, int64_t ff)
{
  return (double)ff / 256.0 * (1.0 + u / 4194304.0);
}
