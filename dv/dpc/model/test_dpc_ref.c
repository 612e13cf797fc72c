// =============================================================================
// test_dpc_ref.c : hand-worked checks of the DPC cycle model
// =============================================================================

#include <inttypes.h>
#include <stdio.h>
#include <stdlib.h>

#include "dpc_ref.h"

// =============================================================================
// Register offsets used here
// =============================================================================

#define CTRL         0x004
#define STATUS       0x008
#define CAUSE        0x00C
#define IRQ_EN       0x010
#define THRESH       0x018
#define SEV_LEVEL1   0x01C
#define SEV_LEVEL3   0x024
#define STALE_CFG    0x028
#define HOLD         0x030
#define RELEASE      0x034
#define CLASS_MAP    0x038
#define TLM_TIMEOUT  0x03C
#define CEIL0        0x040
#define SAFE_DEMAND  0x050
#define AVG_K        0x054
#define PL1_LIMIT    0x058
#define PL1_KP       0x05C
#define PL1_KI       0x060
#define ICC_LIMIT    0x070
#define ICC_HYST     0x074
#define ICC_STEP     0x078
#define OFFSET0      0x080
#define CLUSTER0     0x0C0
#define UPDATES      0x100
#define POWER        0x104
#define AVG_SHORT    0x108
#define CAP_DEMAND   0x114
#define PL1_DEMAND   0x118
#define ICC_DEMAND   0x120
#define DMAX         0x124
#define OVERRUNS     0x128
#define INTERVAL     0x130
#define GAP          0x134
#define ENERGY_LO    0x138
#define ENERGY_HI    0x13C
#define SNS_EN       0x014
#define BLOCKED0     0x200

#define EN       0x01
#define DROOP_EN 0x02
#define PL1_EN   0x04
#define ICC_EN   0x10
#define ALERT_EN 0x20

// =============================================================================
// Checking
// =============================================================================

static int passed, failed;

static void check(const char *what, int64_t got, int64_t expected)
{
  if (got == expected) {
    passed++;
  } else {
    failed++;
    printf("FAIL %s: got %" PRId64 ", expected %" PRId64 "\n", what, got, expected);
  }
}

static void step(int n)
{
  for (int k = 0; k < n; k++) dpc_ref_step(1, 0, 0, 0, 0, 0, 0);
}

static void strobe(int volt, int curr)
{
  dpc_ref_step(1, 0, 0, 1, volt, curr, 0);
}

// Resets the model and steps through the two edges of the reset synchronizer
static void start(int ns, int nc)
{
  dpc_ref_reset(ns, nc);
  step(2);
}

static int write(int addr, uint32_t data)
{
  int resp = dpc_ref_write(addr, (int32_t)data, 0xF, 0);
  step(1);
  return resp;
}

static uint32_t read(int addr)
{
  int32_t data = 0;
  dpc_ref_read(addr, &data, 0);
  step(1);
  return (uint32_t)data;
}

// Steps until the next commit edge, at most limit edges
static int until_commit(int limit)
{
  for (int k = 1; k <= limit; k++) {
    step(1);
    if (dpc_ref_committed()) return k;
  }
  return -1;
}

// =============================================================================
// Class split
// =============================================================================

// Classes of 5, 3, 0 and 8 clusters with ceilings 100, 200, 256 and 50, so
// spans 500, 600, 0 and 400, prefixes 0, 500, 1100 and 1100, DMAX 1500.
static void split_case(int safe_demand, const int *expected, int expected_demand)
{
  char name[64];

  start(8, 16);
  write(CLASS_MAP, 0xFFFF5400);
  write(CEIL0 + 0, 100);
  write(CEIL0 + 4, 200);
  write(CEIL0 + 8, 256);
  write(CEIL0 + 12, 50);
  write(SAFE_DEMAND, (uint32_t)safe_demand);
  write(TLM_TIMEOUT, 1);

  int edges = until_commit(100);
  snprintf(name, sizeof(name), "split %d commit", safe_demand);
  check(name, edges > 0, 1);
  check("split is split-only", dpc_ref_commit_kind(), 2);
  check("split DMAX", read(DMAX), 1500);
  check("split CAP_DEMAND", read(CAP_DEMAND), expected_demand);

  int sum = 0;
  for (int c = 0; c < 16; c++) {
    snprintf(name, sizeof(name), "split %d cluster %d", safe_demand, c);
    check(name, dpc_ref_get("cap_level", c), expected[c]);
    sum += (int)dpc_ref_get("cap_level", c);
  }
  snprintf(name, sizeof(name), "split %d sum", safe_demand);
  check(name, sum, expected_demand);
}

