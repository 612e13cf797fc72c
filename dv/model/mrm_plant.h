// =============================================================================
// mrm_plant.h : switched eight-phase buck plant with ADC models
// =============================================================================

#ifndef MRM_PLANT_H
#define MRM_PLANT_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define PLANT_PHASES 8

typedef struct {
  // parameters
  double   fclk, vin, iload_target, slew, vref, l, cout, esr, rload;
  double   dcr[PLANT_PHASES], gain_err[PLANT_PHASES], offset[PLANT_PHASES];
  double   wake_us[PLANT_PHASES], ready_fall_us;
  int      stage_fault[PLANT_PHASES], ready_stuck[PLANT_PHASES], ready_drop[PLANT_PHASES];
  double   verr_noise, vin_noise, imon_noise;
  int      verr_period, vin_period, imon_period, imon_stagger;

  // analog state
  double   il[PLANT_PHASES], ipk[PLANT_PHASES];
  double   vc, vout, iload;
  uint64_t cycle;

  // power stages
  int      en[PLANT_PHASES];
  int      ready[PLANT_PHASES];
  int64_t  stage_count[PLANT_PHASES];

  // converters, as driven in the next cycle
  int      verr_count, vin_count, imon_count;
  int      verr_valid, verr_data, vin_valid, vin_data, imon_valid;
  int      imon_data[PLANT_PHASES];

  // noise
  uint64_t rng;
  int      have_spare;
  double   spare;
} plant_t;

void   plant_init(plant_t *p, int seed);
int    plant_set(plant_t *p, const char *name, double value);
double plant_get(plant_t *p, const char *name, int *found);
void   plant_step(plant_t *p, int pwm, int en);
int    plant_ready(const plant_t *p);
int    plant_fault(const plant_t *p);
double plant_gauss(plant_t *p);

#ifdef __cplusplus
}
#endif

#endif
