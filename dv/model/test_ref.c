// =============================================================================
// test_ref.c : hand-worked checks of the reference model
// =============================================================================

#include <math.h>
#include <stdio.h>
#include <string.h>

#include "mrm_plant.h"
#include "mrm_ref.h"

static long passed, failed;

static void check(const char *what, int64_t seen, int64_t expected)
{
  if (seen == expected) {
    passed++;
  } else {
    failed++;
    printf("FAIL %s: expected %lld, seen %lld\n", what, (long long)expected, (long long)seen);
  }
}

// =============================================================================
// Sense front end
// =============================================================================
static void test_sense(void)
{
  check("ical 1.0 gain", ref_ical(2100, 0x4000, 2048), 208);
  check("ical negative", ref_ical(2000, 0x4400, 2048), -204);
  check("ical half up", ref_ical(2049, 0x0800, 2048), 1);
  check("ical minus half", ref_ical(2047, 0x0800, 2048), 0);
  check("ical high sat", ref_ical(4095, 0xFFFF, 0), 32767);
  check("ical low sat", ref_ical(0, 0xFFFF, 4095), -32768);

  check("avg first", ref_avg_acc(0, 100, 6), 400);
  check("avg second", ref_avg_acc(400, 100, 6), 793);
  check("avg negative", ref_avg_acc(0, -100, 6), -400);
  check("avg floor", ref_avg_acc(0, -1, 9), -1);
  check("avg shift 0", ref_avg_acc(1234, -7, 0), -1792);

  check("raw first", ref_raw_acc(0, 2048, 6), 8192);
  check("raw second", ref_raw_acc(8192, 2048, 6), 16256);

  check("err shift 0", ref_err_acc(999, -3, 0), -192);
  check("err first", ref_err_acc(0, 10, 2), 160);
  check("err second", ref_err_acc(160, 10, 2), 280);
  check("err negative", ref_err_acc(0, -1, 3), -8);
  check("err floor", ref_err_acc(0, -1, 7), -1);

  check("vin first", ref_vin_acc(12345, 2400, 2, 1), 9830400);
  check("vin second", ref_vin_acc(9830400, 2404, 2, 0), 9834496);

  check("droop 100 A 1 mOhm", ref_droop(6400, 1024, 1), 12800);
  check("droop negative", ref_droop(-6400, 1024, 1), 0);
  check("droop off", ref_droop(6400, 1024, 0), 0);
  check("droop cap", ref_droop(524287, 65535, 1), 131071);
  check("droop half up", ref_droop(1, 256, 1), 1);
  check("droop below half", ref_droop(1, 255, 1), 0);
}

// =============================================================================
// Divider and clients
// =============================================================================
static void test_divider(void)
{
  ref_div_t r;
  int64_t   a, d;
  long      identity_failed = 0;

  r = ref_div(100, 7, 24);
  check("div 100/7 q", r.q, 14);
  check("div 100/7 rem", r.rem, 2);
  check("div 100/7 q_rnd", r.q_rnd, 14);
  r = ref_div(102, 7, 24);
  check("div 102/7 q_rnd", r.q_rnd, 15);
  check("div 102/7 rem", r.rem, 4);
  r = ref_div(5, 0, 4);
  check("div zero flag", r.div_zero, 1);
  check("div zero q", r.q, 15);
  check("div zero q_rnd", r.q_rnd, 15);
  check("div zero rem", r.rem, 0);
  r = ref_div(31, 2, 4);
  check("div overflow by rounding", r.overflow, 1);
  check("div overflow q", r.q, 15);
  check("div overflow rem", r.rem, 0);
  r = ref_div(30, 2, 4);
  check("div no overflow", r.overflow, 0);
  check("div no overflow q_rnd", r.q_rnd, 15);

  check("ff 12 V", ref_ff(9600, 38400), 1048576);
  check("ff rounded up", ref_ff(9600, 38401), 1048549);
  check("ff zero vin", ref_ff(9600, 0), -1);
  check("ff overflow", ref_ff(65535, 1), -1);

  check("share 100 A 8 phases", ref_share(6400, 64), 800);
  check("share not issued", ref_share(6400, 0), -1);
  check("share negative", ref_share(-5, 8), 0);
  check("share down", ref_share(100, 24), 33);
  check("share up", ref_share(101, 24), 34);

  // exhaustive at 10 bits against the identity, with an 8-bit quotient
  for (a = 0; a < 1024; a++) {
    for (d = 0; d < 1024; d++) {
      int ok;
      r = ref_div(a, d, 8);
      if (d == 0) {
        ok = r.div_zero && r.q == 255 && r.q_rnd == 255 && r.rem == 0;
      } else if (2 * a >= 511 * d) {
        ok = r.overflow && !r.div_zero && r.q == 255 && r.q_rnd == 255 && r.rem == 0;
      } else {
        ok = !r.overflow && !r.div_zero && r.q * d + r.rem == a && r.rem >= 0 && r.rem < d &&
             r.q_rnd == r.q + (2 * r.rem >= d);
      }
      if (ok) {
        passed++;
      } else {
        failed++;
        if (identity_failed++ < 10) {
          printf("FAIL div identity a=%lld d=%lld\n", (long long)a, (long long)d);
        }
      }
    }
  }
}

