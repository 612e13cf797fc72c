// =============================================================================
// dpc_loop.c : power-cap loop of the DPC model closed through the plant
// =============================================================================

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dpc_plant.h"
#include "dpc_ref.h"

// =============================================================================
// Settings
// =============================================================================

#define NS 8
#define NC 16

#define CTRL        0x004
#define CLASS_MAP   0x038
#define AVG_K       0x054
#define PL1_LIMIT   0x058
#define PL1_KP      0x05C
#define PL1_KI      0x060
#define PL2_LIMIT   0x064
#define PL2_KP      0x068
#define PL2_KI      0x06C

#define EN     0x01
#define PL1_EN 0x04
#define PL2_EN 0x08

#define WATT 256.0

// Recommended settings
#define REC_K_SHORT 4
#define REC_K_LONG  10
#define REC_PL1_KP  8192
#define REC_PL1_KI  256
#define REC_PL2_KP  4096
#define REC_PL2_KI  8192

// Targets
#define PL1_W       100.0
#define PL1_OFFER   1.30
#define PL1_TOL     0.01
#define PL1_AFTER   5
#define PL2_W       80.0
#define PL2_BASE    0.75
#define PL2_BURST   1.50
#define PL2_TOL     0.02
#define PL2_AFTER   3

// Stability bound of section 9 at K_SHORT 4 and the full-workload plant
// gain: 32 kp + ki < 555998. The second pair is 39 % beyond it.
#define DMAX_FULL    4096
#define STABLE_SWING (DMAX_FULL / 10)
#define BEYOND_KP    24000
#define BEYOND_KI    4096

typedef struct {
  double peak;
  double worst_after;
  double final;
  int    updates;
} result_t;

static int seed = 1;

// =============================================================================
// Plant operating point
// =============================================================================

static void set_workload(double w)
{
  for (int c = 0; c < NC; c++) dpc_plant_workload(c, w);
}

// Power with every issue enable high, as the telemetry reports it
static double offered(double w)
{
  dpc_plant_init(NS, NC, seed);
  set_workload(w);
  dpc_plant_set("settle", 1);
  return dpc_plant_get("v_src") * dpc_plant_get("i_pkg");
}

static double workload_for(double watts)
{
  double lo = 0.0, hi = 1.0;
  for (int k = 0; k < 40; k++) {
    double mid = 0.5 * (lo + hi);
    if (offered(mid) < watts) lo = mid;
    else hi = mid;
  }
  return 0.5 * (lo + hi);
}

// Power LSB per cluster-level at workload w: with one class of NC clusters a
// demand D blocks D / (256 NC) of every cluster's active cycles
static double plant_gain(double w)
{
  double d = 256.0;
  double p0 = offered(w);
  double p1 = offered(w * (1.0 - d / (256.0 * NC)));
  return (p0 - p1) * WATT / d;
}

// =============================================================================
// Closed loop
// =============================================================================

static void write(int addr, int data)
{
  if (dpc_ref_write(addr, data, 0xF, 0) != DPC_RESP_OKAY) {
    fprintf(stderr, "dpc_loop: write of 0x%03x refused\n", addr);
    exit(2);
  }
}

static void run_cycle(void)
{
  dpc_plant_step(dpc_ref_issue_en());
  dpc_ref_step(1, dpc_plant_sns_valid(), dpc_plant_sns_code(), dpc_plant_tlm_valid(),
               dpc_plant_tlm_volt(), dpc_plant_tlm_curr(), 0);
}

static void start(double w, int limiter, int kp, int ki, int k_short, int k_long)
{
  dpc_plant_init(NS, NC, seed);
  set_workload(w);
  dpc_plant_set("settle", 1);

  dpc_ref_reset(NS, NC);
  run_cycle();
  run_cycle();

  write(CLASS_MAP, 0);
  write(AVG_K, (k_long << 8) | k_short);
  if (limiter == 1) {
    write(PL1_LIMIT, (int)(PL1_W * WATT));
    write(PL1_KP, kp);
    write(PL1_KI, ki);
    write(CTRL, EN | PL1_EN);
  } else {
    write(PL2_LIMIT, (int)(PL2_W * WATT));
    write(PL2_KP, kp);
    write(PL2_KI, ki);
    write(CTRL, EN | PL2_EN);
  }
  run_cycle();
}

// Swing of the cap demand over the last quarter of a run
static int swing_low, swing_high;

static void swing_track(int updates, int span)
{
  int d = (int)dpc_ref_get("cap_demand", 0);
  if (updates == span - span / 4) swing_low = swing_high = d;
  if (d < swing_low) swing_low = d;
  if (d > swing_high) swing_high = d;
}

// Runs until count more strobe updates have committed and tracks the average
static void run_updates(int count, const char *average, int from, result_t *r, double limit)
{
  while (count > 0) {
    run_cycle();
    if (!dpc_ref_committed() || dpc_ref_commit_kind() != 1) continue;
    count--;
    r->updates++;
    double a = (double)dpc_ref_get(average, 0);
    if (a > r->peak) r->peak = a;
    if (r->updates >= from) {
      double error = fabs(a - limit) / limit;
      if (error > r->worst_after) r->worst_after = error;
    }
    r->final = a;
    swing_track(r->updates, r->updates + count);
  }
}

