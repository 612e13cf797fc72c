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

  // Droop filter: k = 0 passes the current, k = 2 moves a quarter of the way
  {
    int64_t xf = 0, d;
    int     n, settled = -1;

    check("filter k0", ref_droop_filter(&xf, 6400, 1024, 1), 12800);
    check("filter k0 state", xf, 6400 << 11);
    xf = 0;
    check("filter k2 first", ref_droop_filter(&xf, 6400, (2 << 16) | 1024, 1), 3200);
    check("filter k2 state", xf, 1600 << 11);
    check("filter k2 second", ref_droop_filter(&xf, 6400, (2 << 16) | 1024, 1), 5600);
    check("filter k2 off input decays", ref_droop_filter(&xf, 6400, (2 << 16) | 1024, 0), 4200);

    // from below the state stops short of x << 11 by less than half an LSB of
    // ifl, so a held current gives the unfiltered droop exactly
    xf = 0;
    for (n = 0; n < 20000; n++) {
      d = ref_droop_filter(&xf, 12345, (10 << 16) | 205, 1);
      if (settled < 0 && d == ref_droop(12345, 205, 1)) settled = n;
    }
    check("filter k10 reaches the unfiltered droop", d, ref_droop(12345, 205, 1));
    check("filter k10 state short of the input", (12345 << 11) - xf < 1024, 1);
    check("filter k10 settles", settled > 0, 1);

    // from above it reaches x << 11 exactly
    for (n = 0; n < 40000; n++) ref_droop_filter(&xf, 100, (10 << 16) | 205, 1);
    check("filter k10 from above exact", xf, 100 << 11);
    xf = 5 << 11;
    check("filter negative current", ref_droop_filter(&xf, -6400, 1024, 1), 0);
    xf = 0;
    check("filter cap", ref_droop_filter(&xf, 524287, 65535, 1), 131071);
  }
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
  check("on short, empty carry", ref_oncount(1000, 360, 0, 11, 18, 0, &acc, &skipped), 0);
  check("on short skipped in forced conduction", skipped, 1);
  check("on short acc", acc, 32320);
  ref_oncount(1000, 360, 0, 11, 18, 1, &acc, &skipped);
  check("on skip", skipped, 1);
  check("on skip acc", acc, 32320);
  check("on max", ref_oncount(65535, 360, 0, 11, 18, 0, &acc, &skipped), 342);
  check("on max acc", acc, 65176);
  check("on negative", ref_oncount(-5, 360, 0, 11, 18, 0, &acc, &skipped), 0);
  check("on negative skipped", skipped, 1);
}

// Short-pulse carry at P = 360, MIN_ON 11, MIN_OFF 18. dp 1000 gives
// prod 360000, an on-count of 5 and a fraction of 32320.
static void test_dpwm_carry(void)
{
  ref_pulse_t r;

  r = ref_pulse(1000, 360, 0, 0, 0, 0, 11, 18, 0, 0, 0);
  check("collect row", r.row, REF_ROW_COLLECT);
  check("collect skipped", r.skipped, 1);
  check("collect carry", r.carry, 5);
  check("collect acc", r.acc, 32320);
  r = ref_pulse(1000, 360, 0, 0, r.acc, r.carry, 11, 18, 0, 0, 0);
  check("collect again", r.carry, 10);
  check("collect again acc", r.acc, 64640);
  r = ref_pulse(1000, 360, 0, 0, r.acc, r.carry, 11, 18, 0, 0, 0);
  check("carried row", r.row, REF_ROW_CARRIED);
  check("carried pulse is MIN_ON", r.on, 11);
  check("carried remainder", r.carry, 5);
  check("carried dither acc", r.acc, 31424);

  r = ref_pulse(4096, 360, 0, 0, 0, 7, 11, 18, 0, 0, 0);
  check("full row", r.row, REF_ROW_FULL);
  check("full pulse", r.on, 22);
  check("full keeps carry", r.carry, 7);

  r = ref_pulse(4096, 360, 0, 0, 0, 9, 11, 18, 0, 0, 1);
  check("output rule row", r.row, REF_ROW_OUTPUT);
  check("output rule skips a full pulse", r.skipped, 1);
  check("output rule clears carry", r.carry, 0);
  check("output rule advances acc", r.acc, 32768);
  r = ref_pulse(1000, 360, 0, 0, 0, 9, 11, 18, 0, 0, 1);
  check("output rule over a due carry", r.skipped, 1);

  r = ref_pulse(4096, 360, 0, 0, 0, 9, 11, 18, 1, 0, 1);
  check("hold first", r.row, REF_ROW_OC_HOLD);
  check("hold keeps carry", r.carry, 9);
  r = ref_pulse(4096, 360, 0, 0, 0, 9, 11, 18, 0, 1, 1);
  check("open skip before output rule", r.row, REF_ROW_OPEN_SKIP);
  check("open skip keeps carry", r.carry, 9);

  // The rows hold in forced conduction too: 1000 x 360 is 5 counts, carried
  // with 9 to one MIN_ON pulse and 3 left; nothing raises a short on-count
  r = ref_pulse(1000, 360, 0, 0, 0, 9, 11, 18, 0, 0, 0);
  check("carry row in any mode", r.row, REF_ROW_CARRIED);
  check("carry pulse in any mode", r.on, 11);
  check("carry remainder in any mode", r.carry, 3);
  r = ref_pulse(1000, 360, 0, 0, 0, 0, 11, 18, 0, 0, 0);
  check("short on-count not raised", r.skipped, 1);

  // Ramp step added to the product: 4096 x 360 = 22.5 counts, + 3 counts
  r = ref_pulse(4096, 360, 0, 196608, 0, 0, 11, 18, 0, 0, 0);
  check("step adds counts", r.on, 25);
  check("step keeps the fraction", r.acc, 32768);
  r = ref_pulse(4096, 360, 0, -196608, 0, 0, 11, 18, 0, 0, 0);
  check("step removes counts", r.on, 19);
  r = ref_pulse(100, 360, 0, -100000, 0, 4, 11, 18, 0, 0, 0);
  check("step cut at zero, row", r.row, REF_ROW_COLLECT);
  check("step cut at zero, carry", r.carry, 4);
  check("step cut at zero, acc", r.acc, 0);

  // First start of a joining phase: 4097 x 360 = 1474920 halves to 737460,
  // 11 counts and a fraction of 16564, plus one count of step
  r = ref_pulse(4097, 360, 1, 0, 0, 0, 11, 18, 0, 0, 0);
  check("halved first start", r.on, 11);
  check("halved first start fraction", r.acc, 16564);
  r = ref_pulse(4097, 360, 1, 65536, 0, 0, 11, 18, 0, 0, 0);
  check("halved first start with step", r.on, 12);

  r = ref_pulse(1000, 360, 0, 0, 0, 9, 11, 352, 0, 0, 0);
  check("carried pulse limited by MIN_OFF", r.on, 8);

  // Ramp steps at 120 A over 8 phases: q = 15 A (960), R_OUT = 384 q (1/8 of
  // the share at 3 counts per ampere), R_IN = (3511 q + 4) >> 3 (1/7 of it)
  {
    ref_ramp_t m = ref_ramp_steps(7680, 8);
    check("ramp share", m.q, 960);
    check("ramp out step", m.r_out, 368640);
    check("ramp in step", m.r_in, 421320);
    m = ref_ramp_steps(7680, 0);
    check("ramp no phase", m.q + m.r_out + m.r_in, 0);
    m = ref_ramp_steps(-64, 4);
    check("ramp negative current", m.q, 0);
    m = ref_ramp_steps(524287, 1);
    check("ramp out step limit", m.r_out, 4194303);
    check("ramp in step limit", m.r_in, 4194303);
    check("ramp ON step, one out over 7", ref_ramp_on(1, 368640, 0, 421320, 7), 52661);
    check("ramp ON step, one out two in over 6", ref_ramp_on(1, 368640, 2, 421320, 6), -79002);
    check("ramp ON step, no ON phase", ref_ramp_on(1, 368640, 0, 0, 0), 0);
  }

  check("rule with every phase in DCM",
        ref_output_rule(1, REF_LOOP_CLOSED, 1, 0, 0x0F, 0x0F), 1);
  check("rule off with one phase in CCM",
        ref_output_rule(1, REF_LOOP_CLOSED, 1, 0, 0x0F, 0x07), 0);
  check("rule ignores phases outside the set",
        ref_output_rule(1, REF_LOOP_SS_CLOSED, 1, 0, 0x03, 0x83), 1);
  check("RAMP_IN exempt", ref_output_rule(1, REF_LOOP_CLOSED, 1, 1, 0x0F, 0x0F), 0);
  check("no rule in SS_OPEN", ref_output_rule(1, REF_LOOP_SS_OPEN, 1, 0, 0x0F, 0x0F), 0);
  check("no rule outside skip mode", ref_output_rule(0, REF_LOOP_CLOSED, 1, 0, 0x0F, 0x0F), 0);
  check("no rule without the flag", ref_output_rule(1, REF_LOOP_CLOSED, 0, 0, 0x0F, 0x0F), 0);
}