// =============================================================================
// DPWM
// =============================================================================
static void test_dpwm(void)
{
  int64_t acc;
  int     skipped;

  check("slot 3 of 8", ref_slot_offset(3, 360, 8), 135);
  check("slot 1 of 7", ref_slot_offset(1, 360, 7), 51);
  check("slot 3 of 7", ref_slot_offset(3, 360, 7), 154);
  check("slot half up", ref_slot_offset(1, 361, 2), 181);
  check("slot 7 of 8 at 900", ref_slot_offset(7, 900, 8), 788);
  check("slot 0", ref_slot_offset(0, 900, 5), 0);

  check("on 1/16", ref_oncount(4096, 360, 0, 11, 18, 0, &acc, &skipped), 22);
  check("on 1/16 acc", acc, 32768);
  check("on carry", ref_oncount(4096, 360, 32768, 11, 18, 0, &acc, &skipped), 23);
  check("on carry acc", acc, 0);
  check("on min", ref_oncount(1000, 360, 0, 11, 18, 0, &acc, &skipped), 11);
  check("on min not skipped", skipped, 0);
  check("on min acc", acc, 32320);
  ref_oncount(1000, 360, 0, 11, 18, 1, &acc, &skipped);
  check("on skip", skipped, 1);
  check("on skip acc", acc, 32320);
  check("on max", ref_oncount(65535, 360, 0, 11, 18, 0, &acc, &skipped), 342);
  check("on max acc", acc, 65176);
  check("on negative", ref_oncount(-5, 360, 0, 11, 18, 0, &acc, &skipped), 11);
}

