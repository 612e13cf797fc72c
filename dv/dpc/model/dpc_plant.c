// =============================================================================
// dpc_plant.c : package, die and sensor plant of the DPC
// =============================================================================

#include <math.h>
#include <stdio.h>
#include <string.h>

#include "dpc_plant.h"

// =============================================================================
// State
// =============================================================================

static dpc_plant_param_t p;

static int      ns_cfg, nc_cfg;
static double   workload[DPC_NC_MAX];
static double   workload_target[DPC_NC_MAX];
static double   offset[DPC_NS_MAX];
static double   v_die, v_src, i_pkg, i_load, v_die_min;
static double   v_sns[DPC_NS_MAX];
static uint64_t cycle;
static uint64_t prng_state;

static int      out_sns_valid;
static int64_t  out_sns_code;
static int      out_tlm_valid, out_tlm_volt, out_tlm_curr;

// =============================================================================
// Noise
// =============================================================================

// xorshift64*, so that every run of a seed gives the same noise
static uint64_t prng_next(void)
{
  prng_state ^= prng_state >> 12;
  prng_state ^= prng_state << 25;
  prng_state ^= prng_state >> 27;
  return prng_state * UINT64_C(2685821657736338717);
}

static double uniform(void)
{
  return ((double)(prng_next() >> 11) + 0.5) / 9007199254740992.0;
}

static double gauss(void)
{
  double u1 = uniform();
  double u2 = uniform();
  return sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2);
}

// =============================================================================
// Network
// =============================================================================

static double cluster_current(int c, int issue)
{
  double active = issue ? p.i_active * workload[c] : 0.0;
  return (p.i_idle + active) * v_die / p.v_nom;
}

static int sensor_of(int c)
{
  return c * ns_cfg / nc_cfg;
}

static void sense(const double *current)
{
  for (int s = 0; s < ns_cfg; s++) {
    double sum = 0.0;
    int    count = 0;
    for (int c = 0; c < nc_cfg; c++) {
      if (sensor_of(c) != s) continue;
      sum += current[c];
      count++;
    }
    v_sns[s] = v_die - p.r_grid * (count ? sum / count : 0.0);
  }
}

static void settle(void)
{
  // A ramp in progress ends at its target
  for (int c = 0; c < DPC_NC_MAX; c++) workload[c] = workload_target[c];

  // Fixed point of the load, whose current follows the die voltage
  v_die = p.v_nom;
  for (int k = 0; k < 50; k++) {
    double total = 0.0;
    for (int c = 0; c < nc_cfg; c++) total += cluster_current(c, 1);
    i_pkg = total;
    v_src = p.v_set - p.r_ll * total;
    v_die = v_src - p.r_pkg * total;
  }
  i_load    = i_pkg;
  v_die_min = v_die;
}

// =============================================================================
// Interface
// =============================================================================

void dpc_plant_init(int32_t ns, int32_t nc, int32_t seed)
{
  ns_cfg = ns < 1 ? 1 : ns > DPC_NS_MAX ? DPC_NS_MAX : ns;
  nc_cfg = nc < 2 ? 2 : nc > DPC_NC_MAX ? DPC_NC_MAX : nc;

  p.clock_period = 1.0 / 360e6;
  p.substeps     = 16;
  p.v_set        = 0.800;
  p.r_ll         = 0.10e-3;
  p.tau_vr       = 2.0e-6;
  p.l_pkg        = 0.633e-12;
  p.r_pkg        = 0.15e-3;
  p.c_die        = 4.0e-6;
  p.v_nom        = 0.75;
  p.i_idle       = 1.0;
  p.i_active     = 10.0;
  p.r_grid       = 0.4e-3;
  p.sns_offset   = 1.0;
  p.sns_noise    = 0.5;
  p.sns_rate     = 1.0;
  p.tlm_period   = 360;
  p.tlm_phase    = 0;
  p.tlm_v_noise  = 0.5e-3;
  p.tlm_i_noise  = 0.25;
  p.workload_ramp = 0.0;

  // A zero state would stay zero
  prng_state = UINT64_C(0x9E3779B97F4A7C15) ^ ((uint64_t)(uint32_t)seed << 17);
  if (prng_state == 0) prng_state = 1;
  for (int k = 0; k < 8; k++) prng_next();

  for (int c = 0; c < DPC_NC_MAX; c++) {
    workload[c]        = 0.0;
    workload_target[c] = 0.0;
  }
  for (int s = 0; s < DPC_NS_MAX; s++) offset[s] = p.sns_offset * gauss();

  cycle         = 0;
  out_sns_valid = 0;
  out_sns_code  = 0;
  out_tlm_valid = 0;
  out_tlm_volt  = 0;
  out_tlm_curr  = 0;
  settle();
  for (int s = 0; s < DPC_NS_MAX; s++) v_sns[s] = v_die;
}