static void test_split(void)
{
  // D 523: class 0 full at 100, class 1 gets 23 = 3 x 7 + 2, class 3 none
  static const int d523[16] = {100, 100, 100, 100, 100, 8, 8, 7, 0, 0, 0, 0, 0, 0, 0, 0};
  // D 1234: class 1 gets 600, whose first quotient estimate is 199, and
  // class 3 gets 134 = 8 x 16 + 6
  static const int d1234[16] = {100, 100, 100, 100, 100, 200, 200, 200,
                                17, 17, 17, 17, 17, 17, 16, 16};
  // SAFE_DEMAND above DMAX fills every class to its ceiling
  static const int d1500[16] = {100, 100, 100, 100, 100, 200, 200, 200,
                                50, 50, 50, 50, 50, 50, 50, 50};

  split_case(523, d523, 523);
  split_case(1234, d1234, 1234);
  split_case(4096, d1500, 1500);
}

// =============================================================================
// PI limiter
// =============================================================================

// V 6144 (0.75 V) and I 6400 (100 A) give P = 39321600 >> 11 = 19200, and
// AVG_K 0 makes both averages equal to P.
static void pl1_update(int volt, int curr, int64_t demand, int64_t integ, const char *what)
{
  char name[80];
  strobe(volt, curr);
  int edges = until_commit(40);
  snprintf(name, sizeof(name), "%s commit edge", what);
  check(name, edges, DPC_SEQ_LEN + 1);
  snprintf(name, sizeof(name), "%s demand", what);
  check(name, read(PL1_DEMAND), demand);
  snprintf(name, sizeof(name), "%s integrator", what);
  check(name, dpc_ref_get("pl1_integ", 0), integ);
  step(4);
}

static void test_pi(void)
{
  start(8, 16);
  write(CEIL0, 10);
  write(AVG_K, 0);
  write(PL1_KP, 4096);
  write(PL1_KI, 6554);
  write(PL1_LIMIT, 19100);
  write(CTRL, PL1_EN);

  // e = 100, prop = 100, integrator steps by 655400
  pl1_update(6144, 6400, 110, 655400, "pi 1");
  check("pi DMAX", read(DMAX), 160);
  check("pi power", read(POWER), 19200);
  pl1_update(6144, 6400, 120, 1310800, "pi 2");
  pl1_update(6144, 6400, 130, 1966200, "pi 3");
  pl1_update(6144, 6400, 140, 2621600, "pi 4");
  pl1_update(6144, 6400, 150, 3277000, "pi 5");
  pl1_update(6144, 6400, 160, 3932400, "pi 6");

  // pre = 60 + 100 reaches DMAX with e > 0, so the integrator holds
  pl1_update(6144, 6400, 160, 3932400, "pi upper hold");
  check("pi cause PL1", (read(CAUSE) >> 11) & 1, 1);

  // e = -50: pre = 60 - 50 and then 55 - 50 integrate, pre = 0 holds
  write(PL1_LIMIT, 19250);
  pl1_update(6144, 6400, 5, 3604700, "pi fall 1");
  pl1_update(6144, 6400, 0, 3277000, "pi fall 2");
  pl1_update(6144, 6400, 0, 3277000, "pi lower hold");

  // DMAX falls to 32, so Q0 = 32 << 16 and pre = 32 - 50 holds there
  write(CEIL0, 2);
  pl1_update(6144, 6400, 0, 2097152, "pi dmax shrink");

  // Error clamp: P = (65535 x 65535) >> 11 = 2097088 against a limit of 0
  // gives e = 131071, and ki 1 adds exactly that to the integrator, which
  // then holds 33.99 in demand units.
  write(PL1_LIMIT, 0);
  write(PL1_KP, 0);
  write(PL1_KI, 1);
  write(CEIL0, 256);
  write(CLASS_MAP, 0);
  pl1_update(65535, 65535, 33, 2097152 + 131071, "pi error clamp");

  // A disabled limiter clears its integrator and demand
  write(CTRL, 0);
  pl1_update(6144, 6400, 0, 0, "pi disabled");
}

