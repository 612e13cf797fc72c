// =============================================================================
// mrm_twin.c : real-valued twin of the compensator law
// =============================================================================

#include <string.h>

#include "mrm_ref.h"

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