void dpc_plant_set(const char *name, double value)
{
  if (!strcmp(name, "clock_period")) p.clock_period = value;
  else if (!strcmp(name, "substeps")) p.substeps = value < 1 ? 1 : (int)value;
  else if (!strcmp(name, "v_set")) p.v_set = value;
  else if (!strcmp(name, "r_ll")) p.r_ll = value;
  else if (!strcmp(name, "tau_vr")) p.tau_vr = value;
  else if (!strcmp(name, "l_pkg")) p.l_pkg = value;
  else if (!strcmp(name, "r_pkg")) p.r_pkg = value;
  else if (!strcmp(name, "c_die")) p.c_die = value;
  else if (!strcmp(name, "v_nom")) p.v_nom = value;
  else if (!strcmp(name, "i_idle")) p.i_idle = value;
  else if (!strcmp(name, "i_active")) p.i_active = value;
  else if (!strcmp(name, "r_grid")) p.r_grid = value;
  else if (!strcmp(name, "sns_offset")) {
    // Rescale the drawn offsets so that one seed keeps its pattern
    for (int s = 0; s < DPC_NS_MAX; s++)
      offset[s] = p.sns_offset > 0 ? offset[s] * value / p.sns_offset : 0.0;
    p.sns_offset = value;
  }
  else if (!strcmp(name, "sns_noise")) p.sns_noise = value;
  else if (!strcmp(name, "sns_rate")) p.sns_rate = value;
  else if (!strcmp(name, "tlm_period")) p.tlm_period = value < 1 ? 1 : (int)value;
  else if (!strcmp(name, "tlm_phase")) p.tlm_phase = (int)value;
  else if (!strcmp(name, "tlm_v_noise")) p.tlm_v_noise = value;
  else if (!strcmp(name, "tlm_i_noise")) p.tlm_i_noise = value;
  else if (!strcmp(name, "workload_ramp")) p.workload_ramp = value < 0.0 ? 0.0 : value;
  else if (!strcmp(name, "settle")) settle();
  else if (!strcmp(name, "v_die_min")) v_die_min = value;
  else fprintf(stderr, "dpc_plant_set: unknown name %s\n", name);
}

double dpc_plant_get(const char *name)
{
  if (!strncmp(name, "v_sns", 5)) {
    int s = name[5] - '0';
    if (s >= 0 && s < DPC_NS_MAX && name[6] == 0) return v_sns[s];
  }
  if (!strcmp(name, "v_die")) return v_die;
  if (!strcmp(name, "v_src")) return v_src;
  if (!strcmp(name, "i_pkg")) return i_pkg;
  if (!strcmp(name, "i_load")) return i_load;
  if (!strcmp(name, "power")) return v_src * i_pkg;
  if (!strcmp(name, "v_die_min")) return v_die_min;
  if (!strcmp(name, "cycle")) return (double)cycle;
  if (!strcmp(name, "clock_period")) return p.clock_period;
  if (!strcmp(name, "substeps")) return p.substeps;
  if (!strcmp(name, "v_set")) return p.v_set;
  if (!strcmp(name, "r_ll")) return p.r_ll;
  if (!strcmp(name, "tau_vr")) return p.tau_vr;
  if (!strcmp(name, "l_pkg")) return p.l_pkg;
  if (!strcmp(name, "r_pkg")) return p.r_pkg;
  if (!strcmp(name, "c_die")) return p.c_die;
  if (!strcmp(name, "v_nom")) return p.v_nom;
  if (!strcmp(name, "i_idle")) return p.i_idle;
  if (!strcmp(name, "i_active")) return p.i_active;
  if (!strcmp(name, "r_grid")) return p.r_grid;
  if (!strcmp(name, "sns_offset")) return p.sns_offset;
  if (!strcmp(name, "sns_noise")) return p.sns_noise;
  if (!strcmp(name, "sns_rate")) return p.sns_rate;
  if (!strcmp(name, "tlm_period")) return p.tlm_period;
  if (!strcmp(name, "tlm_phase")) return p.tlm_phase;
  if (!strcmp(name, "tlm_v_noise")) return p.tlm_v_noise;
  if (!strcmp(name, "tlm_i_noise")) return p.tlm_i_noise;
  if (!strcmp(name, "workload_ramp")) return p.workload_ramp;
  fprintf(stderr, "dpc_plant_get: unknown name %s\n", name);
  return 0.0;
}