// =============================================================================
// Estimate and balance
// =============================================================================
static void test_phase(void)
{
  ref_est_t est;
  ref_bal_t bal;

  ref_est_reset(&est);
  check("est rise", ref_est_update(&est, 640, 10), 640);
  check("est decay", ref_est_update(&est, 0, 10), 639);
  check("est decay acc", est.acc, 41902080);
  check("est negative", ref_est_update(&est, -64, 10), 638);
  check("est negative acc", est.acc, 41857064);

  ref_bal_reset(&bal);
  ref_bal_phase(&bal, 0, 780, REF_PH_ON, 0);
  ref_bal_phase(&bal, 1, 820, REF_PH_ON, 0);
  ref_bal_phase(&bal, 2, 500, REF_PH_RAMP_IN, 0);
  ref_bal_phase(&bal, 3, 0, REF_PH_OFF, 0);
  ref_bal_update(&bal, 800, 512, 1024, 1000, 0);
  check("bal acc 0", bal.tacc[0], 20);
  check("bal acc 1", bal.tacc[1], -20);
  check("bal trim 0", bal.trim[0], 10);
  check("bal trim 1", bal.trim[1], -11);
  check("bal ramp trim", bal.trim[2], 0);
  ref_bal_phase(&bal, 1, 800, REF_PH_ON, 0);
  ref_bal_update(&bal, 800, 512, 1024, 1000, 0);
  check("bal mean acc 0", bal.tacc[0], 30);
  check("bal mean acc 1", bal.tacc[1], -30);
  check("bal mean trim 0", bal.trim[0], 10);
  check("bal mean trim 1", bal.trim[1], -1);
  ref_bal_update(&bal, 800, 512, 1024, 2, 0);
  check("bal limit acc", bal.tacc[0], 40);
  check("bal limit trim", bal.trim[0], 2);

  // three ON phases, one frozen by truncation
  ref_bal_reset(&bal);
  bal.tacc[0] = 100;
  bal.tacc[1] = 200;
  bal.tacc[2] = 301;
  bal.tacc[4] = 999;
  bal.tacc[5] = -777;
  ref_bal_phase(&bal, 0, 0, REF_PH_ON, 0);
  ref_bal_phase(&bal, 1, 0, REF_PH_ON, 1);
  ref_bal_phase(&bal, 2, 0, REF_PH_ON, 0);
  ref_bal_phase(&bal, 4, 0, REF_PH_OFF_WAIT, 0);
  ref_bal_phase(&bal, 5, 0, REF_PH_RAMP_OUT, 0);
  ref_bal_update(&bal, 0, 1024, 0, 10000, 0);
  check("bal rcp3 acc 0", bal.tacc[0], -100);
  check("bal rcp3 acc 1", bal.tacc[1], 0);
  check("bal rcp3 acc 2", bal.tacc[2], 101);
  check("bal frozen trim", bal.trim[1], 0);
  check("bal off acc", bal.tacc[4], 0);
  check("bal ramp out held", bal.tacc[5], -777);
  check("bal ramp out trim", bal.trim[5], -4);

  // fast path freezes every phase
  ref_bal_reset(&bal);
  ref_bal_phase(&bal, 0, 0, REF_PH_ON, 0);
  ref_bal_update(&bal, 800, 1024, 1024, 1000, 1);
  check("bal fast acc", bal.tacc[0], 0);
  check("bal fast trim", bal.trim[0], 0);
}

// =============================================================================
// Compensator
// =============================================================================
static int64_t get(const ref_comp_t *c, const char *name)
{
  return ref_comp_get(c, name, NULL);
}

static void comp_start(ref_comp_t *c, int64_t duty_max)
{
  ref_comp_cfg_t cfg;

  ref_comp_reset(c);
  memset(&cfg, 0, sizeof(cfg));
  cfg.duty_max   = duty_max;
  cfg.ss_step    = 16384;
  cfg.fp_entry   = 0xFFFF;
  cfg.fp_slope   = 0xFFFF;
  cfg.fp_max_on  = 64;
  cfg.fp_holdoff = 64;
  ref_comp_cfg(c, &cfg);
}