// PL1: the load offers 130 % of PL1 from reset, and the long average must be
// within 1 % of PL1 from 5 long time constants on
static result_t run_pl1(int kp, int ki, int k_short, int k_long, int span)
{
  result_t r = {0, 0, 0, 0};
  double   w = workload_for(PL1_W * PL1_OFFER);
  int      tau = 1 << k_long;

  start(w, 1, kp, ki, k_short, k_long);
  run_updates(span * tau, "avg_long", PL1_AFTER * tau, &r, PL1_W * WATT);
  return r;
}

// PL2: the load offers 75 % of PL2 until the short average has settled, then
// 150 %, and the short average must be no more than 2 % over PL2 from 3 short
// time constants after the burst starts. Returns the largest excess.
static double pl2_excess(int kp, int ki, int k_short, int k_long, int span, double *peak)
{
  double   w0 = workload_for(PL2_W * PL2_BASE);
  double   w1 = workload_for(PL2_W * PL2_BURST);
  int      tau = 1 << k_short;
  result_t before = {0, 0, 0, 0};
  double   worst = -1.0;
  int      updates = 0;

  start(w0, 2, kp, ki, k_short, k_long);
  run_updates(20 * tau, "avg_short", 1 << 30, &before, PL2_W * WATT);
  set_workload(w1);

  *peak = 0.0;
  while (updates < span * tau) {
    run_cycle();
    if (!dpc_ref_committed() || dpc_ref_commit_kind() != 1) continue;
    updates++;
    double a = (double)dpc_ref_get("avg_short", 0);
    if (a > *peak) *peak = a;
    double excess = (a - PL2_W * WATT) / (PL2_W * WATT);
    if (updates >= PL2_AFTER * tau && excess > worst) worst = excess;
    swing_track(updates, span * tau);
  }
  return worst;
}

// =============================================================================
// Main
// =============================================================================

static int passed, failed;

static void verdict(const char *what, int ok)
{
  printf("%s %s\n", ok ? "PASS" : "FAIL", what);
  if (ok) passed++;
  else failed++;
}

int main(int argc, char **argv)
{
  if (argc > 1) seed = atoi(argv[1]);

  // Single runs: pl1|pl2 KP KI K_SHORT K_LONG SPAN
  if (argc > 7) {
    int kp = atoi(argv[3]), ki = atoi(argv[4]);
    int k_short = atoi(argv[5]), k_long = atoi(argv[6]), span = atoi(argv[7]);
    if (!strcmp(argv[2], "pl1")) {
      result_t r = run_pl1(kp, ki, k_short, k_long, span);
      printf("pl1 kp %d ki %d k %d: peak %.2f W, worst after %dtau %.3f %%, final %.2f W,"
             " demand swing %d\n", kp, ki, k_long, r.peak / WATT, PL1_AFTER,
             100 * r.worst_after, r.final / WATT, swing_high - swing_low);
    } else {
      double peak;
      double worst = pl2_excess(kp, ki, k_short, k_long, span, &peak);
      printf("pl2 kp %d ki %d k %d: peak %.2f W, worst excess after %dtau %.3f %%,"
             " demand swing %d\n", kp, ki, k_short, peak / WATT, PL2_AFTER, 100 * worst,
             swing_high - swing_low);
    }
    return 0;
  }

  double w1 = workload_for(PL1_W * PL1_OFFER);
  printf("pl1 workload %.4f, plant gain %.3f LSB per level\n", w1, plant_gain(w1));
  double w2 = workload_for(PL2_W * PL2_BURST);
  printf("pl2 burst workload %.4f, plant gain %.3f LSB per level\n", w2, plant_gain(w2));
  printf("full workload gain %.3f LSB per level\n", plant_gain(1.0));

  result_t r1 = run_pl1(REC_PL1_KP, REC_PL1_KI, REC_K_SHORT, REC_K_LONG, 8);
  printf("pl1: peak %.2f W, worst from %d tau %.3f %%, final %.2f W\n", r1.peak / WATT,
         PL1_AFTER, 100 * r1.worst_after, r1.final / WATT);
  verdict("pl1 long average within 1 % of PL1 after 5 tau", r1.worst_after <= PL1_TOL);

  double peak;
  double excess = pl2_excess(REC_PL2_KP, REC_PL2_KI, REC_K_SHORT, REC_K_LONG, 20, &peak);
  printf("pl2: peak %.2f W, largest excess from %d tau %.3f %%\n", peak / WATT, PL2_AFTER,
         100 * excess);
  verdict("pl2 short average at most 2 % over PL2 after 3 tau", excess <= PL2_TOL);
  int swing = swing_high - swing_low;
  printf("pl2: demand swing %d over the last quarter\n", swing);
  verdict("pl2 demand swing under 10 % of DMAX", swing < STABLE_SWING);

  pl2_excess(BEYOND_KP, BEYOND_KI, REC_K_SHORT, REC_K_LONG, 40, &peak);
  swing = swing_high - swing_low;
  printf("pl2 beyond the bound: demand swing %d\n", swing);
  verdict("pl2 beyond the bound swings over half of DMAX", swing > DMAX_FULL / 2);

  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