// =============================================================================
// Current limiter
// =============================================================================

static void icc_update(int curr, int64_t expected, const char *what)
{
  strobe(6144, curr);
  until_commit(40);
  check(what, read(ICC_DEMAND), expected);
  step(4);
}

static void test_icc(void)
{
  start(8, 16);
  write(ICC_LIMIT, 6000);
  write(ICC_HYST, 100);
  write(ICC_STEP, 50);
  write(CTRL, ICC_EN);

  icc_update(6400, 50, "icc up 1");
  icc_update(6400, 100, "icc up 2");
  icc_update(6400, 150, "icc up 3");
  icc_update(5950, 150, "icc inside hysteresis");
  icc_update(5899, 100, "icc down");
  check("icc cause", (read(CAUSE) >> 13) & 1, 1);

  // DMAX 32 clamps the old demand first, so one step down reaches 0
  write(CEIL0, 2);
  icc_update(5000, 0, "icc down after DMAX drop");
  write(CEIL0, 256);
  icc_update(6400, 50, "icc up again");
  write(CEIL0, 2);
  icc_update(5950, 32, "icc hold after DMAX drop");
  check("icc cap demand", read(CAP_DEMAND), 32);

  // A hysteresis above the limit never steps down
  write(ICC_HYST, 7000);
  icc_update(0, 32, "icc wide hysteresis");
}

// =============================================================================
// Averages, energy and the 64-bit snapshot
// =============================================================================

static void test_average(void)
{
  start(8, 16);
  write(AVG_K, (0u << 8) | 2);

  // k 2: a_S = 19200 / 4 = 4800
  strobe(6144, 6400);
  until_commit(40);
  check("avg k2", read(AVG_SHORT), 4800);
  check("avg k2 accumulator", dpc_ref_get("avg_short_acc", 0), (int64_t)4800 << 20);

  // k 4 from the old accumulator: 4800 + (19200 - 4800) / 16 = 5700
  write(AVG_K, (0u << 8) | 4);
  strobe(6144, 6400);
  until_commit(40);
  check("avg k4 no rescale", read(AVG_SHORT), 5700);

  // P 0 at k 4: 5700 - 5700 / 16 = 5343.75
  strobe(6144, 0);
  until_commit(40);
  check("avg fall", read(AVG_SHORT), 5343);
  check("avg fall accumulator", dpc_ref_get("avg_short_acc", 0), (int64_t)534375 * 1048576 / 100);
}

static void test_energy(void)
{
  uint64_t p = (UINT64_C(65535) * 65535) >> 11;
  uint64_t expected = 0;

  start(8, 16);

  // Intervals longer than 65535 cycles saturate
  for (int k = 0; k < 2; k++) {
    step(70000);
    strobe(65535, 65535);
    until_commit(40);
    expected += p * 65535;
  }
  check("energy interval", read(INTERVAL), 65535);

  uint32_t low  = read(ENERGY_LO);
  uint32_t high = read(ENERGY_HI);
  check("energy above 2^32", expected >> 32 != 0, 1);
  check("energy low", low, (uint32_t)expected);
  check("energy high", high, (uint32_t)(expected >> 32));

  // The high word stays the snapshot after a later update
  step(10);
  strobe(65535, 65535);
  until_commit(40);
  check("energy snapshot kept", read(ENERGY_HI), (uint32_t)(expected >> 32));

  check("blocked high before low read", read(BLOCKED0 + 4), 0);
}