// Duty sweep through MIN_ON in diode emulation. The charge of a pulse in DCM
// grows with the square of its width, so the charge of 1000 periods must
// never fall as dp rises.
static void test_dpwm_carry_sweep(void)
{
  double       prev = -1.0, charge;
  int          falls = 0, pulses_below = 0;
  int64_t      dp, acc, carry, n;
  ref_pulse_t  r;

  for (dp = 0; dp <= 4000; dp += 8) {
    acc    = 0;
    carry  = 0;
    charge = 0.0;
    for (n = 0; n < 1000; n++) {
      r     = ref_pulse(dp, 360, 0, 0, acc, carry, 11, 18, 0, 0, 0);
      acc   = r.acc;
      carry = r.carry;
      if (!r.skipped) {
        charge += (double)(r.on * r.on);
        if (r.on < 11) pulses_below++;
      }
    }
    if (charge < prev) falls++;
    prev = charge;
  }
  check("sweep charge never falls", falls, 0);
  check("sweep no pulse below MIN_ON", pulses_below, 0);

  // The on-counts delivered over 1000 periods equal the commanded counts to
  // within the carry left over (below MIN_ON) and one dither count, down to a
  // duty of zero, so no floor sits under the duty
  {
    int64_t delivered, commanded, off_by = 0;
    for (dp = 0; dp <= 4000; dp += 8) {
      acc       = 0;
      carry     = 0;
      delivered = 0;
      for (n = 0; n < 1000; n++) {
        r     = ref_pulse(dp, 360, 0, 0, acc, carry, 11, 18, 0, 0, 0);
        acc   = r.acc;
        carry = r.carry;
        if (!r.skipped) delivered += r.on;
      }
      commanded = (dp * 360 * 1000) >> 16;
      if (delivered + carry < commanded || delivered + carry > commanded + 1) off_by++;
    }
    check("sweep delivered counts equal the commanded counts", off_by, 0);
  }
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

#define RV_9600 2863312
#define FF_16TH 1048576

static void comp_start(ref_comp_t *c, int64_t duty_max, int64_t step)
{
  ref_comp_cfg_t cfg;

  ref_comp_reset(c);
  memset(&cfg, 0, sizeof(cfg));
  cfg.duty_max   = duty_max;
  cfg.ss_step    = step;
  cfg.vref       = 9600;
  cfg.fp_entry   = 0xFFFF;
  cfg.fp_slope   = 0xFFFF;
  cfg.fp_max_on  = 64;
  cfg.fp_holdoff = 64;
  cfg.settle_band  = REF_SETTLE_BAND;
  cfg.settle_count = REF_SETTLE_COUNT;
  cfg.skip_margin  = REF_SKIP_MARGIN;
  ref_comp_cfg(c, &cfg);
}

// Rail up, FF of 1/16 and the reciprocal of 0.75 V
static void comp_ready(ref_comp_t *c, int64_t cycle)
{
  ref_comp_rail(c, cycle, 1);
  ref_comp_ff(c, cycle, 1, FF_16TH, 0);
  ref_comp_rv(c, cycle, 1, RV_9600, 1);
}

// Loop placed in a state directly, for the cases that start mid-run
static void comp_force(ref_comp_t *c, int state, int64_t integ)
{
  c->state = state;
  c->integ = integ;
  c->ff    = FF_16TH;
  c->rv    = RV_9600;
  c->rv_ok = 1;
}

// =============================================================================
// Compensator: soft start
// =============================================================================
static void test_comp_open_ramp(void)
{
  ref_comp_t c;
  int64_t    t = 0;

  comp_start(&c, 0x4000, 16384);
  check("off update", ref_comp_sample(&c, t, 0, 0, 1, 0), 1);
  check("off duty", get(&c, "duty"), 0);
  ref_comp_rail(&c, t + 1, 1);
  check("wait after rail", get(&c, "state"), REF_LOOP_WAIT);
  ref_comp_sample(&c, t += 24, -10, -640, 1, 0);
  check("wait without ff", get(&c, "state"), REF_LOOP_WAIT);
  check("wait e", get(&c, "e"), 640);
  ref_comp_ff(&c, t + 1, 1, FF_16TH, 0);
  ref_comp_sample(&c, t += 24, -10, -640, 1, 0);
  check("wait without rv", get(&c, "state"), REF_LOOP_WAIT);
  check("wait duty", get(&c, "duty"), 0);
  ref_comp_rv(&c, t + 1, 1, RV_9600, 1);
  ref_comp_sample(&c, t += 24, -10, -640, 0, 0);
  check("wait without phases", get(&c, "state"), REF_LOOP_WAIT);

  // below the window: ramp only, (2^20 * 16384 + 2^23) >> 24 = 1024
  check("ramp 1 accepted", ref_comp_sample(&c, t += 24, -512, -32768, 1, 0), 1);
  check("ramp 1 duty", get(&c, "duty"), 1024);
  check("ramp 1 skip", get(&c, "ss_skip"), 0);
  check("ramp 1 state", get(&c, "state"), REF_LOOP_SS_OPEN);
  check("ramp 1 u", get(&c, "u"), 0);
  check("close sample dropped", ref_comp_sample(&c, t + 23, 0, 0, 1, 0), 0);
  check("drop count", get(&c, "drops"), 1);

  // above the window: every pulse skipped
  ref_comp_sample(&c, t += 24, 511, 32704, 1, 0);
  check("ramp 2 duty", get(&c, "duty"), 2048);
  check("ramp 2 skip", get(&c, "ss_skip"), 1);
  check("ramp 2 state", get(&c, "state"), REF_LOOP_SS_OPEN);

  // in the window: um = rnd(-640 * 2863312, 16) = -27962 and uc = (49152 << 6) - 2^22
  // = -1048576, so I = -27962 << 12
  ref_comp_sample(&c, t += 24, -10, -640, 1, 0);
  check("hand-over", get(&c, "handover"), 1);
  check("hand-over duty", get(&c, "duty"), 3072);
  check("hand-over skip", get(&c, "ss_skip"), 0);
  check("hand-over u shown", get(&c, "u"), 0);
  check("hand-over I shown", get(&c, "i"), 0);
  check("hand-over um", get(&c, "um"), -27962);
  check("preset I", get(&c, "state_i"), -27962 * 4096);
  check("preset P", get(&c, "state_p1") | get(&c, "state_p2"), 0);
  check("preset e", get(&c, "state_e1") | get(&c, "state_e2"), 0);
  check("preset target", get(&c, "tgt"), 640);
  // (10 * 9600 * 16384 + 2^15) >> 16
  check("tstep", get(&c, "tstep"), 24000);
  check("closed ramp", get(&c, "state"), REF_LOOP_SS_CLOSED);
  check("updates", get(&c, "updates"), 7);

  // droop takes part in the target: -((-10 << 6) + 12800)
  comp_start(&c, 0x4000, 16384);
  ref_comp_itot(&c, 0, 6400, 1024, 1);
  comp_ready(&c, 0);
  ref_comp_sample(&c, 24, -10, -640, 1, 0);
  check("droop target", get(&c, "tgt"), -12160);
  check("droop e of the hand-over", get(&c, "e"), -12160);
}

static void test_comp_full_ramp(void)
{
  ref_comp_t c;
  int64_t    t = 0;
  int        n;

  // r reaches 1.0 below the window: uc = 0 beats um = rnd(-32768 * 2863312, 16)
  comp_start(&c, 0xFFFF, 16384);
  comp_ready(&c, t);
  for (n = 1; n <= 3; n++) {
    ref_comp_sample(&c, t += 24, -512, -32768, 1, 0);
    check("low ramp duty", get(&c, "duty"), 1024 * n);
    check("low ramp state", get(&c, "state"), REF_LOOP_SS_OPEN);
  }
  ref_comp_sample(&c, t += 24, -512, -32768, 1, 0);
  check("full ramp duty", get(&c, "duty"), 4096);
  check("full ramp um", get(&c, "um"), -1431656);
  check("full ramp hand-over", get(&c, "state"), REF_LOOP_SS_CLOSED);
  check("full ramp I", get(&c, "state_i"), 0);
  check("full ramp target", get(&c, "tgt"), 32768);

  // held above the window: the ramp stops at 1.0 and the loop stays open
  comp_start(&c, 0xFFFF, 16384);
  comp_ready(&c, t);
  for (n = 1; n <= 5; n++) ref_comp_sample(&c, t += 24, 511, 32704, 1, 0);
  check("held ramp", get(&c, "ramp"), 65536);
  check("held duty", get(&c, "duty"), 4096);
  check("held skip", get(&c, "ss_skip"), 1);
  check("held state", get(&c, "state"), REF_LOOP_SS_OPEN);

  // without a valid RV an in-window sample at or above zero does not hand over
  ref_comp_rv(&c, t, 0, 0, 0);
  ref_comp_sample(&c, t += 24, 5, 320, 1, 0);
  check("no rv, no hand-over", get(&c, "state"), REF_LOOP_SS_OPEN);
  ref_comp_sample(&c, t += 24, -5, -320, 1, 0);
  check("no rv, full ramp below zero", get(&c, "handover"), 1);

  // SS_STEP of zero acts as one: (10 * 20000 * 1 + 2^15) >> 16 = 3
  comp_start(&c, 0xFFFF, 0);
  c.cfg.vref = 20000;
  comp_ready(&c, t);
  ref_comp_sample(&c, t += 24, -512, -32768, 1, 0);
  check("zero step ramp", get(&c, "ramp"), 1);
  ref_comp_sample(&c, t += 24, -10, -640, 1, 0);
  check("zero step tstep", get(&c, "tstep"), 3);
}

static void test_comp_positive_handover(void)
{
  ref_comp_t c;
  int64_t    t = 0;

  // Vout above Vref: up = uc = (64 << 6) - 2^22, target above the setpoint
  comp_start(&c, 0xFFFF, 64);
  comp_ready(&c, t);
  ref_comp_sample(&c, t += 24, 100, 6400, 1, 0);
  check("high hand-over", get(&c, "handover"), 1);
  check("high hand-over duty", get(&c, "duty"), 4);
  check("high hand-over skip", get(&c, "ss_skip"), 1);
  check("high preset I", get(&c, "state_i"), (int64_t)-4190208 * 4096);
  check("high target", get(&c, "tgt"), -6400);
  check("high tstep", get(&c, "tstep"), 94);

  // lag = -(ed - tgt) = 0, so the target moves by 94
  ref_comp_sample(&c, t += 24, 100, 6400, 1, 0);
  check("high target moves", get(&c, "tgt"), -6306);
  check("high e", get(&c, "e"), -94);
  // the window holds -94 alone, inside 16 x SKIP_MARGIN
  check("closed ramp no flag one update above the target", get(&c, "ss_skip"), 0);

  // lag = -6306 + 8000 = 1694 > 1504 holds it
  ref_comp_sample(&c, t += 24, 125, 8000, 1, 0);
  check("high target holds", get(&c, "tgt"), -6306);
  check("high e held", get(&c, "e"), -1694);

  // an output falling faster than the ramp: lag = -1306
  ref_comp_sample(&c, t += 24, 78, 5000, 1, 0);
  check("high target follows", get(&c, "tgt"), -6212);
  check("high e follows", get(&c, "e"), 1212);

  // the band is 16 x tstep above 1024: (10 * 9600 * 1024 + 2^15) >> 16 = 1500
  comp_start(&c, 0xFFFF, 1024);
  comp_ready(&c, t);
  ref_comp_sample(&c, t += 24, 100, 6400, 1, 0);
  check("wide tstep", get(&c, "tstep"), 1500);
  ref_comp_sample(&c, t += 24, 475, 30400, 1, 0);
  check("wide band moves at lag 24000", get(&c, "tgt"), -4900);
  ref_comp_sample(&c, t += 24, 470, 30001, 1, 0);
  check("wide band holds at lag 25101", get(&c, "tgt"), -4900);
}

static void test_comp_closed_ramp(void)
{
  ref_comp_t c;
  ref_coef_t k = {4096, 4096, 0, 0, 0, 0, 4096};
  int64_t    t = 0;
  int64_t    hold[4] = {358, 264, 170, 76};
  int        n;

  comp_start(&c, 0x4000, 64);
  ref_comp_commit(&c, t, 0, &k);
  comp_ready(&c, t);

  // (2^20 * 64 + 2^23) >> 24 = 4, (10 * 9600 * 64 + 2^15) >> 16 = 94
  ref_comp_sample(&c, t += 24, -10, -640, 1, 0);
  check("ramp hand-over", get(&c, "handover"), 1);
  check("ramp hand-over duty", get(&c, "duty"), 4);
  check("ramp tstep", get(&c, "tstep"), 94);
  check("ramp preset I", get(&c, "state_i"), -114532352);

  // lag = 600 - 640: target 546, e 54, P = rnd(4096 * 54, 4) = 13824,
  // I = -114532352 + 4096 * 54, u = rnd(I + (P << 4), 12),
  // D = (2^20 * (2^22 - 27854) + 2^29) >> 30
  ref_comp_sample(&c, t += 24, -9, -600, 1, 0);
  check("step 1 target", get(&c, "tgt"), 546);
  check("step 1 e", get(&c, "e"), 54);
  check("step 1 ed", get(&c, "ed"), 600);
  check("step 1 P", get(&c, "p"), 13824);
  check("step 1 I", get(&c, "i"), -27908);
  check("step 1 u", get(&c, "u"), -27854);
  check("step 1 duty", get(&c, "duty"), 4069);
  check("step 1 state", get(&c, "state"), REF_LOOP_SS_CLOSED);

  // T holds the target and freezes the positive increment
  ref_comp_sample(&c, t += 24, -9, -600, 1, 1);
  check("trunc target", get(&c, "tgt"), 546);
  check("trunc I", get(&c, "i"), -27908);
  check("trunc u", get(&c, "u"), -27854);

  // lag = 2100 - 546 = 1554 above B = max(16 * 94, 1024) = 1504 holds it;
  // I += 4096 * 1554, u = -26354 + 1554
  ref_comp_sample(&c, t += 24, -33, -2100, 1, 0);
  check("lag target", get(&c, "tgt"), 546);
  check("lag e", get(&c, "e"), 1554);
  check("lag I", get(&c, "i"), -26354);
  check("lag u", get(&c, "u"), -24800);
  check("lag duty", get(&c, "duty"), 4072);

  // lag = -86 moves the target to 452
  ref_comp_sample(&c, t += 24, -7, -460, 1, 0);
  check("move target", get(&c, "tgt"), 452);
  check("move e", get(&c, "e"), 8);
  check("move I", get(&c, "i"), -26346);
  check("move u", get(&c, "u"), -26338);

  // output on the target
  for (n = 0; n < 4; n++) {
    ref_comp_sample(&c, t += 24, -1, -hold[n], 1, 0);
    check("follow target", get(&c, "tgt"), hold[n]);
    check("follow e", get(&c, "e"), 0);
    check("follow state", get(&c, "state"), REF_LOOP_SS_CLOSED);
  }

  // target reaches zero with |e| <= 1504: the last closed-ramp update, then
  // the release preset with um = rnd(-320 * 2863312, 16) = -13981 above u
  ref_comp_sample(&c, t += 24, -5, 0, 1, 0);
  check("last target", get(&c, "tgt"), 0);
  check("last u shown", get(&c, "u"), -26346);
  check("last I shown", get(&c, "i"), -26346);
  check("last duty", get(&c, "duty"), 4070);
  check("last state", get(&c, "state"), REF_LOOP_CLOSED);
  check("release", get(&c, "release"), 1);
  check("release um", get(&c, "um"), -13981);
  check("release I", get(&c, "state_i"), -13981 * 4096);
  check("release re-initializes", get(&c, "reinit"), 1);
  check("release P", get(&c, "state_p1") | get(&c, "state_p2"), 0);

  // D = (2^20 * (2^22 - 13981) + 2^29) >> 30
  ref_comp_sample(&c, t += 24, 0, 0, 1, 0);
  check("closed u", get(&c, "u"), -13981);
  check("closed I", get(&c, "i"), -13981);
  check("closed duty", get(&c, "duty"), 4082);

  // SKIP_EN keeps I at the last closed-ramp update
  comp_start(&c, 0x4000, 64);
  ref_comp_commit(&c, 0, 0, &k);
  comp_force(&c, REF_LOOP_SS_CLOSED, -112418816);
  c.tgt       = 76;
  c.tstep     = 94;
  c.cfg.skip_en = 1;
  ref_comp_sample(&c, 24, -5, 0, 1, 0);
  check("skip last state", get(&c, "state"), REF_LOOP_CLOSED);
  check("skip no release", get(&c, "release"), 0);
  check("skip re-initializes", get(&c, "reinit"), 1);
  check("skip I", get(&c, "state_i"), -112418816);

  // so does um at or below u: um = rnd(-640 * 2863312, 16) = -27962 < -27446.
  // The re-initialization then gives Ir = -27446 << 12 with e = 0, which drops
  // the five LSB of I below one LSB of u.
  comp_start(&c, 0x4000, 64);
  ref_comp_commit(&c, 0, 0, &k);
  comp_force(&c, REF_LOOP_SS_CLOSED, -112418811);
  c.tgt   = 76;
  c.tstep = 94;
  ref_comp_sample(&c, 24, -10, 0, 1, 0);
  check("low um last state", get(&c, "state"), REF_LOOP_CLOSED);
  check("low um u", get(&c, "u"), -27446);
  check("low um no release", get(&c, "release"), 0);
  check("low um I shown", get(&c, "i36"), -112418811);
  check("low um I", get(&c, "state_i"), -112418816);

  // T keeps the loop on the closed ramp, even with the target at zero
  comp_start(&c, 0x4000, 64);
  ref_comp_commit(&c, 0, 0, &k);
  comp_force(&c, REF_LOOP_SS_CLOSED, -112418816);
  c.tstep = 94;
  ref_comp_sample(&c, 24, -5, 0, 1, 1);
  check("trunc not last", get(&c, "state"), REF_LOOP_SS_CLOSED);
  check("trunc no release", get(&c, "release"), 0);
  check("trunc I kept", get(&c, "state_i"), -112418816);
  ref_comp_sample(&c, 48, -5, 0, 1, 0);
  check("last without trunc", get(&c, "state"), REF_LOOP_CLOSED);
}

// =============================================================================
// Compensator: freeze rules and fast path
// =============================================================================
static void test_comp_freeze(void)
{
  ref_comp_t c;
  ref_coef_t big = {4096, 8388607, 0, 0, 0, 0, 0};
  ref_coef_t ki  = {4096, 0, 0, 0, 0, 0, 0};
  int64_t    t   = 0;

  // P saturates at 2^31 - 1, so u sits at its positive limit with
  // Draw = (2^20 * 12582911 + 2^29) >> 30 = 12288 inside DUTY_MAX
  comp_start(&c, 0xFFFF, 64);
  ref_comp_commit(&c, t, 0, &big);
  comp_force(&c, REF_LOOP_CLOSED, 0);
  ref_comp_sample(&c, t += 24, -512, -60000, 1, 0);
  check("u limit P", get(&c, "p"), 2147483647);
  check("u limit u", get(&c, "u"), 8388607);
  check("u limit duty", get(&c, "duty"), 12288);
  check("u limit high", get(&c, "high"), 1);
  check("u limit I", get(&c, "i36"), 245760000);
  ref_comp_sample(&c, t += 24, -512, -60000, 1, 0);
  check("high freezes I", get(&c, "i36"), 245760000);

  // e = -1: P = rnd(-8388607, 4) = -524288, I = 245760000 - 4096,
  // u = (245755904 - 8388608) / 4096
  ref_comp_sample(&c, t += 24, 0, 1, 1, 0);
  check("high lets I fall", get(&c, "i36"), 245755904);
  check("high P", get(&c, "p"), -524288);
  check("high u", get(&c, "u"), 57951);
  check("high clears", get(&c, "high"), 0);

  // onepu = 0 is low even with DUTY_MIN = 0
  comp_start(&c, 0xFFFF, 64);
  ref_comp_commit(&c, t, 0, &ki);
  comp_force(&c, REF_LOOP_CLOSED, -((int64_t)1 << 34));
  ref_comp_sample(&c, t += 24, 0, 0, 1, 0);
  check("onepu zero u", get(&c, "u"), -4194304);
  check("onepu zero duty", get(&c, "duty"), 0);
  check("onepu zero low", get(&c, "low"), 1);
  ref_comp_sample(&c, t += 24, 0, 10, 1, 0);
  check("low freezes I", get(&c, "i36"), -((int64_t)1 << 34));
  ref_comp_sample(&c, t += 24, 0, -10, 1, 0);
  check("low lets I rise", get(&c, "i36"), -((int64_t)1 << 34) + 40960);
  check("low u", get(&c, "u"), -4194294);
  check("low clears", get(&c, "low"), 0);

  // Draw below DUTY_MIN
  c.cfg.duty_min = 5000;
  ref_comp_sample(&c, t += 24, 0, -10, 1, 0);
  check("duty min duty", get(&c, "duty"), 5000);
  check("duty min low", get(&c, "low"), 1);

  // T freezes a positive increment only
  comp_start(&c, 0xFFFF, 64);
  ref_comp_commit(&c, t, 0, &ki);
  comp_force(&c, REF_LOOP_CLOSED, 0);
  ref_comp_sample(&c, t += 24, 0, -100, 1, 1);
  check("trunc freezes", get(&c, "i36"), 0);
  check("trunc flag", get(&c, "trunc"), 1);
  ref_comp_sample(&c, t += 24, 0, 100, 1, 1);
  check("trunc lets I fall", get(&c, "i36"), -409600);
  ref_comp_sample(&c, t += 24, 0, -100, 1, 0);
  check("no trunc integrates", get(&c, "i36"), 0);

  // I saturates at s36
  comp_force(&c, REF_LOOP_CLOSED, ((int64_t)1 << 35) - 100);
  ref_comp_sample(&c, t += 24, 0, -100, 1, 0);
  check("I saturates", get(&c, "i36"), ((int64_t)1 << 35) - 1);
}

// Skip mode makes a Draw with no pulse left a low update. At PERIOD 360 and
// MIN_ON 11: 1820 * 360 = 655200 < 10 << 16 = 655360 <= 1821 * 360.
// With FF = 2^20, Draw n comes from onepu = 1024 n.
// Skip mode adds no low case, because the short-pulse carry delivers every
// on-count below MIN_ON. Draw 1820 at P = 360 is an on-count of 9.998.
static void test_comp_skip_low(void)
{
  ref_comp_t c;
  ref_coef_t ki = {4096, 0, 0, 0, 0, 0, 0};
  int64_t    u1820 = 1820 * 1024 - 4194304;
  int64_t    u_zero = 100 - 4194304;
  int64_t    u_neg = -4194304 - 10;

  comp_start(&c, 0xFFFF, 64);
  c.cfg.period  = 360;
  c.cfg.min_on  = 11;
  c.cfg.skip_en = 1;
  ref_comp_commit(&c, 0, 0, &ki);
  comp_force(&c, REF_LOOP_CLOSED, u1820 * 4096);
  ref_comp_sample(&c, 24, 0, 0, 1, 0);
  check("skip short duty", get(&c, "duty"), 1820);
  check("skip short not low", get(&c, "low"), 0);
  ref_comp_sample(&c, 48, 0, 10, 1, 0);
  check("skip short integrates down", get(&c, "i36"), u1820 * 4096 - 40960);

  // the closed ramp is in skip mode whatever SKIP_EN says
  c.cfg.skip_en = 0;
  comp_force(&c, REF_LOOP_SS_CLOSED, u1820 * 4096);
  c.tgt   = 5000;
  c.tstep = 94;
  ref_comp_sample(&c, 72, 0, -5000, 1, 0);
  check("ramp short not low", get(&c, "low"), 0);

  // Draw 0 with onepu above zero is not low, onepu of zero or less is
  c.cfg.skip_en = 1;
  c.tgt = 0;
  comp_force(&c, REF_LOOP_CLOSED, u_zero * 4096);
  ref_comp_sample(&c, 96, 0, 0, 1, 0);
  check("zero draw duty", get(&c, "duty"), 0);
  check("zero draw not low", get(&c, "low"), 0);
  comp_force(&c, REF_LOOP_CLOSED, u_neg * 4096);
  ref_comp_sample(&c, 120, 0, 0, 1, 0);
  check("negative onepu duty", get(&c, "duty"), 0);
  check("negative onepu low", get(&c, "low"), 1);

  // DUTY_MIN still clamps and flags low
  c.cfg.duty_min = 2000;
  comp_force(&c, REF_LOOP_CLOSED, u1820 * 4096);
  ref_comp_sample(&c, 144, 0, 0, 1, 0);
  check("DUTY_MIN duty", get(&c, "duty"), 2000);
  check("DUTY_MIN low", get(&c, "low"), 1);
}

// The last closed-ramp update re-initializes as a bank change does, with
// ki 4096, b0 4096, a1 -0.5 and g 6144 (Q2.22 scale of the DC gain).
// At tgt 76 a sample with err_filt 64 moves the target to zero, e = -64:
// P = rnd(4096 * -64, 4) = -16384, I = -110592000 - 262144 = -110854144,
// u = rnd(-110854144 - 262144, 12) = -27128, Draw 4070.
// Pdc = rnd(6144 * -64, 4) = -24576, Ir = (-27128 << 12) + 393216.
static void comp_last_setup(ref_comp_t *c, int skip_en, const ref_coef_t *k)
{
  ref_coef_t k1 = {4096, 4096, 0, 0, -2097152, 0, 2048};

  comp_start(c, 0x4000, 64);
  c->cfg.period  = 360;
  c->cfg.min_on  = 11;
  c->cfg.skip_en = skip_en;
  ref_comp_commit(c, 0, 0, k);
  ref_comp_commit(c, 0, 1, &k1);
  comp_force(c, REF_LOOP_SS_CLOSED, -110592000);
  c->tgt   = 76;
  c->tstep = 94;
}

static void test_comp_last_reinit(void)
{
  ref_comp_t c;
  ref_coef_t k  = {4096, 4096, 0, 0, -2097152, 0, 6144};
  ref_coef_t k2 = {4096, 4096, 0, 0, -2097152, 0, 1024};

  // SKIP_EN set: u' = u, I' = Ir = -110723072, P = -393216 >> 4
  comp_last_setup(&c, 1, &k);
  ref_comp_sample(&c, 24, 1, 64, 1, 0);
  check("last e", get(&c, "e"), -64);
  check("last P", get(&c, "p"), -16384);
  check("last u shown", get(&c, "u"), -27128);
  check("last I shown", get(&c, "i"), -27064);
  check("last duty", get(&c, "duty"), 4070);
  check("last state", get(&c, "state"), REF_LOOP_CLOSED);
  check("last no release", get(&c, "release"), 0);
  check("last reinit", get(&c, "reinit"), 1);
  check("last reinit I", get(&c, "state_i"), -110723072);
  check("last reinit P1", get(&c, "state_p1"), -24576);
  check("last reinit P2", get(&c, "state_p2"), -24576);
  check("last reinit e1", get(&c, "state_e1"), -64);
  check("last reinit e2", get(&c, "state_e2"), -64);
  check("last u after", get(&c, "u_after"), -27128);

  // next update, e = -64: P = -16384 - rnd(-2097152 * -24576, 22) = -28672,
  // I = -110723072 - 262144, u = rnd(-110985216 - 458752, 12) = -27208.
  // Without the re-initialization u would be -27224.
  ref_comp_sample(&c, 48, 1, 64, 1, 0);
  check("after last P", get(&c, "p"), -28672);
  check("after last I", get(&c, "i36"), -110985216);
  check("after last u", get(&c, "u"), -27208);

  // SKIP_EN clear and um = rnd(64 * 2863312, 16) = 2796 above u: the
  // release I = (2796 << 12) + (16384 << 4) = 11714560 is replaced by
  // Ir = (2796 << 12) + 393216 = 11845632, P = -24576
  comp_last_setup(&c, 0, &k);
  ref_comp_sample(&c, 24, 1, 64, 1, 0);
  check("release last u shown", get(&c, "u"), -27128);
  check("release last um", get(&c, "um"), 2796);
  check("release last", get(&c, "release"), 1);
  check("release last reinit", get(&c, "reinit"), 1);
  check("release last u after", get(&c, "u_after"), 2796);
  check("release last I", get(&c, "state_i"), 11845632);
  check("release last P", get(&c, "state_p1"), -24576);
  check("release last P2", get(&c, "state_p2"), -24576);

  // a low last update keeps I at least I[n]: I0 = -2341000 << 12, e = 320,
  // I = I0 + 1310720 = -9587425280, u = rnd(I + (81920 << 4), 12) = -2340360,
  // Draw 1810 below DUTY_MIN 2000. Ir = (u << 12) - 1966080 is below I, so
  // I' = I and P = ((u << 12) - I) >> 4 = 81920.
  comp_last_setup(&c, 1, &k);
  c.cfg.duty_min = 2000;
  c.integ = (int64_t)-2341000 * 4096;
  ref_comp_sample(&c, 24, 5, -320, 1, 0);
  check("low last e", get(&c, "e"), 320);
  check("low last u", get(&c, "u"), -2340360);
  check("low last duty", get(&c, "duty"), 2000);
  check("low last low", get(&c, "low"), 1);
  check("low last state", get(&c, "state"), REF_LOOP_CLOSED);
  check("low last I", get(&c, "state_i"), INT64_C(-9587425280));
  check("low last P", get(&c, "state_p1"), 81920);

  // a bank change judged in SS_CLOSED meets the last update: one
  // re-initialization with g 2048 of bank 1 (loaded while OFF), Pdc = -8192,
  // Ir = (-27128 << 12) + 131072 = -110985216
  comp_last_setup(&c, 1, &k);
  ref_comp_bank(&c, 10, 1);
  check("bank waits for the boundary", get(&c, "bank"), 0);
  ref_comp_sample(&c, 24, 1, 64, 1, 0);
  check("bank last u shown", get(&c, "u"), -27128);
  check("bank last bank", get(&c, "bank"), 1);
  check("bank last state", get(&c, "state"), REF_LOOP_CLOSED);
  check("bank last I", get(&c, "state_i"), -110985216);
  check("bank last P", get(&c, "state_p1"), -8192);
  check("bank last pending", get(&c, "bank_pending"), 0);

  // and with a commit to the new bank at the same boundary, g 1024:
  // Pdc = -4096, Ir = (-27128 << 12) + 65536 = -111050752
  comp_last_setup(&c, 1, &k);
  ref_comp_bank(&c, 10, 1);
  ref_comp_commit(&c, 12, 1, &k2);
  check("commit waits for the boundary", get(&c, "pending"), 1);
  ref_comp_sample(&c, 24, 1, 64, 1, 0);
  check("commit last g", get(&c, "g"), 1024);
  check("commit last I", get(&c, "state_i"), -111050752);
  check("commit last P", get(&c, "state_p1"), -4096);
  check("commit last pending", get(&c, "pending"), 0);
}

// The last closed-ramp update allows e from -64 up to B = max(16 x tstep, 1024)
static void test_comp_ramp_end(void)
{
  ref_comp_t c;

  comp_start(&c, 0xFFFF, 1);
  comp_force(&c, REF_LOOP_SS_CLOSED, 0);
  c.tstep = 1;
  ref_comp_sample(&c, 24, -16, -1024, 1, 0);
  check("ramp end at 1024", get(&c, "state"), REF_LOOP_CLOSED);

  comp_start(&c, 0xFFFF, 1);
  comp_force(&c, REF_LOOP_SS_CLOSED, 0);
  c.tstep = 1;
  ref_comp_sample(&c, 24, 16, 1025, 1, 0);
  check("ramp goes on at -1025", get(&c, "state"), REF_LOOP_SS_CLOSED);

  comp_start(&c, 0xFFFF, 1);
  comp_force(&c, REF_LOOP_SS_CLOSED, 0);
  c.tstep = 80;
  ref_comp_sample(&c, 24, -20, -1280, 1, 0);
  check("ramp end at 16 tstep", get(&c, "state"), REF_LOOP_CLOSED);
  comp_force(&c, REF_LOOP_SS_CLOSED, 0);
  ref_comp_sample(&c, 48, -20, -1281, 1, 0);
  check("ramp goes on past 16 tstep", get(&c, "state"), REF_LOOP_SS_CLOSED);

  // output above the target: one raw code (64 LSB) at most
  comp_start(&c, 0xFFFF, 1);
  comp_force(&c, REF_LOOP_SS_CLOSED, 0);
  c.tstep = 1;
  ref_comp_sample(&c, 24, 1, 64, 1, 0);
  check("ramp end at -64 e", get(&c, "e"), -64);
  check("ramp end at -64", get(&c, "state"), REF_LOOP_CLOSED);

  // The end waits on the flag: S + 16 M <= 0 with M = SKIP_MARGIN 16 and
  // e <= 0. One sample of -65 ends the ramp, -256 alone holds it.
  comp_start(&c, 0xFFFF, 1);
  comp_force(&c, REF_LOOP_SS_CLOSED, 0);
  c.tstep = 1;
  ref_comp_sample(&c, 24, 1, 65, 1, 0);
  check("ramp end at -65, window inside the margin", get(&c, "state"), REF_LOOP_CLOSED);

  comp_start(&c, 0xFFFF, 1);
  comp_force(&c, REF_LOOP_SS_CLOSED, 0);
  c.tstep = 1;
  ref_comp_sample(&c, 24, 4, 256, 1, 0);
  check("ramp goes on at -256", get(&c, "state"), REF_LOOP_SS_CLOSED);
  check("ramp goes on at -256 flag", get(&c, "ss_skip"), 1);
  check("ramp goes on at -256 reinit", get(&c, "reinit"), 0);
  ref_comp_sample(&c, 48, 4, 255, 1, 0);
  check("ramp goes on, S -511", get(&c, "state"), REF_LOOP_SS_CLOSED);

  // back on the target the window mean still lies above the margin
  ref_comp_sample(&c, 72, 0, 0, 1, 0);
  check("window holds the ramp at e 0", get(&c, "state"), REF_LOOP_SS_CLOSED);
  check("window sum", get(&c, "window_sum"), -511);

  // the first sample below the target clears the flag and ends the ramp
  ref_comp_sample(&c, 96, -1, -64, 1, 0);
  check("ramp ends below the target", get(&c, "state"), REF_LOOP_CLOSED);
  check("flag clear below the target", get(&c, "ss_skip"), 0);

  // the target reaching zero from above the setpoint: tgt -94 + 94 = 0, e = -64 - 0
  comp_start(&c, 0xFFFF, 64);
  comp_force(&c, REF_LOOP_SS_CLOSED, 0);
  c.tgt   = -94;
  c.tstep = 94;
  ref_comp_sample(&c, 24, 1, 64, 1, 0);
  check("high ramp end target", get(&c, "tgt"), 0);
  check("high ramp end", get(&c, "state"), REF_LOOP_CLOSED);
  comp_force(&c, REF_LOOP_SS_CLOSED, 0);
  ref_comp_sample(&c, 48, 3, 200, 1, 0);
  check("high ramp goes on, S -264", get(&c, "state"), REF_LOOP_SS_CLOSED);
}

// o_ss_skip on the closed ramp and in CLOSED: the flag F of the 16-update
// window mean against M = SKIP_MARGIN + PT, with the newest e not below zero
static void test_comp_ramp_skip(void)
{
  ref_comp_t c;
  ref_coef_t k = {4096, 4096, 0, 0, 0, 0, 4096};
  int        n, first_set = -1;

  // CLOSED with SKIP_EN: e = -20 each update, S = -20 n, set once
  // -20 n + 16 x 16 <= 0, at the 13th update
  comp_start(&c, 0x4000, 64);
  ref_comp_commit(&c, 0, 0, &k);
  comp_force(&c, REF_LOOP_CLOSED, 0);
  c.cfg.skip_en = 1;
  for (n = 1; n <= 20; n++) {
    ref_comp_sample(&c, 24 * n, 0, 20, 1, 0);
    if (first_set < 0 && get(&c, "ss_skip")) first_set = n;
  }
  check("window flag at the 13th update", first_set, 13);
  check("window sum of the last 16", get(&c, "window_sum"), -320);

  // 17 updates of e = 0 after them: the mean falls and the flag clears at
  // the update where S = -20 x (16 - k) rises above -256, k = 4
  first_set = -1;
  for (n = 1; n <= 17; n++) {
    ref_comp_sample(&c, 24 * (20 + n), 0, 0, 1, 0);
    if (first_set < 0 && !get(&c, "ss_skip")) first_set = n;
  }
  check("window flag clears as the mean falls", first_set, 4);
  check("window empty of the old samples", get(&c, "window_sum"), 0);

  // SKIP_EN clear: the window runs and the flag is not shown
  c.cfg.skip_en = 0;
  ref_comp_sample(&c, 24 * 40, 16, 1024, 1, 0);
  check("no skip without SKIP_EN", get(&c, "ss_skip"), 0);
  check("window runs without SKIP_EN", get(&c, "window_sum"), -1024);
  check("flag formed without SKIP_EN", get(&c, "flag"), 1);

  // Pulse term: q 960 (15 A), P 900, SKIP_K 114 gives 1502, held from the
  // third cycle after the strobe
  ref_comp_share(&c, 1000, 960, 900, 114);
  ref_comp_sample(&c, 1002, 0, 0, 1, 0);
  check("pulse term not yet", get(&c, "margin"), 16);
  ref_comp_sample(&c, 1030, 0, 0, 1, 0);
  check("pulse term held", get(&c, "pulse_term"), 1502);
  check("margin with the pulse term", get(&c, "margin"), 1518);
  ref_comp_share(&c, 1040, 100000, 900, 255);
  ref_comp_sample(&c, 1060, 0, 0, 1, 0);
  check("pulse term of q limited to 65535", get(&c, "pulse_term"), 229496);

  // (65535 x 900 x 255) >> 16 = 229496 is the largest, u18

  // OFF clears the window and the pulse term, and a strobe in OFF is ignored
  ref_comp_rail(&c, 1070, 0);
  check("rail stop clears", get(&c, "ss_skip"), 0);
  check("OFF clears the window", get(&c, "window_sum"), 0);
  check("OFF clears the pulse term", get(&c, "pulse_term"), 0);
  ref_comp_share(&c, 1080, 960, 900, 114);
  ref_comp_sample(&c, 1090, 0, 0, 1, 0);
  check("no pulse term from a strobe in OFF", get(&c, "pulse_term"), 0);

  // Closed ramp: the flag is shown whatever SKIP_EN says, and the target
  // still moves. lag = 905 - 1000 moves the target to 906, e = -1
  comp_start(&c, 0x4000, 64);
  ref_comp_commit(&c, 0, 0, &k);
  comp_force(&c, REF_LOOP_SS_CLOSED, 0);
  c.tgt   = 1000;
  c.tstep = 94;
  ref_comp_sample(&c, 24, -14, -905, 1, 0);
  check("ramp skip target 906", get(&c, "tgt"), 906);
  check("ramp skip e -1", get(&c, "e"), -1);
  check("ramp no flag at e -1", get(&c, "ss_skip"), 0);

  // T holds the target, e = -2000 - 906, S = -2907
  ref_comp_sample(&c, 48, 31, 2000, 1, 1);
  check("ramp skip held target", get(&c, "tgt"), 906);
  check("ramp skip held e", get(&c, "e"), -2906);
  check("ramp flag with T", get(&c, "ss_skip"), 1);

  // the hand-over clears the window
  comp_start(&c, 0xFFFF, 64);
  comp_ready(&c, 0);
  c.window_sum = -5000;
  c.window[3]  = -5000;
  ref_comp_sample(&c, 24, -10, -640, 1, 0);
  check("hand-over clears the window", get(&c, "window_sum"), 0);
}

static void test_comp_timeout(void)
{
  ref_comp_t c;
  int64_t    t = 0;
  int        n, pulses = 0, at = -1;

  comp_start(&c, 0xFFFF, 64);
  c.cfg.ss_timeout = 1;
  ref_comp_sample(&c, t, 0, 0, 1, 0);
  comp_ready(&c, t);
  for (n = 1; n <= 300; n++) {
    ref_comp_sample(&c, t += 24, -512, -32768, 0, 0);
    if (get(&c, "ss_timeout")) {
      pulses++;
      at = n;
    }
  }
  check("timeout once", pulses, 1);
  check("timeout at 256", at, 256);

  // OFF clears the count
  ref_comp_rail(&c, t + 1, 0);
  ref_comp_rail(&c, t + 2, 1);
  for (n = 1, pulses = 0; n <= 255; n++) {
    ref_comp_sample(&c, t += 24, -512, -32768, 0, 0);
    pulses += (int)get(&c, "ss_timeout");
  }
  check("count restarts", pulses, 0);
  ref_comp_sample(&c, t += 24, -512, -32768, 0, 0);
  check("timeout after a restart", get(&c, "ss_timeout"), 1);

  // zero never times out
  comp_start(&c, 0xFFFF, 64);
  comp_ready(&c, 0);
  c.cfg.ss_timeout = 0;
  for (n = 1, pulses = 0; n <= 300; n++) {
    ref_comp_sample(&c, 24 * n, -512, -32768, 0, 0);
    pulses += (int)get(&c, "ss_timeout");
  }
  check("zero timeout", pulses, 0);

  // a loop that is CLOSED at the count does not time out
  comp_start(&c, 0xFFFF, 64);
  comp_ready(&c, 0);
  c.cfg.ss_timeout = 1;
  ref_comp_sample(&c, 24, -10, -640, 1, 0);
  check("timeout case hand-over", get(&c, "state"), REF_LOOP_SS_CLOSED);
  for (n = 2, pulses = 0; n <= 300; n++) {
    ref_comp_sample(&c, 24 * n, 0, 0, 1, 0);
    pulses += (int)get(&c, "ss_timeout");
  }
  check("closed loop no timeout", pulses, 0);
  check("closed loop state", get(&c, "state"), REF_LOOP_CLOSED);
}

// Timeout edges. Sample 1 leaves WAIT and hands over with tgt = 64; samples
// with ed 1600 hold the target (lag 1536 above B = 1504), and a sample with
// ed 64 moves it to zero with e = 64, the last closed-ramp update.
static int comp_hold_run(ref_comp_t *c, int holds, int64_t *t, int *at)
{
  int n, pulses = 0;

  ref_comp_sample(c, *t += 24, -1, -64, 1, 0);
  if (get(c, "ss_timeout")) pulses++;
  for (n = 2; n <= holds + 1; n++) {
    ref_comp_sample(c, *t += 24, -25, -1600, 1, 0);
    if (get(c, "ss_timeout")) {
      pulses++;
      *at = n;
    }
  }
  ref_comp_sample(c, *t += 24, -1, -64, 1, 0);
  if (get(c, "ss_timeout")) {
    pulses++;
    *at = holds + 2;
  }
  return pulses;
}

static void test_comp_timeout_edges(void)
{
  ref_comp_t c;
  int64_t    t = 0;
  int        n, pulses, at = -1;

  // the last closed-ramp update is sample 256 and times out
  comp_start(&c, 0xFFFF, 64);
  c.cfg.ss_timeout = 1;
  comp_ready(&c, t);
  pulses = comp_hold_run(&c, 254, &t, &at);
  check("last update tstep", get(&c, "tstep"), 94);
  check("last update is 256", get(&c, "ss_count"), 256);
  check("last update closes", get(&c, "state"), REF_LOOP_CLOSED);
  check("last update timeout", get(&c, "ss_timeout"), 1);
  check("last update pulses", pulses, 1);
  check("last update pulse at", at, 256);
  ref_comp_sample(&c, t += 24, 0, 0, 1, 0);
  check("closed after the pulse", get(&c, "ss_timeout"), 0);

  // closing at sample 255 leaves sample 256 in CLOSED, no timeout
  comp_start(&c, 0xFFFF, 64);
  c.cfg.ss_timeout = 1;
  comp_ready(&c, t);
  at = -1;
  pulses = comp_hold_run(&c, 253, &t, &at);
  check("early close state", get(&c, "state"), REF_LOOP_CLOSED);
  ref_comp_sample(&c, t += 24, 0, 0, 1, 0);
  pulses += (int)get(&c, "ss_timeout");
  check("early close no pulse", pulses, 0);

  // SS_TIMEOUT written below the count: the count goes past 256, no timeout
  comp_start(&c, 0xFFFF, 64);
  comp_ready(&c, t);
  for (n = 1, pulses = 0; n <= 300; n++) {
    if (n == 281) c.cfg.ss_timeout = 1;
    ref_comp_sample(&c, t += 24, -512, -32768, 0, 0);
    pulses += (int)get(&c, "ss_timeout");
  }
  check("late SS_TIMEOUT count", get(&c, "ss_count"), 300);
  check("late SS_TIMEOUT no pulse", pulses, 0);

  // and at the next soft start it counts from zero
  ref_comp_rail(&c, t + 1, 0);
  ref_comp_rail(&c, t + 2, 1);
  for (n = 1, pulses = 0, at = -1; n <= 300; n++) {
    ref_comp_sample(&c, t += 24, -512, -32768, 0, 0);
    if (get(&c, "ss_timeout")) {
      pulses++;
      at = n;
    }
  }
  check("next soft start pulse", pulses, 1);
  check("next soft start at 256", at, 256);

  // SS_TIMEOUT raised from 1 to 2 at count 200 moves the timeout to 512
  comp_start(&c, 0xFFFF, 64);
  c.cfg.ss_timeout = 1;
  comp_ready(&c, t);
  for (n = 1, pulses = 0, at = -1; n <= 600; n++) {
    if (n == 201) c.cfg.ss_timeout = 2;
    ref_comp_sample(&c, t += 24, -512, -32768, 0, 0);
    if (get(&c, "ss_timeout")) {
      pulses++;
      at = n;
    }
  }
  check("raised SS_TIMEOUT pulse", pulses, 1);
  check("raised SS_TIMEOUT at 512", at, 512);

  // a sample in the cycle the rail starts is taken in OFF and not counted
  comp_start(&c, 0xFFFF, 64);
  c.cfg.ss_timeout = 1;
  ref_comp_sample(&c, t += 24, -512, -32768, 0, 0);
  comp_ready(&c, t);
  check("OFF sample not counted", get(&c, "ss_count"), 0);
}

static void test_comp_fast_droop(void)
{
  ref_comp_t     c;
  ref_comp_cfg_t cfg;
  ref_coef_t     k0 = {4096, 0, 0, 0, 0, 0, 0};
  int64_t        t = 0;

  comp_start(&c, 0xFFFF, 64);
  cfg = c.cfg;
  cfg.fp_entry   = 1000;
  cfg.fp_exit    = 100;
  cfg.fp_max_on  = 2;
  cfg.fp_holdoff = 1;
  ref_comp_cfg(&c, &cfg);
  ref_comp_commit(&c, 0, 0, &k0);

  // not evaluated on the closed ramp
  comp_force(&c, REF_LOOP_SS_CLOSED, 0);
  c.tstep = 94;
  c.tgt   = 2000;
  ref_comp_sample(&c, t += 24, -60, -4000, 1, 0);
  check("ramp e over entry", get(&c, "e"), 2000);
  check("no fast on the ramp", get(&c, "fast"), 0);
  check("ramp integrates", get(&c, "i"), 2000);

  comp_force(&c, REF_LOOP_CLOSED, 0);
  c.e1 = 0;
  ref_comp_sample(&c, t += 24, -20, -1280, 1, 0);
  check("fp enters", get(&c, "fast"), 1);
  check("fp frozen", get(&c, "i"), 0);
  ref_comp_sample(&c, t += 24, -20, -1280, 1, 0);
  check("fp still active", get(&c, "fast"), 1);
  ref_comp_sample(&c, t += 24, -20, -1280, 1, 0);
  check("fp count out", get(&c, "fast"), 0);
  check("fp holdoff", get(&c, "fp_state"), REF_FP_HOLDOFF);
  check("fp integrates in holdoff", get(&c, "i"), 1280);
  ref_comp_sample(&c, t += 24, -20, -1280, 1, 0);
  check("fp idle", get(&c, "fp_state"), REF_FP_IDLE);
  ref_comp_sample(&c, t += 24, -20, -1280, 1, 0);
  check("fp again", get(&c, "fast"), 1);
  ref_comp_sample(&c, t += 24, 0, 0, 1, 0);
  check("fp exit on e", get(&c, "fp_state"), REF_FP_HOLDOFF);

  // droop lands four cycles after the current strobe
  ref_comp_itot(&c, t + 20, 6400, 1024, 1);
  ref_comp_sample(&c, t += 23, 0, 0, 1, 0);
  check("droop too early", get(&c, "e"), 0);
  ref_comp_sample(&c, t += 24, 0, 0, 1, 0);
  check("droop used", get(&c, "droop"), 12800);
  check("droop e", get(&c, "e"), -12800);
}

// =============================================================================
// Compensator: slope trigger and its settle count
// =============================================================================
static void slope_sample(ref_comp_t *c, int64_t *t, int64_t raw, int64_t e)
{
  ref_comp_sample(c, *t += 24, raw, -e, 1, 0);
}

static void test_comp_slope(void)
{
  ref_comp_t     c;
  ref_comp_cfg_t cfg;
  ref_coef_t     k0 = {0, 0, 0, 0, 0, 0, 0};
  int64_t        t = 0;
  int            n;

  comp_start(&c, 0xFFFF, 64);
  cfg = c.cfg;
  cfg.slope_en     = 1;
  cfg.fp_slope     = 192;
  cfg.fp_exit      = -32768;
  cfg.fp_max_on    = 1;
  cfg.fp_holdoff   = 2;
  cfg.settle_band  = 256;
  cfg.settle_count = 3;
  ref_comp_cfg(&c, &cfg);
  ref_comp_commit(&c, 0, 0, &k0);

  // held at zero off the closed loop
  comp_force(&c, REF_LOOP_SS_CLOSED, 0);
  c.tstep = 94;
  c.tgt   = 5000;
  for (n = 0; n < 4; n++) ref_comp_sample(&c, t += 24, 0, -5000, 1, 0);
  check("no count on the ramp", get(&c, "settle"), 0);

  // a step before the count is full does not trip
  comp_force(&c, REF_LOOP_CLOSED, 0);
  c.tgt = 0;
  slope_sample(&c, &t, 0, 0);
  check("count starts", get(&c, "settle"), 1);
  slope_sample(&c, &t, -4, 0);
  check("slope in e units", get(&c, "slope"), 256);
  check("not armed after one", get(&c, "armed"), 0);
  check("no entry unarmed", get(&c, "fast"), 0);
  slope_sample(&c, &t, -4, 0);
  check("count three", get(&c, "settle"), 3);

  // armed by the updates before, a steep fall trips
  slope_sample(&c, &t, -8, 200);
  check("armed at the count", get(&c, "armed"), 1);
  check("slope entry", get(&c, "fast"), 1);
  check("entry keeps counting", get(&c, "settle"), 4);
  slope_sample(&c, &t, -8, 0);
  check("holdoff after one", get(&c, "fp_state"), REF_FP_HOLDOFF);
  check("holdoff keeps counting", get(&c, "settle"), 5);
  slope_sample(&c, &t, -8, 0);
  slope_sample(&c, &t, -8, 0);
  check("idle again", get(&c, "fp_state"), REF_FP_IDLE);

  // equal to FP_SLOPE does not trip, one code more does
  slope_sample(&c, &t, -11, 0);
  check("three codes is not over", get(&c, "fast"), 0);
  slope_sample(&c, &t, -15, 0);
  check("four codes trip", get(&c, "fast"), 1);
  for (n = 0; n < 3; n++) slope_sample(&c, &t, -15, 0);
  check("idle before the band cases", get(&c, "fp_state"), REF_FP_IDLE);

  // an overshoot past the band disarms for SETTLE_COUNT updates
  slope_sample(&c, &t, 8, -257);
  check("overshoot clears", get(&c, "settle"), 0);
  slope_sample(&c, &t, 0, -256);
  check("lower edge counts", get(&c, "settle"), 1);
  slope_sample(&c, &t, -8, 256);
  check("upper edge counts", get(&c, "settle"), 2);
  check("disarmed after overshoot", get(&c, "fast"), 0);
  slope_sample(&c, &t, -8, 257);
  check("low output clears", get(&c, "settle"), 0);

  // e jumps inside the band with a steady raw sample: no slope
  for (n = 0; n < 3; n++) slope_sample(&c, &t, 0, 0);
  slope_sample(&c, &t, 0, 250);
  check("filtered jump is no slope", get(&c, "slope"), 0);
  check("no entry on e alone", get(&c, "fast"), 0);

  // SLOPE_EN clear still counts
  cfg.slope_en = 0;
  ref_comp_cfg(&c, &cfg);
  slope_sample(&c, &t, -20, 0);
  check("slope off", get(&c, "fast"), 0);
  check("count without SLOPE_EN", get(&c, "settle"), 5);
  for (n = 0; n < 300; n++) slope_sample(&c, &t, 0, 0);
  check("count saturates", get(&c, "settle"), 255);

  // level trigger armed whatever the count
  cfg.fp_entry = 1000;
  ref_comp_cfg(&c, &cfg);
  slope_sample(&c, &t, 0, 2000);
  check("level entry", get(&c, "fast"), 1);
  check("level step clears the count", get(&c, "settle"), 0);

  // rail stop clears
  for (n = 0; n < 4; n++) slope_sample(&c, &t, 0, 0);
  ref_comp_rail(&c, t += 24, 0);
  check("rail stop clears", get(&c, "settle"), 0);
}

// =============================================================================
// Compensator: divider reciprocal and its timing
// =============================================================================
static void test_comp_rv(void)
{
  ref_comp_t c;

  check("rcp 0.75 V", ref_rcp(9600), RV_9600);
  check("rcp lowest", ref_rcp(1639), 16771074);
  check("rcp overflow", ref_rcp(1638), -1);
  check("rcp zero", ref_rcp(0), -1);

  // the valid flag rises the cycle after the first RV, so its strobe cycle still waits
  comp_start(&c, 0xFFFF, 64);
  ref_comp_rail(&c, 0, 1);
  ref_comp_ff(&c, 0, 1, FF_16TH, 0);
  ref_comp_rv(&c, 24, 1, RV_9600, 0);
  ref_comp_sample(&c, 24, -10, -640, 1, 0);
  check("rv strobe cycle waits", get(&c, "state"), REF_LOOP_WAIT);
  ref_comp_rv(&c, 25, 0, 0, 1);
  check("rv next cycle", get(&c, "rv"), RV_9600);
  ref_comp_sample(&c, 48, -10, -640, 1, 0);
  check("rv hand-over", get(&c, "handover"), 1);
  check("rv hand-over um", get(&c, "um"), -27962);

  // a new RV strobed in the accept cycle is used from the next one
  comp_start(&c, 0xFFFF, 64);
  comp_ready(&c, 0);
  ref_comp_rv(&c, 24, 1, 2 * RV_9600, 1);
  ref_comp_sample(&c, 24, -10, -640, 1, 0);
  check("older rv used", get(&c, "um"), -27962);
}

// =============================================================================
// Compensator: rail stop and coefficient banks
// =============================================================================
static void test_comp_rail_stop(void)
{
  ref_comp_t c;
  ref_coef_t k = {4096, 4096, 0, 0, 0, 0, 4096};
  ref_coef_t k1 = {0, 8192, 0, 0, 0, 0, 8192};

  // stop while the update is under way: D = 0 and nothing kept
  comp_start(&c, 0x4000, 64);
  ref_comp_commit(&c, 0, 0, &k);
  comp_force(&c, REF_LOOP_CLOSED, 409600);
  ref_comp_sample(&c, 24, 0, -100, 1, 0);
  check("before stop duty", get(&c, "duty"), 4096);
  ref_comp_bank(&c, 26, 1);
  ref_comp_rail(&c, 30, 0);
  ref_comp_duty(&c, 40);
  check("stopped update duty", get(&c, "duty"), 0);
  check("stopped update", get(&c, "aborted"), 1);
  check("stopped state", get(&c, "state"), REF_LOOP_OFF);
  check("stopped I", get(&c, "state_i"), 0);
  check("pending bank applied", get(&c, "bank"), 1);
  check("no reinit at stop", get(&c, "reinit"), 0);
  ref_comp_rail(&c, 31, 1);
  check("wait again", get(&c, "state"), REF_LOOP_WAIT);

  // a stop after the duty has left keeps that duty
  comp_start(&c, 0x4000, 64);
  ref_comp_commit(&c, 0, 0, &k);
  comp_force(&c, REF_LOOP_CLOSED, 409600);
  ref_comp_sample(&c, 24, 0, -100, 1, 0);
  ref_comp_duty(&c, 40);
  ref_comp_rail(&c, 41, 0);
  check("late stop duty", get(&c, "duty"), 4096);
  check("late stop", get(&c, "aborted"), 0);

  // OFF from the duty cycle on does not interrupt: a stop one cycle before the duty
  comp_start(&c, 0x4000, 64);
  ref_comp_commit(&c, 0, 0, &k);
  comp_force(&c, REF_LOOP_CLOSED, 409600);
  ref_comp_sample(&c, 24, 0, -100, 1, 0);
  ref_comp_rail(&c, 39, 0);
  ref_comp_duty(&c, 40);
  check("stop before the duty keeps it", get(&c, "duty"), 4096);
  check("stop before the duty", get(&c, "aborted"), 0);
  check("stop before the duty clears I", get(&c, "state_i"), 0);

  // OFF in the cycle after the accept does: a stop in the accept cycle
  comp_start(&c, 0x4000, 64);
  ref_comp_commit(&c, 0, 0, &k);
  comp_force(&c, REF_LOOP_CLOSED, 409600);
  ref_comp_sample(&c, 24, 0, -100, 1, 0);
  ref_comp_rail(&c, 24, 0);
  ref_comp_duty(&c, 40);
  check("stop in the accept cycle", get(&c, "aborted"), 1);
  check("stop in the accept cycle duty", get(&c, "duty"), 0);

  // no duty call: an update is under way for at most 18 cycles
  comp_start(&c, 0x4000, 64);
  ref_comp_commit(&c, 0, 0, &k1);
  comp_force(&c, REF_LOOP_CLOSED, 0);
  ref_comp_sample(&c, 24, 0, -100, 1, 0);
  ref_comp_rail(&c, 43, 0);
  check("stop after the latency", get(&c, "aborted"), 0);
}

// The CLOSED update of the bank k from I = 409600 and e = 100 gives P = 25600,
// I = 819200 (reported as 200), u = 300 and D = 4096 at FF 1/16
static void comp_stop_update(ref_comp_t *c)
{
  ref_coef_t k = {4096, 4096, 0, 0, 0, 0, 4096};

  comp_start(c, 0x4000, 64);
  ref_comp_commit(c, 0, 0, &k);
  comp_force(c, REF_LOOP_CLOSED, 409600);
  ref_comp_ff(c, 0, 1, FF_16TH, 0);
  ref_comp_sample(c, 24, 0, -100, 1, 0);
}

static void check_registers(const ref_comp_t *c, const char *what, int64_t duty, int64_t u,
                            int64_t i)
{
  const char *names[3]    = {"duty_reg", "u_reg", "i_reg"};
  const char *shown[3]    = {"DUTY", "COMP_U", "COMP_I"};
  int64_t     expected[3] = {duty, u, i};
  char        label[96];
  int         found;
  int         k;

  for (k = 0; k < 3; k++) {
    int64_t value = ref_comp_get(c, names[k], &found);
    snprintf(label, sizeof(label), "%s, %s", what, shown[k]);
    check(label, found ? value : -1, expected[k]);
  }
}

static void test_comp_stop_registers(void)
{
  ref_comp_t c;

  // reports of an update that runs to its duty
  comp_stop_update(&c);
  check("closed u", get(&c, "u"), 300);
  check("closed I", get(&c, "i"), 200);
  check_registers(&c, "before the duty", 0, 0, 0);
  ref_comp_duty(&c, 37);
  check_registers(&c, "after the duty", 4096, 300, 200);

  // interrupted: zero duty and reports, nothing written back
  comp_stop_update(&c);
  ref_comp_rail(&c, 29, 0);
  ref_comp_duty(&c, 37);
  check("interrupted aborted", get(&c, "aborted"), 1);
  check("interrupted duty", get(&c, "duty"), 0);
  check("interrupted u", get(&c, "u"), 0);
  check("interrupted I", get(&c, "i"), 0);
  check("interrupted I state", get(&c, "state_i"), 0);
  check_registers(&c, "interrupted", 0, 0, 0);

  // interrupted and already restarted when the duty comes
  comp_stop_update(&c);
  ref_comp_rail(&c, 29, 0);
  ref_comp_rail(&c, 34, 1);
  check("restarted in flight", get(&c, "state"), REF_LOOP_WAIT);
  ref_comp_duty(&c, 37);
  check("restarted in flight u", get(&c, "u"), 0);
  check("restarted in flight I", get(&c, "i"), 0);
  check_registers(&c, "restarted in flight", 0, 0, 0);

  // OFF from the duty cycle: the update keeps its duty and reports there
  comp_stop_update(&c);
  ref_comp_rail(&c, 36, 0);
  ref_comp_duty(&c, 37);
  check("first OFF cycle aborted", get(&c, "aborted"), 0);
  check("first OFF cycle duty", get(&c, "duty"), 4096);
  check("first OFF cycle u", get(&c, "u"), 300);
  check("first OFF cycle I", get(&c, "i"), 200);
  check("first OFF cycle skip", get(&c, "ss_skip"), 0);
  check_registers(&c, "after the first OFF cycle", 0, 0, 0);

  // stop after the duty: the registers clear, the update's own result stands
  comp_stop_update(&c);
  ref_comp_duty(&c, 37);
  ref_comp_rail(&c, 50, 0);
  check("stop after the duty, duty given", get(&c, "duty"), 4096);
  check_registers(&c, "stop after the duty", 0, 0, 0);

  // restart with no sample, an update in WAIT, then the first open-ramp update
  // from r = 0: (2^20 * 64 + 2^23) >> 24 = 4
  ref_comp_rail(&c, 60, 1);
  check_registers(&c, "restart", 0, 0, 0);
  ref_comp_rv(&c, 60, 1, RV_9600, 1);
  ref_comp_sample(&c, 100, -512, -32768, 0, 0);
  ref_comp_duty(&c, 113);
  check("wait update", get(&c, "state"), REF_LOOP_WAIT);
  check_registers(&c, "update in WAIT", 0, 0, 0);
  ref_comp_sample(&c, 124, -512, -32768, 1, 0);
  ref_comp_duty(&c, 137);
  check("first open-ramp update", get(&c, "state"), REF_LOOP_SS_OPEN);
  check("first open-ramp ramp", get(&c, "ramp"), 64);
  check_registers(&c, "first open-ramp update", 4, 0, 0);

  // an update accepted in OFF gives D = 0 and writes nothing back
  comp_stop_update(&c);
  ref_comp_duty(&c, 37);
  ref_comp_rail(&c, 40, 0);
  ref_comp_sample(&c, 48, 0, -100, 1, 0);
  ref_comp_duty(&c, 61);
  check("update in OFF duty", get(&c, "duty"), 0);
  check("update in OFF I state", get(&c, "state_i"), 0);
  check_registers(&c, "update in OFF", 0, 0, 0);
}

static void test_comp_banks(void)
{
  ref_comp_t c;
  ref_coef_t k0  = {4096, 4096, 0, 0, 0, 0, 4096};
  ref_coef_t k1  = {0, 8192, 0, 0, 0, 0, 8192};
  ref_coef_t kg0 = {0, 8192, 0, 0, 0, 0, 0};
  ref_coef_t kgh = {0, 8192, 0, 0, 0, 0, 16384};

  // e = 100 with bank 0: P = rnd(4096 * 100, 4) = 25600, I = 409600,
  // u = (409600 + 409600) / 4096 = 200. Bank 1: gd = 4096, d = 25600, so
  // P[n] = 51200, P[n-1] = 0 + 25600 and I = 409600 - (25600 << 4) = 0; the
  // e history stays
  comp_start(&c, 0x4000, 64);
  ref_comp_commit(&c, 0, 0, &k0);
  ref_comp_commit(&c, 0, 1, &k1);
  comp_force(&c, REF_LOOP_CLOSED, 0);
  ref_comp_bank(&c, 1, 1);
  check("bank pending", get(&c, "bank_pending"), 1);
  check("bank not yet", get(&c, "bank"), 0);
  ref_comp_sample(&c, 24, -2, -100, 1, 0);
  check("bank old u", get(&c, "u"), 200);
  check("bank old I", get(&c, "i36"), 409600);
  check("bank shift", get(&c, "shift"), 1);
  check("bank no reinit", get(&c, "reinit"), 0);
  check("bank active", get(&c, "bank"), 1);
  check("bank shift I", get(&c, "state_i"), 0);
  check("bank shift P", get(&c, "state_p1"), 51200);
  check("bank shift P[n-1]", get(&c, "state_p2"), 25600);
  check("bank e[n] kept", get(&c, "state_e1"), 100);
  check("bank e[n-1] kept", get(&c, "state_e2"), 0);
  ref_comp_duty(&c, 40);
  ref_comp_sample(&c, 48, -2, -100, 1, 0);
  check("bank steady P", get(&c, "p"), 51200);
  check("bank steady u", get(&c, "u"), 200);

  // g = 0: d = -25600 would raise I, and the update is high, so nothing moves
  comp_start(&c, 4000, 64);
  ref_comp_commit(&c, 0, 0, &k0);
  ref_comp_commit(&c, 0, 1, &kg0);
  comp_force(&c, REF_LOOP_CLOSED, 0);
  ref_comp_bank(&c, 1, 1);
  ref_comp_sample(&c, 24, -2, -100, 1, 0);
  check("high duty", get(&c, "duty"), 4000);
  check("high no shift", get(&c, "shift"), 0);
  check("high I", get(&c, "state_i"), 409600);
  check("high P", get(&c, "state_p1"), 25600);
  check("high bank", get(&c, "bank"), 1);

  // the same without the clamp: P 0 and -25600, I = 409600 + 409600
  comp_start(&c, 0x4000, 64);
  ref_comp_commit(&c, 0, 0, &k0);
  ref_comp_commit(&c, 0, 1, &kg0);
  comp_force(&c, REF_LOOP_CLOSED, 0);
  ref_comp_bank(&c, 1, 1);
  ref_comp_sample(&c, 24, -2, -100, 1, 0);
  check("free shift I", get(&c, "state_i"), 819200);
  check("free shift P", get(&c, "state_p1"), 0);
  check("free shift P[n-1]", get(&c, "state_p2"), -25600);

  // g = 16384: d = 76800 would lower I, and the update is low
  comp_start(&c, 0x4000, 64);
  c.cfg.duty_min = 5000;
  ref_comp_commit(&c, 0, 0, &k0);
  ref_comp_commit(&c, 0, 1, &kgh);
  comp_force(&c, REF_LOOP_CLOSED, 0);
  ref_comp_bank(&c, 1, 1);
  ref_comp_sample(&c, 24, -2, -100, 1, 0);
  check("low duty", get(&c, "duty"), 5000);
  check("low no shift", get(&c, "shift"), 0);
  check("low I", get(&c, "state_i"), 409600);
  check("low P", get(&c, "state_p1"), 25600);

  // the same g = 16384 with no clamp lowers I: 409600 - (76800 << 4)
  comp_start(&c, 0x4000, 64);
  ref_comp_commit(&c, 0, 0, &k0);
  ref_comp_commit(&c, 0, 1, &kgh);
  comp_force(&c, REF_LOOP_CLOSED, 0);
  ref_comp_bank(&c, 1, 1);
  ref_comp_sample(&c, 24, -2, -100, 1, 0);
  check("down shift I", get(&c, "state_i"), 409600 - 76800 * 16);
  check("down shift P", get(&c, "state_p1"), 25600 + 76800);

  // T: the increment is frozen (u = 100) and d = -25600 would raise I
  comp_start(&c, 0x4000, 64);
  ref_comp_commit(&c, 0, 0, &k0);
  ref_comp_commit(&c, 0, 1, &kg0);
  comp_force(&c, REF_LOOP_CLOSED, 0);
  ref_comp_bank(&c, 1, 1);
  ref_comp_sample(&c, 24, -2, -100, 1, 1);
  check("trunc u", get(&c, "u"), 100);
  check("trunc no shift", get(&c, "shift"), 0);
  check("trunc I", get(&c, "state_i"), 0);
  check("trunc P", get(&c, "state_p1"), 25600);

  // T does not hold a shift that lowers I: g = 16384, d = 76800
  comp_start(&c, 0x4000, 64);
  ref_comp_commit(&c, 0, 0, &k0);
  ref_comp_commit(&c, 0, 1, &kgh);
  comp_force(&c, REF_LOOP_CLOSED, 0);
  ref_comp_bank(&c, 1, 1);
  ref_comp_sample(&c, 24, -2, -100, 1, 1);
  check("trunc down shift", get(&c, "shift"), 1);
  check("trunc down I", get(&c, "state_i"), -76800 * 16);

  // fast path active after the update: nothing moves
  comp_start(&c, 0x4000, 64);
  c.cfg.fp_entry = 50;
  ref_comp_commit(&c, 0, 0, &k0);
  ref_comp_commit(&c, 0, 1, &kgh);
  comp_force(&c, REF_LOOP_CLOSED, 0);
  ref_comp_bank(&c, 1, 1);
  ref_comp_sample(&c, 24, -2, -100, 1, 0);
  check("fast fast", get(&c, "fast"), 1);
  check("fast no shift", get(&c, "shift"), 0);
  check("fast I", get(&c, "state_i"), 0);
  check("fast P", get(&c, "state_p1"), 25600);

  // P[n] + d outside s32: nothing moves
  comp_start(&c, 0x4000, 64);
  ref_comp_commit(&c, 0, 0, &k0);
  ref_comp_commit(&c, 0, 1, &kgh);
  comp_force(&c, REF_LOOP_CLOSED, 0);
  c.p1 = 2147483647 - 25600 - 1000;
  c.p2 = 0;
  ref_comp_bank(&c, 1, 1);
  ref_comp_sample(&c, 24, -2, -100, 1, 0);
  check("s32 limit no shift", get(&c, "shift"), 0);

  // a commit to the active bank shifts by the change of g, one to another bank
  // only writes
  comp_start(&c, 0x4000, 64);
  ref_comp_commit(&c, 0, 0, &k0);
  comp_force(&c, REF_LOOP_CLOSED, 0);
  ref_comp_commit(&c, 1, 2, &k1);
  ref_comp_sample(&c, 24, -2, -100, 1, 0);
  check("other bank no shift", get(&c, "shift"), 0);
  check("other bank written", c.bank[2].g, 8192);
  ref_comp_duty(&c, 40);
  ref_comp_commit(&c, 41, 0, &kg0);
  ref_comp_commit(&c, 42, 0, &k1);
  check("second commit ignored", c.commit_coef.g, 0);
  ref_comp_sample(&c, 48, -2, -100, 1, 0);
  check("active bank shift", get(&c, "shift"), 1);
  check("active bank committed", c.bank[0].g, 0);
  check("active bank I", get(&c, "state_i"), 819200 + 409600);
  check("active bank P", get(&c, "state_p1"), 0);
  check("active bank P[n-1]", get(&c, "state_p2"), 0);

  // the same coefficients committed again move nothing
  ref_comp_duty(&c, 60);
  ref_comp_commit(&c, 61, 0, &kg0);
  ref_comp_sample(&c, 72, -2, -100, 1, 0);
  check("same g no shift", get(&c, "shift"), 0);

  // bank change and commit at one boundary: one shift to the committed g
  comp_start(&c, 0x4000, 64);
  ref_comp_commit(&c, 0, 0, &k0);
  comp_force(&c, REF_LOOP_CLOSED, 0);
  ref_comp_bank(&c, 1, 3);
  ref_comp_commit(&c, 2, 3, &k1);
  ref_comp_sample(&c, 24, -2, -100, 1, 0);
  check("joint boundary bank", get(&c, "bank"), 3);
  check("joint boundary P", get(&c, "state_p1"), 51200);
  check("joint boundary I", get(&c, "state_i"), 0);
}

// u sequence of a closed run with an error step, and a bank change requested
// before update change_at (none when negative)
#define BANK_RUN 40
static void bank_run(const ref_coef_t *from, const ref_coef_t *to, int change_at,
                     int64_t step_at, int64_t err, int64_t *u)
{
  ref_comp_t c;
  int        n;
  int64_t    t = 24;

  comp_start(&c, 0x4000, 64);
  ref_comp_commit(&c, 0, 0, from);
  ref_comp_commit(&c, 0, 1, to);
  comp_force(&c, REF_LOOP_CLOSED, 0);
  for (n = 0; n < BANK_RUN; n++) {
    if (n == change_at) ref_comp_bank(&c, t - 2, 1);
    ref_comp_sample(&c, t, 0, n >= step_at ? -err : 0, 1, 0);
    u[n] = get(&c, "u");
    ref_comp_duty(&c, t + 18);
    t += 36;
  }
}

// A bank change keeps the transient part of P. With a lead of b0 = 3g,
// b1 = -2g and e stepping by 1280, a change at any offset 0 to 10 updates
// after the step to a bank of the same g gives the no-change u sequence bit
// for bit. So does a change to a bank of twice the g and twice the lead,
// because P of the old bank is at its DC part gE from the update after the
// step on, so u only moves between P and I, and every term is exact. Setting
// P to g x e at the change instead would freeze the lead into I. With a pole
// at 0.5 a change at a steady e keeps u within 1 LSB of the no-change run.
static void test_comp_bank_shift_sequence(void)
{
  ref_coef_t lead  = {64, 12288, -8192, 0, 0, 0, 4096};
  ref_coef_t lead2 = {64, 24576, -16384, 0, 0, 0, 8192};
  ref_coef_t pole  = {64, 2048, 0, 0, -2097152, 0, 4096};
  ref_coef_t pole2 = {64, 4096, 0, 0, -2097152, 0, 8192};
  int64_t    base[BANK_RUN], run[BANK_RUN];
  int        offset, n, same = 0, doubled = 0, near = 0;

  bank_run(&lead, &lead, -1, 5, 1280, base);
  for (offset = 0; offset <= 10; offset++) {
    bank_run(&lead, &lead, 5 + offset, 5, 1280, run);
    for (n = 0; n < BANK_RUN; n++) same += run[n] != base[n];
    bank_run(&lead, &lead2, 5 + offset, 5, 1280, run);
    for (n = 0; n < BANK_RUN; n++) doubled += run[n] != base[n];
  }
  check("bank change to the same g, u sequence bit for bit", same, 0);
  check("bank change to twice the g and lead, u sequence bit for bit", doubled, 0);

  bank_run(&pole, &pole, -1, 2, 1280, base);
  bank_run(&pole, &pole2, 20, 2, 1280, run);
  for (n = 0; n < BANK_RUN; n++) near += run[n] - base[n] > 1 || base[n] - run[n] > 1;
  check("bank change at a steady e, u within 1 LSB", near, 0);
}

static void test_comp_bank_soft_start(void)
{
  ref_comp_t c;
  ref_coef_t k0 = {4096, 4096, 0, 0, 0, 0, 4096};
  ref_coef_t kb = {0, 4096, 0, 0, 0, 0, 4096};
  ref_coef_t kn = {0, 4096, 0, 0, 0, 0, -4096};

  // a request while the hand-over is under way is judged in SS_OPEN and the
  // preset stands; one after its duty waits for the next update
  comp_start(&c, 0x4000, 64);
  ref_comp_commit(&c, 0, 0, &k0);
  ref_comp_commit(&c, 0, 1, &kb);
  comp_ready(&c, 0);
  ref_comp_sample(&c, 24, -10, -640, 1, 0);
  ref_comp_bank(&c, 26, 1);
  check("hand-over request at once", get(&c, "bank"), 1);
  check("hand-over request no reinit", get(&c, "reinit"), 0);
  check("hand-over preset stands", get(&c, "state_i"), -114532352);
  ref_comp_duty(&c, 40);
  ref_comp_bank(&c, 41, 0);
  check("closed ramp request waits", get(&c, "bank_pending"), 1);
  check("closed ramp bank kept", get(&c, "bank"), 1);

  // re-initialization at the last closed-ramp update takes the release u':
  // um = rnd(320 * 2863312, 16) = 13981, Pdc = 0, I' = 13981 << 12, P = 0
  comp_start(&c, 0x4000, 64);
  ref_comp_commit(&c, 0, 0, &kb);
  comp_force(&c, REF_LOOP_SS_CLOSED, 0);
  c.tgt   = 50;
  c.tstep = 94;
  ref_comp_bank(&c, 1, 0);
  ref_comp_sample(&c, 24, 5, 0, 1, 0);
  check("last reinit state", get(&c, "state"), REF_LOOP_CLOSED);
  check("last reinit release", get(&c, "release"), 1);
  check("last reinit", get(&c, "reinit"), 1);
  check("last reinit u'", get(&c, "u_after"), 13981);
  check("last reinit I", get(&c, "state_i"), 13981 * 4096);
  check("last reinit P", get(&c, "state_p1"), 0);

  // a high update limits I' to the released I, which equals Ir here
  comp_start(&c, 4000, 64);
  ref_comp_commit(&c, 0, 0, &kn);
  comp_force(&c, REF_LOOP_SS_CLOSED, 0);
  c.tgt   = 50;
  c.tstep = 94;
  ref_comp_bank(&c, 1, 0);
  ref_comp_sample(&c, 24, 5, 0, 1, 0);
  check("high last duty", get(&c, "duty"), 4000);
  check("high last I", get(&c, "state_i"), 13981 * 4096);
  check("high last P", get(&c, "state_p1"), 0);

  // a request during the last closed-ramp update waits for the first CLOSED one
  comp_start(&c, 0x4000, 64);
  ref_comp_commit(&c, 0, 0, &kb);
  comp_force(&c, REF_LOOP_SS_CLOSED, 0);
  c.tstep = 94;
  ref_comp_sample(&c, 24, 0, 0, 1, 0);
  ref_comp_bank(&c, 30, 0);
  check("last update request waits", get(&c, "bank_pending"), 1);
  ref_comp_duty(&c, 40);
  ref_comp_sample(&c, 48, 0, -100, 1, 0);
  check("first closed no reinit", get(&c, "reinit"), 0);
  check("first closed same g no shift", get(&c, "shift"), 0);
  check("first closed request applied", get(&c, "bank_pending"), 0);
  check("first closed P", get(&c, "state_p1"), 25600);
}

// =============================================================================
// Compensator against its real-valued twin
// =============================================================================
static uint32_t twin_rng = 12345u;

static int64_t twin_rand(int64_t lo, int64_t hi)
{
  twin_rng = twin_rng * 1664525u + 1013904223u;
  return lo + (int64_t)((twin_rng >> 8) % (uint32_t)(hi - lo + 1));
}

// The banks of the comp bench's twin run, 100,000 closed updates each
static void test_comp_twin(void)
{
  ref_comp_t c;
  ref_twin_t t;
  ref_coef_t k;
  int        nphase, n, frozen;
  double     u_worst = 0, d_worst = 0;

  for (nphase = 1; nphase <= 8; nphase++) {
    double u_max = 0, d_max = 0;

    ref_design(nphase, nphase <= 4 ? 360 : 540, 12.0, &k);
    comp_start(&c, 0xFFFF, 64);
    ref_comp_commit(&c, 0, 0, &k);
    comp_force(&c, REF_LOOP_CLOSED, 0);
    ref_twin_reset(&t);
    ref_twin_load(&t, &k);
    ref_twin_state(&t, c.integ, c.p1, c.p2, c.e1, c.e2);
    frozen = 0;
    for (n = 0; n < 100000; n++) {
      int64_t filt = twin_rand(-64, 64);
      double  tu, err;

      ref_comp_sample(&c, 24 * (n + 1), ref_asr(filt, 6), filt, 1, 0);
      tu  = ref_twin_update(&t, (double)get(&c, "e"));
      err = fabs((double)get(&c, "u") - tu);
      if (err > u_max) u_max = err;
      err = fabs((double)get(&c, "duty") - ref_twin_duty(tu, FF_16TH));
      if (err > d_max) d_max = err;
      frozen += get(&c, "high") || get(&c, "low") || get(&c, "fast");
    }
    printf("twin %d phases: largest |u - u_twin| %.3f LSB, |D - D_twin| %.3f LSB\n", nphase,
           u_max, d_max);
    check("twin run unfrozen", frozen, 0);
    if (u_max > u_worst) u_worst = u_max;
    if (d_max > d_worst) d_worst = d_max;
  }
  check("twin u within 2 LSB", u_worst <= 2.0, 1);
  check("twin D within 2 LSB", d_worst <= 2.0, 1);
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

// =============================================================================
// Release overshoot of the plant
// =============================================================================

// Eight phases hold the load at a fixed, dithered duty, and every period that
// starts later than delay cycles after the release edge fires floor_count
// counts instead. The peak of Vout above Vref over the next 100 us is
// returned in volts.
static double plant_release_peak(int period, double vin, double from, double to,
                                 double setpoint, int floor_count, int delay)
{
  const int phases = 8, settle_cycles = 360 * 600, watch_cycles = 360 * 100;
  plant_t   p;
  double    duty, acc[8], peak = -1.0;
  int       k, n, on[8], offset[8], pwm, count = 0;
  int64_t   release_at = -1;

  plant_init(&p, 3);
  plant_set(&p, "verr_noise", 0);
  plant_set(&p, "vin_noise", 0);
  plant_set(&p, "imon_noise", 0);
  plant_set(&p, "vin", vin);
  for (n = 0; n < 3700; n++) plant_step(&p, 0, 0xFF);
  plant_set(&p, "vc", setpoint);
  for (k = 0; k < phases; k++) {
    p.il[k]   = from / phases;
    acc[k]    = 0.0;
    on[k]     = 0;
    offset[k] = (int)ref_slot_offset(k, period, phases);
  }
  p.iload        = from;
  p.iload_target = from;
  plant_set(&p, "slew", 1.0);
  duty = (setpoint + from / phases * p.dcr[0]) / vin;

  for (n = 0; n < settle_cycles + watch_cycles; n++) {
    if (n == settle_cycles) {
      release_at     = n;
      p.iload_target = to;
    }
    pwm = 0;
    for (k = 0; k < phases; k++) {
      if (count == offset[k]) {
        if (release_at >= 0 && n - release_at >= delay) {
          on[k] = floor_count;
        } else {
          acc[k] += duty * period;
          on[k] = (int)floor(acc[k]);
          acc[k] -= on[k];
        }
      }
      pwm |= ((((count - offset[k] + period) % period) < on[k]) ? 2 : 1) << (2 * k);
    }
    plant_step(&p, pwm, 0xFF);
    if (release_at >= 0 && p.vout - 0.75 > peak) peak = p.vout - 0.75;
    count = (count + 1) % period;
  }
  return peak;
}

// With the carry in forced conduction the duty can reach zero, so every phase
// stays LOW once the loop has cut its on-counts. The peak with every phase LOW
// from 0.2 us after the edge (sample interval, duty latency and on-count lead)
// must lie below the reset OV threshold (100 mV), which the release tests keep.
// The MIN_ON columns of the earlier floor are printed beside it.
static void test_plant_release(void)
{
  static const struct {
    int    period;
    int    ll;
    double to;
  } cases[] = {
    {900, 0, 120.0}, {900, 0, 40.0}, {900, 1, 120.0}, {900, 1, 40.0},
    {360, 0, 120.0}, {360, 0, 40.0}, {360, 1, 120.0}, {360, 1, 40.0},
  };
  const double vin = 13.2, from = 240.0, rll = 205.0 / 1024.0 * 1e-3, ov = 0.100;
  const int    min_on = 11, delay = 72;
  size_t       n;

  for (n = 0; n < sizeof(cases) / sizeof(cases[0]); n++) {
    double sp = 0.75 - (cases[n].ll ? rll * from : 0.0);
    double low_now   = plant_release_peak(cases[n].period, vin, from, cases[n].to, sp, 0, 0);
    double low_late  = plant_release_peak(cases[n].period, vin, from, cases[n].to, sp, 0, delay);
    double floor_now = plant_release_peak(cases[n].period, vin, from, cases[n].to, sp, min_on, 0);
    double floor_late =
        plant_release_peak(cases[n].period, vin, from, cases[n].to, sp, min_on, delay);
    printf("figure: plant release P %d LL %d 240 to %.0f A: peak over Vref, all LOW %.1f mV, "
           "all LOW after 0.2 us %.1f mV, MIN_ON floor %.1f mV, MIN_ON after 0.2 us %.1f mV\n",
           cases[n].period, cases[n].ll, cases[n].to, low_now * 1e3, low_late * 1e3,
           floor_now * 1e3, floor_late * 1e3);
    check("release peak, all LOW after 0.2 us, below the reset OV threshold", low_late < ov, 1);
    check("release peak, LOW at once not above LOW after 0.2 us", low_now <= low_late, 1);
  }
}

int main(void)
{
  test_sense();
  test_divider();
  test_dpwm();
  test_dpwm_carry();
  test_dpwm_carry_sweep();
  test_phase();
  test_comp_open_ramp();
  test_comp_full_ramp();
  test_comp_positive_handover();
  test_comp_closed_ramp();
  test_comp_freeze();
  test_comp_skip_low();
  test_comp_last_reinit();
  test_comp_ramp_end();
  test_comp_ramp_skip();
  test_comp_timeout();
  test_comp_timeout_edges();
  test_comp_fast_droop();
  test_comp_slope();
  test_comp_rv();
  test_comp_rail_stop();
  test_comp_stop_registers();
  test_comp_banks();
  test_comp_bank_shift_sequence();
  test_comp_bank_soft_start();
  test_comp_twin();
  test_plant();
  test_plant_release();
  printf("%ld passed, %ld failed\n", passed, failed);
  return failed != 0;
}