static void test_comp_soft_start(void)
{
  ref_comp_t c;
  ref_coef_t k = {4096, 8192, 0, 0, 0, 0, 8192};

  comp_start(&c, 4096);
  check("off update", ref_comp_sample(&c, 0, 0, 0, 1), 1);
  check("off duty", get(&c, "duty"), 0);
  ref_comp_rail(&c, 0, 1);
  check("wait after rail", get(&c, "state"), REF_LOOP_WAIT);
  ref_comp_sample(&c, 24, -10, -640, 1);
  check("wait without ff", get(&c, "state"), REF_LOOP_WAIT);
  check("wait e", get(&c, "e"), 640);
  ref_comp_ff(&c, 25, 1, 1048576, 0);

  check("ramp 1 accepted", ref_comp_sample(&c, 48, -10, -640, 1), 1);
  check("ramp 1 duty", get(&c, "duty"), 1024);
  check("ramp 1 skip", get(&c, "ss_skip"), 0);
  check("ramp 1 state", get(&c, "state"), REF_LOOP_SS);
  check("close sample dropped", ref_comp_sample(&c, 71, 0, 0, 1), 0);
  check("drop count", get(&c, "drops"), 1);
  ref_comp_sample(&c, 72, 0, 0, 1);
  check("ramp 2 duty", get(&c, "duty"), 2048);
  check("ramp 2 skip", get(&c, "ss_skip"), 1);
  ref_comp_sample(&c, 96, 3, 192, 1);
  check("ramp 3 duty", get(&c, "duty"), 3072);
  ref_comp_sample(&c, 120, -1, -64, 1);
  check("ramp 4 duty", get(&c, "duty"), 4096);
  check("closed", get(&c, "state"), REF_LOOP_CLOSED);
  check("updates", get(&c, "updates"), 6);

  // commit to the active bank waits for the next update, then re-initializes
  ref_comp_commit(&c, 121, 0, &k);
  check("commit pending", get(&c, "pending"), 1);
  ref_comp_sample(&c, 144, -2, -128, 1);
  check("old bank u", get(&c, "u"), 0);
  check("old bank duty", get(&c, "duty"), 4096);
  check("reinit", get(&c, "reinit"), 1);
  check("reinit I", get(&c, "i_after"), -256);
  ref_comp_sample(&c, 168, -2, -128, 1);
  check("steady P", get(&c, "p"), 256);
  check("steady I", get(&c, "i"), -128);
  check("steady u", get(&c, "u"), 128);
  check("steady duty", get(&c, "duty"), 4096);

  // clamp high freezes a positive increment
  ref_comp_sample(&c, 192, -20, -1280, 1);
  check("clamp u", get(&c, "u"), 3712);
  check("clamp duty", get(&c, "duty"), 4096);
  ref_comp_sample(&c, 216, -20, -1280, 1);
  check("frozen I", get(&c, "i"), 1152);

  // rail stop empties the loop in the next cycle
  ref_comp_rail(&c, 217, 0);
  check("off state", get(&c, "state"), REF_LOOP_OFF);
  ref_comp_sample(&c, 240, -20, -1280, 1);
  check("off duty again", get(&c, "duty"), 0);
  check("off I", get(&c, "i"), 0);
}

static void test_comp_fast_droop_bank(void)
{
  ref_comp_t     c;
  ref_comp_cfg_t cfg;
  ref_coef_t     k0 = {4096, 0, 0, 0, 0, 0, 0};
  ref_coef_t     k1 = {0, 4096, 0, 0, 0, 0, 4096};
  int64_t        t = 0;
  int            n;

  comp_start(&c, 0xFFFF);
  cfg = c.cfg;
  cfg.fp_entry   = 1000;
  cfg.fp_exit    = 100;
  cfg.fp_max_on  = 2;
  cfg.fp_holdoff = 1;
  ref_comp_cfg(&c, &cfg);
  ref_comp_commit(&c, 0, 0, &k0);
  ref_comp_commit(&c, 0, 1, &k1);
  ref_comp_rail(&c, 0, 1);
  ref_comp_ff(&c, 0, 1, 1048576, 0);
  for (n = 0; n < 4; n++) ref_comp_sample(&c, t += 24, -1, -64, 1);
  check("fp closed", get(&c, "state"), REF_LOOP_CLOSED);

  ref_comp_sample(&c, t += 24, -20, -1280, 1);
  check("fp enters", get(&c, "fast"), 1);
  check("fp frozen", get(&c, "i"), 0);
  ref_comp_sample(&c, t += 24, -20, -1280, 1);
  check("fp still active", get(&c, "fast"), 1);
  ref_comp_sample(&c, t += 24, -20, -1280, 1);
  check("fp count out", get(&c, "fast"), 0);
  check("fp holdoff", get(&c, "fp_state"), REF_FP_HOLDOFF);
  check("fp integrates in holdoff", get(&c, "i"), 1280);
  ref_comp_sample(&c, t += 24, -20, -1280, 1);
  check("fp idle", get(&c, "fp_state"), REF_FP_IDLE);
  ref_comp_sample(&c, t += 24, -20, -1280, 1);
  check("fp again", get(&c, "fast"), 1);
  ref_comp_sample(&c, t += 24, 0, 0, 1);
  check("fp exit on e", get(&c, "fp_state"), REF_FP_HOLDOFF);

  // droop lands four cycles after the current strobe
  ref_comp_itot(&c, t + 20, 6400, 1024, 1);
  ref_comp_sample(&c, t += 23, 0, 0, 1);
  check("droop too early", get(&c, "e"), 0);
  ref_comp_sample(&c, t += 24, 0, 0, 1);
  check("droop used", get(&c, "droop"), 12800);
  check("droop e", get(&c, "e"), -12800);

  // bank change: update with bank 0 then re-init from bank 1
  ref_comp_bank(&c, t + 1, 1);
  ref_comp_sample(&c, t += 24, 0, -1200, 1);
  check("bank e", get(&c, "e"), -11600);
  check("bank old I", get(&c, "i"), -21840);
  check("bank old u", get(&c, "u"), -21840);
  check("bank reinit I", get(&c, "i_after"), -10240);
  check("bank active", get(&c, "bank"), 1);
  ref_comp_sample(&c, t += 24, 0, -1200, 1);
  check("bank steady P", get(&c, "p"), -11600);
  check("bank steady I", get(&c, "i"), -10240);
  check("bank steady u", get(&c, "u"), -21840);
}