// =============================================================================
// Telemetry sequence
// =============================================================================

static void test_overrun(void)
{
  start(8, 16);

  // Strobes 20 cycles apart: the first launches, the second waits, the third
  // waits after the second launches, the fourth overwrites it
  for (int k = 0; k < 4; k++) {
    strobe(6144, 6400 + k);
    step(19);
  }
  check("overrun count", dpc_ref_get("overruns", 0), 1);
  check("overrun cause", (dpc_ref_cause() >> 10) & 1, 1);
  step(120);
  check("overrun updates", read(UPDATES), 3);
  check("overrun interval", read(INTERVAL), 20);
  check("overrun last power", read(POWER), (6144 * (6400 + 3)) >> 11);
}

// =============================================================================
// Release timing
// =============================================================================

static void test_release(void)
{
  start(8, 16);
  write(HOLD, 5);
  write(RELEASE, (4u << 16) | 30);
  write(CTRL, EN);
  write(CLUSTER0, 100u << 16);
  step(3);
  check("release attack", dpc_ref_level(0), 100);

  // The floor write acts at edge w, so cycle w is the last at the old target
  // and the falls come at w + 5 + 4, then every 4 edges
  dpc_ref_write(CLUSTER0, 0, 0xF, 0);
  int expected[24];
  for (int k = 0; k < 24; k++) expected[k] = 100;
  for (int k = 9; k < 24; k++) expected[k] = 70;
  for (int k = 13; k < 24; k++) expected[k] = 40;
  for (int k = 17; k < 24; k++) expected[k] = 10;
  for (int k = 21; k < 24; k++) expected[k] = 0;

  for (int k = 0; k < 24; k++) {
    char name[40];
    step(1);
    snprintf(name, sizeof(name), "release edge w+%d", k);
    check(name, dpc_ref_level(0), expected[k]);
  }
}

// =============================================================================
// Issue-enable pattern
// =============================================================================

static void test_pattern(int nc)
{
  static const int levels[] = {0, 1, 3, 64, 100, 128, 200, 255, 256};
  char name[64];

  for (unsigned n = 0; n < sizeof(levels) / sizeof(levels[0]); n++) {
    int level = levels[n];
    start(8, nc);
    write(CTRL, EN);
    for (int c = 0; c < nc; c++) write(CLUSTER0 + 4 * c, (uint32_t)level << 16);
    step(4);

    int history[768];
    for (int k = 0; k < 768; k++) {
      step(1);
      history[k] = dpc_ref_issue_en();
    }

    int window_bad = 0, spread_bad = 0;
    for (int c = 0; c < nc; c++) {
      for (int start_cycle = 0; start_cycle + 256 <= 768; start_cycle++) {
        int count = 0;
        for (int k = start_cycle; k < start_cycle + 256; k++) count += (history[k] >> c) & 1;
        if (count != 256 - level) window_bad++;
      }
    }

    // Within one of nc (256 - L) / 256, compared in units of 1/256
    for (int k = 0; k < 768; k++) {
      int enabled = 0;
      for (int c = 0; c < nc; c++) enabled += (history[k] >> c) & 1;
      int deviation = enabled * 256 - nc * (256 - level);
      if (deviation > 256 || deviation < -256) spread_bad++;
    }

    snprintf(name, sizeof(name), "pattern nc %d level %d windows", nc, level);
    check(name, window_bad, 0);
    snprintf(name, sizeof(name), "pattern nc %d level %d spread", nc, level);
    check(name, spread_bad, 0);
  }
}

// =============================================================================
// Droop latency and statistics
// =============================================================================

