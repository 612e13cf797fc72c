// =============================================================================
// dpc_plant.h : package, die and sensor plant of the DPC
// =============================================================================

#ifndef DPC_PLANT_H
#define DPC_PLANT_H

#include <stdint.h>

#include "dpc_ref.h"

#ifdef __cplusplus
extern "C" {
#endif

// Parameters, read and written by name with dpc_plant_get and dpc_plant_set:
//
//   name             default      unit   meaning
//   clock_period     2.7778e-9    s      one step
//   substeps         16                  integration steps per clock
//   v_set            0.800        V      regulator set point at no load
//   r_ll             0.10e-3      ohm    regulator load line
//   tau_vr           2.0e-6       s      regulator response time constant
//   l_pkg            0.633e-12    H      package and bump inductance
//   r_pkg            0.15e-3      ohm    package series resistance
//   c_die            4.0e-6       F      die and package decoupling
//   v_nom            0.75         V      voltage at which the currents hold
//   i_idle           1.0          A      cluster current with no work
//   i_active         10.0         A      cluster current at full work, issuing
//   r_grid           0.4e-3       ohm    local grid drop per cluster ampere
//   sns_offset       1.0          code   sigma of the static sensor offsets
//   sns_noise        0.5          code   sigma of the sample noise
//   sns_rate         1.0                 probability of a sample per cycle
//   tlm_period       360          clock  cycles between strobes
//   tlm_phase        0            clock  cycle of the first strobe
//   tlm_v_noise      0.5e-3       V      sigma of the voltage sample noise
//   tlm_i_noise      0.25         A      sigma of the current sample noise
//   workload_ramp    0            s      time of a whole workload swing,
//                                        0 for a step
//
// Read-only values: v_die, v_src, i_pkg, i_load, power (v_src x i_pkg),
// v_die_min (lowest since init or since "v_die_min" is written), cycle, and
// v_sns0 to v_sns7 (the voltage each sensor sees). Writing "settle" puts the
// network at rest for the present workloads with every issue enable high.

typedef struct {
  double clock_period, v_set, r_ll, tau_vr, l_pkg, r_pkg, c_die;
  double v_nom, i_idle, i_active, r_grid;
  double sns_offset, sns_noise, sns_rate;
  double tlm_v_noise, tlm_i_noise, workload_ramp;
  int    substeps, tlm_period, tlm_phase;
} dpc_plant_param_t;

#ifdef __cplusplus
}
#endif

#endif