// =============================================================================
// Plant
// =============================================================================
static void test_plant(void)
{
  plant_t p, q;
  int     n, found, strobes = 0, cycles_to_ready = -1;
  double  il;

  plant_init(&p, 5);
  plant_set(&p, "verr_noise", 0);
  plant_set(&p, "vin_noise", 0);
  plant_set(&p, "imon_noise", 0);

  // wake latency: 10 us is 3600 cycles from the enable rise
  for (n = 1; n <= 4000 && cycles_to_ready < 0; n++) {
    plant_step(&p, 0, 0x01);
    if (plant_ready(&p) & 1) cycles_to_ready = n;
  }
  check("wake latency cycles", cycles_to_ready, 3600);
  check("other stages not ready", plant_ready(&p) & 0xFE, 0);

  // converters at 0 V and 0 A: error clipped, Vin 12 V, IMON at mid code
  for (n = 0; n < 360; n++) {
    plant_step(&p, 0, 0x01);
    strobes += p.verr_valid;
    if (p.vin_valid) check("vin code", p.vin_data, 2400);
    if (p.imon_valid & 1) check("imon zero", p.imon_data[0], 2048);
  }
  check("error strobes per 360 cycles", strobes, 10);
  check("error code clipped", p.verr_data, -512);

  // HIGH from 0 A: Vin x dt / L per cycle, 12 / 360e6 / 100e-9 = 0.3333 A
  plant_step(&p, 2, 0x01);
  check("one HIGH cycle in mA", (int64_t)floor(plant_get(&p, "il0", &found) * 1000 + 0.5), 333);
  for (n = 0; n < 99 || !(p.imon_valid & 1); n++) plant_step(&p, 2, 0x01);
  il = plant_get(&p, "il0", &found);
  check("IMON code at the inductor current", p.imon_data[0], (int64_t)floor(2048.5 + 16 * il));

  // TRI: the body diode takes the current down and holds it at zero
  for (n = 0; n < 20000; n++) plant_step(&p, 0, 0x01);
  check("diode stops at zero", plant_get(&p, "il0", &found) == 0.0, 1);
  check("ipk holds the peak", plant_get(&p, "ipk0", &found) >= il, 1);
  check("ready holds after the enable falls", (plant_step(&p, 0, 0), plant_ready(&p)) & 1, 1);
  for (n = 0; n < 180; n++) plant_step(&p, 0, 0);
  check("ready falls", plant_ready(&p) & 1, 0);

  // same seed, same noise
  plant_init(&p, 9);
  plant_init(&q, 9);
  for (n = 0; n < 5000; n++) {
    plant_step(&p, 0x5555, 0xFF);
    plant_step(&q, 0x5555, 0xFF);
  }
  check("seeded noise repeats", p.verr_data == q.verr_data && p.imon_data[3] == q.imon_data[3], 1);
  check("unknown name refused", plant_set(&p, "nonsense", 1.0), 0);
}

int main(void)
{
  test_sense();
  test_divider();
  test_dpwm();
  test_phase();
  test_comp_soft_start();
  test_comp_fast_droop_bank();
  test_plant();
  printf("%ld passed, %ld failed\n", passed, failed);
  return failed != 0;
}