static void test_droop(void)
{
  start(4, 4);
  write(THRESH, (100u << 16) | (120u << 8) | 140u);
  write(OFFSET0, 0xFE);
  write(SNS_EN, 0x1);
  write(CLUSTER0, 0x1);
  write(CTRL, EN | DROOP_EN);
  step(4);

  // Corrected TH3 = 100 - (-2) = 102, so code 102 is severity 3 at edge k,
  // the cluster severity at k + 1 and the level at k + 2
  dpc_ref_step(1, 0x1, 102, 0, 0, 0, 0);
  check("droop edge k", dpc_ref_level(0), 0);
  step(1);
  check("droop edge k+1", dpc_ref_level(0), 0);
  step(1);
  check("droop edge k+2", dpc_ref_level(0), 256);
  check("droop issue off", dpc_ref_issue_en() & 1, 0);
  check("droop SEV3 cause", (dpc_ref_cause() >> 8) & 1, 1);

  // MIN holds 102 + (-2) = 100 and one event, and the read clears both
  uint32_t stat = read(0x140);
  check("stat min", stat & 0xFFFF, 100);
  check("stat events", stat >> 16, 1);
  stat = read(0x140);
  check("stat cleared", stat, 511);
}

// =============================================================================
// Stale flags, alert, causes and interrupt
// =============================================================================

static void test_tlm_stale(void)
{
  start(8, 16);
  write(IRQ_EN, 1u << 9);

  // The timeout write and the strobe act at the same edge s, so since is 0
  // after s and reaches 10 after s + 10. Cycle s + 11 is the first stale one.
  dpc_ref_write(TLM_TIMEOUT, 10, 0xF, 0);
  strobe(6144, 6400);
  // A read acts at the next edge and returns the cycle that edge ends
  step(9);
  check("tlm stale status before", (read(STATUS) >> 3) & 1, 0);
  check("tlm stale cause before", (dpc_ref_cause() >> 9) & 1, 0);
  check("tlm stale status", (read(STATUS) >> 3) & 1, 1);
  check("tlm stale cause at s + 11", (dpc_ref_cause() >> 9) & 1, 1);
  check("tlm stale irq one edge later", dpc_ref_irq(), 0);
  step(1);
  check("tlm stale irq at s + 12", dpc_ref_irq(), 1);

  // The strobe commits at s + 33, and the first split-only update launches
  // in the idle cycle s + 34 and commits at s + 66
  int kinds[70] = {0};
  for (int k = 13; k < 70; k++) {
    step(1);
    if (dpc_ref_committed()) kinds[k] = dpc_ref_commit_kind();
  }
  // Launches at s + 1, s + 34 and s + 67
  check("tlm stale launches", dpc_ref_get("launches", 0), 3);
  int strobe_edge = -1, split_edge = -1;
  for (int k = 13; k < 70; k++) {
    if (kinds[k] == 1) strobe_edge = k;
    if (kinds[k] == 2 && split_edge < 0) split_edge = k;
  }
  check("tlm stale strobe commit", strobe_edge, 33);
  check("tlm stale split commit", split_edge, 66);
}

static void test_alert(void)
{
  start(8, 16);
  write(CTRL, EN | ALERT_EN);
  write(IRQ_EN, 1u << 14);
  step(2);

  // Alert high at edge a: stage one at a, stage two at a + 1, so the
  // synchronized alert is high in cycle a + 2 and acts at edge a + 2
  dpc_ref_step(1, 0, 0, 0, 0, 0, 1);
  check("alert level at a", dpc_ref_level(5), 0);
  dpc_ref_step(1, 0, 0, 0, 0, 0, 1);
  check("alert level at a + 1", dpc_ref_level(5), 0);
  check("alert cause at a + 1", (dpc_ref_cause() >> 14) & 1, 0);
  dpc_ref_step(1, 0, 0, 0, 0, 0, 1);
  check("alert level at a + 2", dpc_ref_level(5), 256);
  check("alert cause at a + 2", (dpc_ref_cause() >> 14) & 1, 1);
  check("alert irq at a + 2", dpc_ref_irq(), 0);
  dpc_ref_step(1, 0, 0, 0, 0, 0, 1);
  check("alert irq at a + 3", dpc_ref_irq(), 1);

  // Clearing the cause while the alert stays high leaves it clear
  dpc_ref_write(CAUSE, 1u << 14, 0xF, 0);
  dpc_ref_step(1, 0, 0, 0, 0, 0, 1);
  check("alert cause cleared", (dpc_ref_cause() >> 14) & 1, 0);
  dpc_ref_step(1, 0, 0, 0, 0, 0, 1);
  check("alert irq falls after the clear", dpc_ref_irq(), 0);
}