void dpc_plant_workload(int32_t cluster, double value)
{
  if (cluster < 0 || cluster >= DPC_NC_MAX) return;
  workload_target[cluster] = value < 0.0 ? 0.0 : value > 1.0 ? 1.0 : value;
  if (p.workload_ramp <= 0.0) workload[cluster] = workload_target[cluster];
}

void dpc_plant_step(int32_t issue_en)
{
  double current[DPC_NC_MAX];
  double dt = p.clock_period / p.substeps;

  // Workload ramps, a whole swing from 0 to 1 in workload_ramp seconds
  if (p.workload_ramp > 0.0) {
    double slew = p.clock_period / p.workload_ramp;
    for (int c = 0; c < nc_cfg; c++) {
      double gap = workload_target[c] - workload[c];
      workload[c] += gap > slew ? slew : gap < -slew ? -slew : gap;
    }
  }

  // Load of this cycle, at the die voltage it starts with
  i_load = 0.0;
  for (int c = 0; c < nc_cfg; c++) {
    current[c] = cluster_current(c, (issue_en >> c) & 1);
    i_load += current[c];
  }

  // Semi-implicit Euler, well inside its limit at 16 steps a clock
  for (int k = 0; k < p.substeps; k++) {
    v_src += dt / p.tau_vr * (p.v_set - p.r_ll * i_pkg - v_src);
    i_pkg += dt / p.l_pkg * (v_src - p.r_pkg * i_pkg - v_die);
    v_die += dt / p.c_die * (i_pkg - i_load);
  }
  if (v_die < v_die_min) v_die_min = v_die;
  sense(current);
  cycle++;

  // Sensors
  out_sns_valid = 0;
  out_sns_code  = 0;
  for (int s = 0; s < ns_cfg; s++) {
    double code = (v_sns[s] - 0.5) / 2e-3 + offset[s] + p.sns_noise * gauss();
    int    q    = (int)floor(code);
    q = q < 0 ? 0 : q > 255 ? 255 : q;
    if (p.sns_rate >= 1.0 || uniform() < p.sns_rate) out_sns_valid |= 1 << s;
    out_sns_code = (int64_t)((uint64_t)out_sns_code | ((uint64_t)q << (8 * s)));
  }

  // Telemetry, every tlm_period cycles from tlm_phase
  int64_t since_phase = (int64_t)cycle - p.tlm_phase;
  out_tlm_valid = since_phase >= 0 && since_phase % p.tlm_period == 0;
  if (out_tlm_valid) {
    double volt = (v_src + p.tlm_v_noise * gauss()) * 8192.0;
    double curr = (i_pkg + p.tlm_i_noise * gauss()) * 64.0;
    long   v    = lround(volt);
    long   i    = lround(curr);
    out_tlm_volt = (int)(v < 0 ? 0 : v > 65535 ? 65535 : v);
    out_tlm_curr = (int)(i < 0 ? 0 : i > 65535 ? 65535 : i);
  }
}

int32_t dpc_plant_sns_valid(void) { return out_sns_valid; }
int64_t dpc_plant_sns_code(void) { return out_sns_code; }
int32_t dpc_plant_tlm_valid(void) { return out_tlm_valid; }
int32_t dpc_plant_tlm_volt(void) { return out_tlm_volt; }
int32_t dpc_plant_tlm_curr(void) { return out_tlm_curr; }