static void test_sensor_stale(void)
{
  start(8, 16);
  write(STALE_CFG, (2u << 16) | 5);
  write(SNS_EN, 0x1);
  write(CLUSTER0, 0x1);
  write(THRESH, (50u << 16) | (60u << 8) | 70u);
  write(CTRL, EN | DROOP_EN);
  step(2);

  // A valid sample at edge v clears the counter at v + 1, and the counter
  // reaches 5 after v + 6, so cycle v + 7 is the first stale one
  dpc_ref_step(1, 0x1, 200, 0, 0, 0, 0);
  step(6);
  check("sensor stale cause at v + 6", dpc_ref_cause() & 1, 0);
  check("sensor stale level at v + 6", dpc_ref_level(0), 0);
  step(1);
  check("sensor stale cause at v + 7", dpc_ref_cause() & 1, 1);
  check("sensor stale level at v + 7", dpc_ref_level(0), 0);
  step(1);
  check("sensor stale level at v + 8", dpc_ref_level(0), 128);

  // A valid sample ends it: the severity is that of the sample at once
  dpc_ref_step(1, 0x1, 200, 0, 0, 0, 0);
  check("sensor stale status", (read(STATUS) >> 8) & 1, 1);
  check("sensor stale ended", (read(STATUS) >> 8) & 1, 0);
}

static void test_drain(void)
{
  start(8, 16);
  write(HOLD, 0);
  write(RELEASE, (1u << 16) | 16);
  write(CTRL, EN);
  write(CLUSTER0, 16u << 16);
  step(3);
  check("drain level before", dpc_ref_level(0), 16);

  // EN falls at edge d, so the state is DRAIN after d + 1, the level falls
  // at d + 2 and the state is OFF after d + 3
  dpc_ref_write(CTRL, 0, 0xF, 0);
  step(1);
  check("drain state at d", dpc_ref_state(), DPC_STATE_ON);
  step(1);
  check("drain state at d + 1", dpc_ref_state(), DPC_STATE_DRAIN);
  check("drain level at d + 1", dpc_ref_level(0), 16);
  step(1);
  check("drain level at d + 2", dpc_ref_level(0), 0);
  check("drain state at d + 2", dpc_ref_state(), DPC_STATE_DRAIN);
  step(1);
  check("drain state at d + 3", dpc_ref_state(), DPC_STATE_OFF);

  // Same drain with a severity-3 sample at edge d + 1: its cluster severity
  // is registered at d + 2, when the applied level reaches 0, so the block
  // stays in DRAIN and the droop throttles at d + 3
  write(THRESH, (100u << 16) | (120u << 8) | 140u);
  write(SNS_EN, 0x1);
  write(CLUSTER0, (16u << 16) | 0x1);
  write(CTRL, EN | DROOP_EN);
  step(3);
  dpc_ref_write(CTRL, DROOP_EN, 0xF, 0);
  step(1);
  dpc_ref_step(1, 0x1, 90, 0, 0, 0, 0);
  check("drain droop state at d + 1", dpc_ref_state(), DPC_STATE_DRAIN);
  step(1);
  check("drain droop level at d + 2", dpc_ref_level(0), 0);
  step(1);
  check("drain droop state at d + 3", dpc_ref_state(), DPC_STATE_DRAIN);
  check("drain droop level at d + 3", dpc_ref_level(0), 256);
}

// =============================================================================
// Register ranges
// =============================================================================

static void refused(const char *what, int addr, uint32_t value, int strb)
{
  char     name[80];
  int32_t  before = 0, after = 0;

  dpc_ref_read(addr, &before, 0);
  step(1);
  int resp = dpc_ref_write(addr, (int32_t)value, strb, 0);
  step(1);
  dpc_ref_read(addr, &after, 0);
  step(1);

  snprintf(name, sizeof(name), "%s SLVERR", what);
  check(name, resp, DPC_RESP_SLVERR);
  snprintf(name, sizeof(name), "%s unchanged", what);
  check(name, after, before);
}

static void test_ranges(void)
{
  start(4, 8);
  write(THRESH, (10u << 16) | (20u << 8) | 30u);

  refused("SEV_LEVEL1 257", SEV_LEVEL1, 257, 0xF);
  refused("SEV_LEVEL3 511", SEV_LEVEL3, 511, 0xF);
  refused("CEIL 300", CEIL0 + 8, 300, 0xF);
  refused("FLOOR 257", CLUSTER0, 257u << 16, 0xF);
  refused("K_SHORT 21", AVG_K, (4u << 8) | 21, 0xF);
  refused("K_LONG 31", AVG_K, (31u << 8) | 4, 0xF);
  refused("RELEASE STEP 0", RELEASE, (16u << 16) | 0, 0xF);
  refused("RELEASE INTERVAL 0", RELEASE, 8, 0xF);
  refused("SAFE_DEMAND 4097", SAFE_DEMAND, 4097, 0xF);
  refused("ICC_STEP 8191", ICC_STEP, 8191, 0xF);
  refused("THRESH TH1 < TH2", THRESH, (10u << 16) | (40u << 8) | 30u, 0xF);
  refused("THRESH TH2 < TH3", THRESH, (25u << 16) | (20u << 8) | 30u, 0xF);
  refused("THRESH byte 1 only", THRESH, 50u << 8, 0x2);
  refused("POWER read-only", POWER, 1, 0xF);

  check("THRESH in order", write(THRESH, (30u << 16) | (30u << 8) | 30u), DPC_RESP_OKAY);
  check("SEV_LEVEL1 256", write(SEV_LEVEL1, 256), DPC_RESP_OKAY);
  check("unmapped word DECERR", write(GAP, 1), 3);
  check("OFFSET of sensor 4 with NS 4 DECERR", write(OFFSET0 + 16, 1), 3);
  check("CLUSTER 8 with NC 8 DECERR", write(CLUSTER0 + 32, 1), 3);
  check("OFFSET reads sign-extended", (write(OFFSET0, 0x80), read(OFFSET0)), 0xFFFFFF80u);
}

// =============================================================================
// Late accesses
// =============================================================================

// A write given one edge late with lag 1 must leave the model where the same
// write given in time does
static void test_lag(void)
{
  int64_t on_time[40], late[40];

  for (int pass = 0; pass < 2; pass++) {
    start(8, 16);
    for (int k = 0; k < 40; k++) {
      if (pass == 0 && k == 10) dpc_ref_write(CTRL, EN, 0xF, 0);
      if (pass == 0 && k == 12) dpc_ref_write(CLUSTER0 + 12, 77u << 16, 0xF, 0);
      step(1);
      if (pass == 1 && k == 10) dpc_ref_write(CTRL, EN, 0xF, 1);
      if (pass == 1 && k == 14) dpc_ref_write(CLUSTER0 + 12, 77u << 16, 0xF, 3);
      int64_t value = dpc_ref_level(3) | ((int64_t)dpc_ref_state() << 16);
      if (pass == 0) on_time[k] = value;
      else late[k] = value;
    }
  }

  int differ = 0;
  for (int k = 14; k < 40; k++) differ += on_time[k] != late[k];
  check("lag replay", differ, 0);
  check("lag level reached", late[39] & 0xFFFF, 77);
}

// =============================================================================
// Main
// =============================================================================

int main(int argc, char **argv)
{
  (void)argc;
  (void)argv;

  test_split();
  test_pi();
  test_icc();
  test_average();
  test_energy();
  test_overrun();
  test_release();
  test_pattern(16);
  test_pattern(4);
  test_droop();
  test_tlm_stale();
  test_alert();
  test_sensor_stale();
  test_drain();
  test_ranges();
  test_lag();

  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
