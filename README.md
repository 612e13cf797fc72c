# Marmolada-VRM

This repository holds two blocks for a SmartNIC, each usable alone, with the
prefix `mrm_`. They share only generic wrappers: the AXI4-Lite slave, its
package and the synchronizers.

Marmolada-VRM, the regulator, is a one-to-eight-phase digital buck controller
for a 0.75 V, 240 A SmartNIC core rail fed from 12 V. It adds phases ahead of
load from host hints, sheds them on a decaying load estimate, drives a 16-bit
dithered DPWM and runs a fixed-point compensator with exact Vin feedforward
that matches its C reference model bit for bit.

The droop-response and power-capping controller (DPC) throttles the NIC's
packet core clusters. A droop path lowers the issue enables of the clusters
near a drooping on-die sensor within three clock edges, and a power-cap path
holds rail power and current under two PI power limits and a current limit
from telemetry. Every arithmetic path matches its C reference model bit for
bit.

Both are SystemVerilog at one clock of 360 MHz in ASAP7.

| Block | Top | File list | Specification | Interface | Register header |
|---|---|---|---|---|---|
| Regulator | `mrm_top` | `rtl/mrm.f` | Block Specification (`doc/specification.rst`) | Interface Specification (`doc/interface.rst`) | `sw/mrm_regs.h` |
| DPC | `mrm_dpc_top` | `rtl/mrm_dpc.f` | DPC Block Specification (`doc/dpc_specification.rst`) | DPC Interface Specification (`doc/dpc_interface.rst`) | `sw/mrm_dpc_regs.h` |

## Regulator

### Block diagram

```
                 AXI4-Lite                          i_phase_ready/fault
                     |                                     |
              +------v-------+    +-----------+      +-----v------+
              | axil_slave   |    | timebase  |      | sync       |
              | regfile      |<-->| hint_sched|      +-----+------+
              +--+---+----+--+    +-----+-----+            |
            cfg  |   |    | causes      | hold/prearm      |
                 |   |    |             v                  v
 i_imon ---> +---v---+-+  |      +------+------+     +-----+------+
             | sense    |-+----->| phase_mgr   |<--->| protect    |---> truncate,
 i_verr ---> | imon,volt|  itot  | ranks, est, |     | OC OV UV   |     drive_ok,
 i_vin  ---> +--+---+---+        | balance     |     | causes     |     force_low
                |   |            +--+------+---+     +-----+------+
          error |   | vin, itot     | set,  | bank         |
                v   v               | trims | select       |
            +---+---+---+  FF  +----+---+   v              |
            | comp      |<-----| div_arb |  +----------+   |
            | law, FF,  |      | srt4    |  | dpwm     |<--+
            | soft start|----->+---------+  | 8 chans  |---> o_pwm[8], o_phase_en[8]
            +-----+-----+  duty, fast       +----------+
                  +------------------------------^
```

### Features

- One to eight phases, 400 kHz to 1 MHz per phase, carriers spaced 360/N
  degrees and re-spaced at period boundaries.
- Three-pole, two-zero compensator in parallel form with a full-precision
  saturating integrator, conditional integration on duty limits, the fast
  path and cycle-by-cycle current limit, four coefficient banks with a shadow
  set and bumpless switching that moves only the DC part of P, optional load
  line whose droop current passes a first-order low-pass.
- Soft start in three steps (open duty ramp, closed ramp of the loop's own
  target, done) with diode emulation, a pre-bias-safe hand-over preset and a
  soft-start timeout.
- Exact Vref/Vin feedforward from a radix-4 SRT divider with a carry-save
  remainder, shared with the current-sharing quotient.
- 16-bit duty with first-order sigma-delta dither, minimum on and off times,
  pulse skipping with diode emulation, and a slot bias correction that gives
  every carrier slot the same mean duty.
- A per-phase carry of short on-counts, with diode emulation on or off, that
  fires pulses of exactly the minimum on time, so the delivered duty reaches
  zero, and under emulation an output rule that skips pulses while every
  phase is in discontinuous conduction and the error averaged over 16 samples
  puts the output above its target by a margin that follows the pulse of the
  load. The closed ramp of soft start ends on the same flag.
- Phase current ramps over 8 periods on add and shed, with the balance loop
  on or off, from an on-count step sized from the total current.
- Load-step fast path with a level trigger and a slope trigger on the raw
  error, armed only once the error has settled, and per-phase current
  balance with calibrated IMON.
- Phase adding from host hints ahead of load and shedding on a decaying load
  estimate.
- Cycle-by-cycle overcurrent, OV, UV, Vin UV and power-stage fault handling
  with latched causes and an interrupt.

## DPC

### Block diagram

```
   AXI4-Lite            i_sns_valid/code[8]          i_tlm_valid/volt/curr
       |                        |                              |
 +-----v------+          +------v-------+               +------v-------+
 | axil_slave |   cfg    | droop        |               | tlm          |
 | dpc_regfile|--------->| thresholds,  |               | interval,    |
 | causes,irq |<---------| stale, stats |               | hold, stale  |
 +-----+------+  status  +------+-------+               +------+-------+
       |                        | cluster severity             | launch
       |                        v                              v
       |                 +------+-------+  cap levels   +------+-------+
 i_alert --> sync ------>| throttle     |<--------------| cap          |
       |                 | target, hold,|               | P, avg, E,   |
       v                 | release,     |               | PI x2, Icc,  |
     o_irq               | pattern      |               | class split  |
                         +------+-------+               | (one mult)   |
                                |                       +--------------+
                                v
                     o_issue_en[16], o_level[16]
```

### Features

- Eight droop sensors with per-sensor enable and calibration offset, three
  ordered thresholds, severity 0 to 3 mapped to three levels, an 8-bit sensor
  mask per cluster, stale detection with a stale severity, and the lowest
  corrected code and a count of severe entries per sensor.
- Sensor sample to throttle level and first blocked cycle at level 256 in
  three clock edges.
- Telemetry capture with its interval, a one-deep holding register with
  overrun count, and a stale timeout that replaces the cap demand by a safe
  demand.
- Power, a 64-bit energy count, short and long exponential averages with a
  fixed 20 fraction bits, two PI power limiters with anti-windup and a current
  limiter with step and hysteresis, all on one shared two-stage multiplier in
  a fixed 32-cycle update.
- Cap demand in cluster-levels, split over four priority classes with a
  ceiling each, as q or q + 1 levels per cluster, with no divider.
- Per-cluster target from the droop level, the cap level, an alert level and
  a software floor, applied at once and released by a programmed step and
  interval after a hold. Disabling drains the levels with the droop path
  armed, and reset alone is an immediate fail-open.
- Issue enables from one shared bit-reversed counter with a per-cluster
  offset, so that blocked cycles of the clusters do not line up, and 64-bit
  blocked-cycle counters with a high-word snapshot.

## Documents

- Block Specification (`doc/specification.rst`) and DPC Block Specification
  (`doc/dpc_specification.rst`): behaviour, number formats and timing.
- Interface Specification (`doc/interface.rst`) and DPC Interface
  Specification (`doc/dpc_interface.rst`): ports, registers, reset and access
  rules.
- Design Review (`doc/design_review.rst`): faults found in the plans of both
  blocks and the tests that cover them.
- Formal Proofs (`doc/formal.rst`): what each proof shows and its size.
- Implementation (`doc/implementation.rst`): constraints, synthesis, layout,
  the equivalence proof and the gate-level tests.
- Test Plan (`doc/test_plan.rst`) and DPC Test Plan (`doc/dpc_test_plan.rst`):
  the tests and cover points of every feature, mode, invariant, corner case
  and review finding, and the coverage goals and results.
- Register headers for software: `sw/mrm_regs.h`, `sw/mrm_dpc_regs.h`.
- Team tools and versions: `tools/README.rst`.

## Build and test

The test command is `make test`. CI runs `bash .ci/run`, which installs the
distribution packages it needs, calls `make lint` and `make elab`, and then
runs `make formal` and `make formal-controls`, then `make mutants`,
`make test` and `make coverage` together. Every step prints its log whole,
with its exit code and wall time, when it ends, and CI fails if any step
fails.

Every line of the test list gives its seed, which the runner passes to the
simulator and, as `+SEED`, to the testbench. The seed drives the testbench's
own generator, the plant's noise and the bus timing, and a top-level run
without one fails. Every top-level line has a seed of its own. The
`top_random_*` and `dpc_random_*` lines change modes at random while the
block runs and differ only in their seed. The regulator's lines are named
`top_*` and the unit benches by their unit, and the DPC's lines `dpc_*`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both shipped file lists, `rtl/mrm.f` and `rtl/mrm_dpc.f`, waivers with reasons in `rtl/lint_waivers.vlt` |
| `make test` | Every line of `dv/tests/cases/tests.txt` (unit benches, the C model tests and top-level tests of both blocks against their plants) in the simulator, in parallel |
| `make test-verilator` | The same list in Verilator, built once per testbench with coverage on and every line run from its build |
| `make coverage` | The whole list in Verilator from the same builds, then line and branch coverage of each block's RTL and the cover points of its test plan (Test Plan and DPC Test Plan, section 8), failing below 90% of lines or branches of either block or on a cover point not hit |
| `make elab` | Elaboration check of both blocks by the synthesis tool: no latch, loop, undriven or multiply driven net |
| `make mutants` | The deliberate one-line faults of `dv/mutants/mutants.tsv` (test bugs applied to a copy, never to the product) for the units listed in `dv/mutants/ci_units.txt`, each against its test, with the equivalence proofs of survivors |
| `make formal` | SymbiYosys proofs of the divider, bus slave, DPWM phase, hint table, scheduler, event log, phase drive path and protection causes, and of the DPC's issue-enable pattern, release, blocked-count snapshots, register file and telemetry launch, at small sizes or block size (Formal Proofs, `doc/formal.rst`) |
| `make formal-controls` | Each DPC proof on a copy of the RTL with a one-line fault of `dv/formal/controls.tsv`, which must make it fail |
| `make synth` | Synthesis and timing of the whole regulator at the ASAP7 slow corner, 360 MHz |
| `make synth-dpc` | Synthesis and timing of the whole DPC at the ASAP7 slow corner, 360 MHz (`syn/mrm_dpc_top.sdc`) |
| `make pnr` | Synthesis, layout of the whole regulator by the ASAP7 OpenROAD flow scripts at the WC and BC corners (`syn/config.mk`, `syn/mrm_top.sdc`), the equivalence proof of the routed netlist, and last `syn/check_layout.py`, which prints the figures and fails on a missing report, an unrouted net, a router DRC violation or negative slack |
| `make equiv` | The equivalence proof of the last routed netlist against the RTL alone |
| `make gls` | Synthesis, then `top_loop_fixed_1` and `top_static_acc_1` built with GATE_LEVEL and the reset bench `dv/gls/tb_gls_reset.sv` on the synthesized netlist (`GLS_NETLIST` names another netlist) |
| `make pnr-dpc` | The same steps for the whole DPC (`syn/config_dpc.mk`, `syn/mrm_dpc_top.sdc`): synthesis, layout at the WC and BC corners, the equivalence proof of the routed netlist and `syn/check_layout.py` on its reports |
| `make equiv-dpc` | The equivalence proof of the last routed DPC netlist against the RTL alone |
| `make gls-dpc` | Synthesis of the DPC, then `dpc_droop_latency`, `dpc_regs`, `dpc_icc` and `dpc_random_1` built with GATE_LEVEL and the reset bench `dv/gls/tb_gls_dpc_reset.sv` on the synthesized netlist (`GLS_DPC_NETLIST` names another netlist) |

CI runs `make coverage` but not `make test-verilator`, because the coverage
step already runs every line of the list in Verilator and fails on the same
failures. Both targets share the builds in `build/verilator`, and Verilator
skips a build whose sources and options have not changed, so either target
run after the other only reruns the tests.

Every simulator run, Verilator run and proof file takes one of a pool of run
slots, one per core, through `dv/with_slot.sh` while it runs. The formal
proofs and their controls run first, alone, and then the test list, the
mutants and the coverage runs share the slots, so that the cores left idle by
the tail of one step go to the others. The time limit of a run starts when it
has its slot. The Verilator builds and the mutants' equivalence proofs run
outside the pool.

Both test runners start the longest lines first, from the run times in
`dv/tests/cases/times.txt`, and start a line without a figure before all
others. The table is written by `dv/tests/times.py` from the results of
`make test` and `make test-verilator`, each run on its own, because under
`.ci/run` a line's time includes its wait for a slot. Its figures come from a
partial run on a loaded machine, and 96 of the 240 lines have no figure in
either column. The Verilator builds leave the code that runs once
unoptimized, which shortens the build of each testbench and changes neither
the runs nor their coverage data.

The present tree was timed in one run of `.ci/run` on a clean clone with an
empty HOME on this 8-core machine, with no other job running. It took 1,765 s
(29.4 minutes), within the half hour aimed at. The CI run of the previous
landing, on the same RTL and test list, reported 2,891 s (48.2 minutes) on
its own machine, so the half hour is not met on every machine. The formal
proofs and their controls ran first, alone, and then the three other steps
shared the run slots. The coverage step was the last to end and set that time.

| Step | Wall time in that run | Result |
|---|---|---|
| `make lint`, `make elab` | under 10 s | passed |
| `make formal` | 153 s | passed, 19 of 19 |
| `make formal-controls` | 34 s, beside `make formal` | passed, 9 of 9 |
| `make mutants` | 1,114 s | passed, 44 killed, 15 proved equivalent, 1 waived |
| `make test` | 1,201 s | passed, 240 lines, 214 passed, 26 known issues |
| `make coverage` | 1,606 s | passed |

A run on two cores was not timed.

The simulator, synthesis, layout and equivalence tools are named only in
`tools/`, whose README gives their versions and the step each one runs.
The synthesis, layout, equivalence and gate-level targets of both blocks need
the ASAP7 platform of the OpenROAD flow scripts in `$FLOW_HOME` and are not
part of CI. Synthesis and layout take as many threads as the machine has
cores, and `NPROC=4` (or `NUM_CORES=4` for the layout alone) on the make
command line lowers that on a shared machine. Each target records its wall
time in `build/wall_time/`.

## Measured results

The figures below were measured in simulation against the C plants, in
Verilator for coverage, or by the synthesis tool, with the make target named
in each row. The simulation figures come from one run of the whole test list
on a clean clone of this release.

### Regulator

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Static accuracy, mean Vout minus the load-line setpoint over 200 us, 5 to 240 A, 10.8 to 13.2 V, load line on and off | within 0.5 mV | -0.011 to +0.034 mV | `make test` (`top_static_acc_*`) |
| Current sharing above 50% load, +-10% DCR, +-3% sense gain, calibrated, BAL_KP 832 | within 3% of the mean | 2.49% at 120 A, 1.26% at 240 A | `make test` (`top_sharing_*`) |
| Phase spread with the balance loop off, 8 phases, +-10% DCR (Block Specification, section 8.8) | within 12.63% at 120 A, 11.63% at 240 A | 10.62% at 120 A, 10.70% at 240 A | `make test` (`top_spread_nobal`) |
| Hinted step 40 to 200 A at 1 A/ns, two phases, hint 60 us ahead | at most 30 mV | 20.4 mV and 16.4 mV (two seeds) | `make test` (`top_hint_step*`) |
| The same step without a hint | reported only | 47.2 mV | `make test` (`top_nohint_step`) |
| Overload recovery, 15, 25 and 100 us in current limit at 1 MHz and 400 kHz, then 120 A, and the unhinted step on two phases held by their limits | at most 20 mV, no OV | 5.8 to 8.8 mV, no OV | `make test` (`top_ovl_recovery_*`, `top_overload_step`) |
| Start-up from 0 V, 0.7 V and 0.9 V, 8 phases, 400 kHz and 1 MHz, skip on and off, 5 and 30 A per phase, 10.8 and 13.2 V, SS_STEP by the rule of the Block Specification, section 5.5, at most 32 | no more than 10 mV over the setpoint or pre-bias, no sink over 1 A above target in diode emulation, output within 10 mV of target after emulation is released, no overcurrent or cause in soft start, static accuracy | 48 of 48 starts pass, worst overshoot 5.16 mV, output at most 9.13 mV from target after the release, mean errors within 0.057 mV | `make test` (`top_startup_8ph_*`) |
| The same start-up matrix with 1 and 2 phases | as above | 66 of 96 starts pass (see known issues) | `make test` (`top_startup_1ph_*`, `top_startup_2ph_*`) |
| 8 phases, 1 MHz, 13.2 V, 5 A, skip mode, pre-biased at 0.7 V | at most 10 mV overshoot | 0.59 mV | `make test` (`top_lr4_8ph_1mhz_prebias`) |
| Skip mode, phase added at 130 A on 4 phases at 400 kHz | sharing within 3% | 2.54% | `make test` (`top_skip_add_130a`) |
| Two phases at 5 A each in skip mode | both fire | 239 pulses each, 0.12% apart | `make test` (`top_skip_two_400khz`) |
| Step 40 to 200 A after a 240 to 120 A release, 400 kHz, load line off, both triggers on | no entry after the release, entry within 6 cycles of its sample | no entry, entry 3 cycles after the strobe | `make test` (`top_fp_step_400khz_ll0`) |
| The same releases at 400 kHz with the load line on at the recommended LL_K 7, and 240 to 120 A at 1 MHz | as above, every release overshoot printed | no entry and no OV after any of them (240 to 40 A at 400 kHz: 89.6 mV load line off, 61.6 to 63.0 mV over the load-line setpoint at LL_K 7) | `make test` (`top_fp_release_400khz_ll0_*`, `top_fp_release_400khz_ll1_k7_*`, `top_edge_c_1mhz`, `top_fp_step_*`) |
| 240 to 40 A release at 1 MHz and 800 kHz | as above | missed: 53 level-trigger entries after an 83.4 mV overshoot, no OV (see known issues) | `make test` (`top_fp_release_1mhz_*`, `top_fp_release_800khz_ll1_k7`) |
| Fast-path exit by FP_EXIT with the load line on, 1 MHz and 400 kHz (Design Review, RL1) | exit when e rises above FP_EXIT | entry 21.6 mV under the setpoint of the droop, exit after 2 updates | `make test` (`top_fp_exit_*`) |
| Light load in skip mode, 0.5 A on two phases and 0.3 A on one | within 0.5 mV | +0.393 mV and +0.405 mV | `make test` (`top_light_skip_*`) |
| Phase current ramp with the balance loop off, 120 A, 8 phases, 12 V | each period within 25% of I0 of the linear ramp | ramp out 5.3% (1 MHz) and 9.8% (400 kHz), ramp in 6.3% and 3.6% | `make test` (`top_ramp_nobal_1mhz`, `top_ramp_nobal_400khz`) |
| Start at no load with the reset SKIP_MARGIN (Design Review, RL3) | soft start ends before SS_TIMEOUT | closed 103.5 to 122.5 us after RAIL_EN against 1638.4 us | `make test` (`top_ss_noload`) |
| Bank change, every ordered bank pair, e held constant, and identical banks changed 0 to 10 updates after an error step (Design Review, RL2) | duty of the change update within 1 LSB of the same update without the change, and the same u sequence as with no change | 0 LSB at the change, 1 LSB at the next update, identical u sequences bit for bit | `make test` (`comp`) |
| Sample to duty command | at most 20 cycles | 15 cycles | `make test` (`top_loop_fixed_*`) |
| Compensator against its double-precision twin, 100,000 unsaturated updates | within 2 LSB | u 0.53 LSB of Q2.22, duty 0.50 LSB of Q0.16 | `make test` (`comp`) |
| IMON strobe to the end of a pulse over the limit | at most 5 cycles, one truncation per over-limit strobe of the plant | 2 cycles, 7 of 7 on phase 7 | `make test` (`top_overload_*`, `top_imon_same_cycle`) |
| Divider, exhaustive at 10 bits and 200,000 random full-width operands | q x d + r = a, r < d | no error | `make test` (`div_srt4`) |
| Deliberate one-line faults of the regulator units (M01 to M30, test bugs applied to copies) | each caught by its test or proved equivalent, at most two waived | 22 caught, 7 proved equivalent, 1 waived (M10) | `make mutants` |
| Line coverage of the regulator's RTL after exclusions, whole test list | at least 90% | 99.6% (2776 of 2786) | `make coverage` |
| Branch coverage of the regulator's RTL after exclusions | at least 90% | 98.8% (1203 of 1217) | `make coverage` |
| Cover points of the test plan | every one hit | 76 of 76 | `make coverage` |
| Synthesis at 2.78 ns, ASAP7 slow corner, by the tool's layout estimate | no negative slack | +6 ps, 84,941 cells, 15,429 registers, 12,197 um2 | `make synth` |

### Layout of the regulator

The whole regulator was laid out in one piece, with no reduction in size,
from the RTL of release 1.2.1. The figures below come from the routed layout,
timed after extraction at both corners, and from the gate-level simulations
of the synthesized netlist. WC is the slow corner (SS, 0.63 V, 100 C) and BC
the fast one (FF, 0.77 V, 25 C). The DPC has a layout of its own, described
after its results below.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Setup slack at 2.78 ns, WC | no negative slack | +253.3 ps | `make pnr` |
| Hold slack, WC | no negative slack | +44.6 ps | `make pnr` |
| Setup slack, BC | no negative slack | +1015.5 ps | `make pnr` |
| Hold slack, BC | no negative slack | +17.6 ps | `make pnr` |
| Hold buffers inserted by the hold repair | reported only | 1,166 | `make pnr` |
| Cells after layout | reported only | 91,459 logic cells (hold and clock buffers included), 105,342 tap and fill cells | `make pnr` |
| Cell area, core and die | reported only | 12,776 um2 of cells, core 24,321 um2, die 25,658 um2 | `make pnr` |
| Core utilization | reported only | 52.5% | `make pnr` |
| Routing | no unrouted net, no router DRC violation | 98,810 signal nets, 0 unrouted, 0 violations | `make pnr` |
| Slew, capacitance and fanout limits | no violation | 0 violations | `make pnr` |
| Routed netlist against the RTL | proved equal | equivalent (exit 0) | `make pnr` |
| `top_loop_fixed_1` on the synthesized netlist | passes | 521 checks passed | `make gls` |
| Static accuracy on the synthesized netlist, `top_static_acc_1` (10.8 V, 5 to 240 A) | within 0.5 mV | -0.011 to +0.005 mV, 488 checks passed | `make gls` |
| Control outputs after reset from X, synthesized netlist | never unknown | 433 checks passed | `make gls` |

The port delays are counted from a virtual clock at the estimated tree
insertion, and the hold uncertainty is 10 ps against the 50 ps of setup
(Implementation, section 2). The table below gives the hold buffers counted
by the same layout script for each constraint set on the release 1.0 RTL,
and for the present set on the release 1.1, 1.2 and 1.2.1 RTL.

| Constraints | Hold buffers | WC setup | BC hold | Layout logic cells |
|---|---|---|---|---|
| Release 1.0: ideal port clock, 50 ps setup and hold uncertainty | 12,498 | +18.9 ps | +7.6 ps | 93,670 |
| Virtual port clock at 190 ps, 50 ps hold uncertainty | 10,458 (4 hold violations left) | +212.5 ps | +8.7 ps | 91,763 |
| Virtual port clock and 10 ps hold uncertainty | 840 | +300.7 ps | +18.0 ps | 82,109 |
| The same on the release 1.1 RTL | 855 | +229.2 ps | +16.7 ps | 83,110 |
| The same on the release 1.2 RTL | 824 | +205.7 ps | +14.0 ps | 90,474 |
| The same on the release 1.2.1 RTL | 1,166 | +253.3 ps | +17.6 ps | 91,459 |

Most of the 12,498 buffers were not on port paths. They padded about 7,400
short register-to-register paths (an enable mux feeding back into its own
flop, for example), because a 50 ps hold uncertainty exceeds the clock-to-Q
and logic delay of such a path at the fast corner. The virtual port clock
removed about 2,000 of them and the hold uncertainty the rest.

The latest path at WC runs from `i_vin_data` into the Vin accumulator of the
voltage sense unit, and the shortest at BC runs from the feedforward register
of the compensator into the copy that its update reads (`make pnr`). The
latest path of the synthesis estimate runs from the product register of the
compensator to the flag that tells whether the P shift of a bank change fits
its range (`make synth`). The wall times below were measured in one run of
`make pnr NPROC=6` and `make gls NPROC=6` on 8 cores.

| Step | Wall time |
|---|---|
| Synthesis | 24 s |
| Layout, floorplan to GDS | 193 s |
| Equivalence proof of the routed netlist | 80 s |
| Gate-level tests (`make gls`, after synthesis) | 76 s |

### DPC

The DPC figures below were measured at the top level against its C model and
plant, NS = 8 and NC = 16, with the settings that section 9 of the DPC Block
Specification recommends (AVG_K 0x0A04, PL1 kp 8192 and ki 256, PL2 kp 4096
and ki 8192). Every `dpc_*` top-level run compares `o_level`, `o_issue_en`
and `o_irq` with the model in every cycle and every register read, and
reported no mismatch.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Sensor sample at or below a threshold to level and to the first blocked cycle at level 256 | at most 3 clock edges | 3 and 3 edges (60 trials) | `make test` (`dpc_droop_latency`) |
| First blocked cycle after a level change to L below 256, every L and cluster | within 768 / L cycles (DPC Block Specification, section 4.4) | at most 2.46 x 256 / L | `make test` (`dpc_unit_throttle`) |
| Levels and enables against the C model, every cycle | bit exact | no mismatch in any `dpc_*` top-level run | `make test` (`dpc_*`) |
| Cap update against the C model, every update | bit exact | no mismatch; every commit of `dpc_dp3` (4,602) read back and compared | `make test` (`dpc_*`, `dpc_unit_cap`) |
| Enabled count of a cluster over any 256 cycles at a constant level | exactly 256 - L | exact in every window (port assertion in every run) | `make test` (`dpc_*`) |
| Enabled clusters in a cycle at one common level | within one of NC x (256 - L) / 256 | worst deviation 0.938 | `make test` (`dpc_dp1`) |
| Disable while every cluster is at 256, and while capped | levels drain through hold and release | 256 to 0 in 10 steps of 20 cycles after the hold, droop during the drain throttles | `make test` (`dpc_drain`) |
| Release of the applied level | never faster than RELEASE_STEP per RELEASE_INTERVAL, never below the target | no violation (port assertion in every run) | `make test` (`dpc_*`) |
| Long average, offered load 30% over PL1 (138.7 W against 106.7 W), after 5 long time constants | within 1% of PL1 | +0.002% | `make test` (`dpc_pl1`) |
| Short average, burst 50% over PL2 (39.9 W to 138.7 W, PL2 92.5 W), after 3 short time constants | over PL2 by no more than 2% | +0.44% | `make test` (`dpc_pl2`) |
| The same targets with 1, 4 and 16 clusters in class 0 and with an empty class, one coefficient set | as above | PL1 within 0.002%, PL2 at most 0.68% over | `make test` (`dpc_dp4`) |
| First-droop minimum of an all-cluster burst from idle, without and with the droop path | reported only | 0.7228 V both, 32.9 mV below the loaded level | `make test` (`dpc_first_droop`) |
| First-droop minimum of an all-cluster load ramp from idle over 10, 50 and 200 ns, without and with the droop path | reported, and higher with the droop path wherever its first blocked cycle comes before the minimum | 10 ns: 0.7681 V without, 0.7671 V with, response after the minimum. 50 ns: 0.7689 V and 0.7630 V, 200 ns: 0.7684 V and 0.7635 V, both missed (see known issues) | `make test` (`dpc_load_ramp_*`) |
| Top-level tests at NS = 4 and NC = 8 (registers and map, droop latency, pattern spread, PL1, PL2, drain, two random runs) against the C model at that size | as at the release size | 9 of 9 pass, no mismatch, 3 and 3 edges, PL1 -0.004%, PL2 +0.93% at most | `make test` (`dpc_ns4_nc8_*`) |
| Synthesis at 2.78 ns, ASAP7 slow corner, by the tool's layout estimate | no negative slack | +44 ps, 33,934 cells, 6,165 registers, 4,584 um2 | `make synth-dpc` |
| Line coverage of the DPC's RTL and the shared wrappers after exclusions, the `dpc_*` lines of the list | at least 90% | 100.0% (926 of 926) | `make coverage` (DPC part) |
| Branch coverage of the same | at least 90% | 99.5% (371 of 373) | `make coverage` (DPC part) |
| Cover points of the DPC Test Plan | every one hit | 64 of 64 | `make coverage` (DPC part) |
| Deliberate one-line faults of the DPC units (M31 to M60, test bugs applied to copies) | each caught by its test or proved equivalent, at most two waived | 22 caught, 8 proved equivalent, none waived | `make mutants` |
| Formal proofs: enables per window at a constant level, release rate and floor, 64-bit blocked-count reads, refused writes and threshold order, telemetry samples used once or counted (DPC Test Plan, section 9) | proved, each with a control that fails | 5 of 5 complete by k-induction at depth 2 (pattern at W = 4 to 6), 9 of 9 controls fail as they must | `make formal`, `make formal-controls` |

The first droop of a load step with no rise time reaches its minimum one
plant step (2.8 ns) after the step, a quarter period of the 100 MHz die
resonance, before any response of three clock edges can act. On load ramps
of 50 and 200 ns the droop path responds before the minimum, but the switching
of its blocked cycles rings the package and lowers the minimum (see known
issues). The synthesis
figure is an estimate. Its latest path runs from `i_rst_n` through the reset
gating of the bus slave to the AXI ready outputs, inside the port budgets.
The routed figures follow.

### Layout of the DPC

The whole DPC was laid out in one piece at NS = 8 and NC = 16, from the same
RTL as the figures above and with no change to it. Its constraints and layout
settings have the regulator's values (Implementation, section 8). The figures
below come from the routed layout, timed after extraction at both corners, and
from the gate-level simulations.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Setup slack at 2.78 ns, WC | no negative slack | +439.8 ps | `make pnr-dpc` |
| Hold slack, WC | no negative slack | +56.7 ps | `make pnr-dpc` |
| Setup slack, BC | no negative slack | +1367.8 ps | `make pnr-dpc` |
| Hold slack, BC | no negative slack | +22.5 ps | `make pnr-dpc` |
| Hold buffers inserted by the hold repair | reported only | 108 | `make pnr-dpc` |
| Cells after layout | reported only | 35,720 logic cells (hold and clock buffers included), 39,294 tap and fill cells | `make pnr-dpc` |
| Cell area, core and die | reported only | 4,737 um2 of cells, core 9,110 um2, die 9,928 um2 | `make pnr-dpc` |
| Core utilization | reported only | 52.0% | `make pnr-dpc` |
| Routing | no unrouted net, no router DRC violation | 37,144 signal nets, 0 unrouted, 0 violations | `make pnr-dpc` |
| Slew, capacitance and fanout limits | no violation | 0 violations | `make pnr-dpc` |
| Routed netlist against the RTL | proved equal | equivalent (exit 0) | `make pnr-dpc`, `make equiv-dpc` |
| `dpc_droop_latency` on the synthesized netlist, 60 trials | at most 3 clock edges, bit exact with the C model | passes, 12,896 checks | `make gls-dpc` |
| `dpc_regs`, `dpc_icc` and `dpc_random_1` on the synthesized netlist | bit exact with the C model | pass, 3,832, 7,645 and 385,035 checks | `make gls-dpc` |
| Control outputs (`o_issue_en`, `o_level`, `o_irq`, the AXI ready and valid outputs) after reset from X, synthesized netlist | fail-open values in reset and never unknown after it | 833 checks passed | `make gls-dpc` |

The latest path at WC runs through the carry chain of the long power average
in the cap unit, and the shortest at BC is the copy of the energy count into
its register. Every port has its own minimum and maximum delay on the virtual
port clock. The four top-level tests passed as many checks on the netlist as
in their RTL runs, and all five passed with the same counts on the routed
netlist (`GLS_DPC_NETLIST` set to `6_final.v`). The layout was run twice
from a clean build and gave the same figures. The wall times below are the
range of two runs of `make pnr-dpc` and `make gls-dpc` with `NPROC=4`, on 8
cores shared with other jobs.

| Step | Wall time |
|---|---|
| Synthesis | 11 to 17 s |
| Layout, floorplan to GDS | 152 to 197 s |
| Equivalence proof of the routed netlist | 33 to 44 s |
| Gate-level tests (`make gls-dpc`, after synthesis) | 25 to 36 s |

## Known issues

The tests that fail on the present design are listed in
`dv/tests/cases/known_issues.txt`. They run in every `make test` and are
reported, but do not fail it. None of them is a data corruption: the
bit-exact comparison with the reference model holds in every one of them,
and each is a figure of the plant that misses its limit. The items below
also list weaknesses that no failing test line shows.

### Regulator

| Item | Reason |
|---|---|
| Start-up with one and two phases | The start-up matrix programs SS_STEP by the rule of the Block Specification, section 5.5, capped at 32 (Test Plan, section 7.1). 30 of the 96 one- and two-phase starts miss a limit (release 1.1: 23), and every eight-phase start passes. At 1 MHz and 30 A one phase from 0 V reaches 62.3 to 63.2 A, past the 60 A limit of the test, and with skipping on the overcurrent cause stops the rail. One phase at 400 kHz settles slowly, five starts from 0 V do not settle by 1 ms, and mean errors reach -6.76 mV and +1.92 mV in the 200 us window. With skipping off at 400 kHz the output is up to 13.3 mV from its target after diode emulation is released (`top_startup_1ph_*`, `top_startup_2ph_*`). The skip-mode bias of release 1.1 is gone: `top_light_skip_1` and `top_light_skip_2` pass. |
| Start-up at the reset SS_STEP | The closed ramp ends with the output at most B = max(16 x tstep, 1024) below its target (Block Specification, section 5.5), and B grows past 8 mV above an SS_STEP of about 43. At the reset SS_STEP of 64 (B 11.75 mV) every eight-phase start with skipping off released diode emulation with the output 11.1 to 26.9 mV from its target, past the 10 mV of the start-up test, where the same starts at 32 pass. The start-up matrix therefore caps SS_STEP at 32 (Test Plan, section 7.1). An end band that does not grow with the step was tried (4 mV) and made one- and two-phase release overshoot worse, and was not adopted. |
| Start-up coefficients and release preset | The Block Specification names no recommended coefficient bank for a phase count and frequency, so every start loads the bank that the design routine of the C model gives for its phase count, period and Vin (Test Plan, section 7.1). The second preset at the end of the closed ramp does step the duty (2 phases, 0.7 V, 5 A, 10.8 V: D 4301 to 4443, 10.55 mV over target after the release against 7.49 mV without it), but without it a 0.9 V pre-bias start falls to undervoltage, and no condition that tells the two cases apart was found, so the preset is unchanged (Block Specification, section 5.5). |
| Light-load hold of the output rule | After a step down to a light load in skip mode the output rule holds the output about its margin plus half a pulse above its target until the integrator has wound down, which takes milliseconds at 0.3 A on one phase. `top_light_skip_1` (0.5 A on two phases) and `top_light_skip_2` (0.3 A on one phase) measure +0.39 mV and +0.41 mV over their window, inside 0.5 mV but close to it. A faster wind-down of the integrator while the rule skips is not built (Block Specification, section 5.5.2). |
| Fast path after a load release | Short on-counts are now carried in forced conduction, so the duty reaches zero and no 240 to 120 A release enters the fast path, and every 400 kHz release line with the load line off or at the recommended LL_K passes (`top_edge_c_1mhz`, `top_fp_step_1mhz_ll0`, `top_fp_release_400khz_ll0_*`, `top_fp_release_400khz_ll1_k7_*`). At 1 MHz and 800 kHz the 240 to 40 A release still rings. At 1 MHz with the load line off the output overshoots 83.4 mV, the integrator winds down while the duty stays between its limits, the phase current falls to -26.8 A against the 40 A load, the output comes back 20.5 mV low 11.9 us after the edge, and the level trigger enters 53 times, because each FP_MAX_ON pulse starts the ring again. The step that follows then enters 6 to 24 samples late on the level trigger (`top_fp_release_1mhz_*`, `top_fp_release_800khz_ll1_k7`). With the load line on and LL_K 0, below the smallest filter time constant, the 400 kHz 240 to 40 A release enters 50 times (`top_fp_release_400khz_ll1_*`). No OV trips, with OV_TH at its reset value. A fix would have to damp the compensator's response to the largest releases and is not built. |
| Balance edge lines outside the revised range | Section 8.7 of the Block Specification now ends BAL_KP at 832, from the derived gain margin. `top_edge_b_*`, `top_edge_c_*` and `top_edge_e_*` still run BAL_KP 1024 as probes beyond that range. Their trim-variation check (BAL_LIM / sqrt(2) rms over 40 updates at 400 kHz) is weak and cannot tell noise from oscillation at BAL_LIM 32. |
| Sink after the release of a pre-biased start | One phase started from 0.8 V at 1 A with skipping off (Design Review, RL3) now ends soft start on the output-rule flag at 193 us, with no sink in diode emulation, no fast-path entry and no OV. After emulation is released the mean phase current first rises to about half the ripple, and the loop's recovery takes the phase current to -8.88 A at 400 kHz and -3.82 A at 1 MHz, 1.04 A and 1.28 A past the normal valley of a 1 A load, against the 1 A the test allows (`top_rl3_prebias_400khz`, `top_rl3_prebias_1mhz`). The phases enter forced conduction with no current and the integrator at the bottom, and the second preset gives them Vout / Vin, which from a zero valley carries half the ripple of each phase whatever the load. The preset is still needed there, because forced conduction at the wound-down duty would sink the output to undervoltage, and the update cannot tell this case from a phase lagging in continuous conduction or one carrying a light load (Block Specification, section 5.5). A release shaped over the first period of each phase is not built. |
| Ramp out at 13.2 V with the balance loop off | The ramp step assumes 12 V, so at 13.2 V a shed phase ramps about 10% fast. At 400 kHz its mean current in the seventh period of the ramp is -0.93 A against 2.78 A of the linear ramp, 25.05% of I0 against the 25% of the Block Specification, section 8.6 (`top_ramp_nobal_13v2`). At 12 V both frequencies pass with 10.5% or less. |
| Re-ranking when a cause is cleared | Ranks follow the index order of the usable set (Block Specification, section 8.1), so clearing the cause of a lower-index phase that is still in OFF_WAIT moves every higher phase up one rank. In automatic mode the highest switching phase may then ramp out while the returned phase wakes, and the rail carries its load on one phase fewer for the wake latency (Design Review, RT4). A phase that rejoins at the lowest rank after the switching phases is not built. |
| Stuck ready after a brief low | A stage whose synchronized ready is low for one cycle after its enable falls and then high again lets the phase reach OFF, so the stuck stage is reported as a wake timeout at its next wake, not as ready stuck (Design Review, RT6). |
| Gate-level tests check the ports only | Under GATE_LEVEL the checker, the cover points and the latency and compensator comparisons are left out, so the netlist runs check Vout, settling, the status and telemetry reads and the fault causes. |
| Mutant M10 waived | Its equivalence proof ran past its time limit on a loaded machine since the short-pulse carry joined the DPWM channel, so it is waived with that reason (`dv/mutants/waivers.txt`). |
| Soft-start timeout at the top level | No top-level test reaches SS_TIMEOUT. The compensator and protection benches and the formal proof of the causes cover it. The cause monitor of the top-level protection tests has no event for SS_TIMEOUT and names rail cause bit 4 NO_PHASE, so a top-level run that reached SS_TIMEOUT would report it as a rail NO_PHASE latched without its event. |
| CI time | One run of `.ci/run` on this 8-core machine took 29.4 minutes, within the 30 minutes aimed at, but the CI run of the previous landing on the same RTL and test list took 48.2 minutes on its machine, and the coverage step alone sets the time. The test list runs 240 lines in the simulator and again in Verilator. A run on two cores was not timed. It is expected to take well over an hour and may not fit in the two hours that CI allows. |
| Branches not reached | 14 branches of the regulator's RTL are never hit and are not excluded, among them the saturation of the 32-bit phase timers after 11.9 s. In the DPC the saturation branches of two counters that only the assertions of the throttle read are not reached. The one coverage point that Verilator gives the reciprocal table of the class split is never counted, because the count goes to another counter, so it is excluded with that reason (`dv/coverage/exclusions_dpc.txt`). Classes of one cluster are split in `dpc_split` and the random tests. Runs of known issues are left out of the coverage data. |

### DPC

| Item | Reason |
|---|---|
| First droop of an instant load step | The first droop of a load step with no rise time reaches its minimum 2.8 ns after the step, before any three-edge response. `dpc_first_droop` measures 0.7228 V with and without the droop path. |
| Droop path on a ramped load | With the load ramped over 50 and 200 ns the droop path blocks clusters well before the first-droop minimum, yet the minimum is 5.9 and 4.9 mV lower with it (`dpc_load_ramp_50ns`, `dpc_load_ramp_200ns`). The blocked cycles of the pattern switch the throttled clusters on and off from cycle to cycle, and the plant's package, resonant with the die at 100 MHz, rings by up to 30 mV between cycles. Whether a die with the local decoupling of real clusters rings the same way was not examined (DPC Test Plan, section 10.1). |
| Gate-level tests | The netlist runs keep every check made at the ports, the cycle-by-cycle comparison with the C model included, but the assertions inside the RTL units do not run on a netlist. The layout was made at NS = 8 and NC = 16 only. |
| Sizes under test | The top-level testbench runs at NS = 8 and NC = 16 and, for nine lines, at NS = 4 and NC = 8. No other size runs at the top level. The register-file and throttle benches also run at smaller sizes. |
| Formal proof of the pattern at full width | The enable pattern is proved at widths of 4 to 6 bits in CI (7 with `FORMAL_ALL=1`). A proof at 8 bits was stopped undecided after 35 minutes of induction on a loaded machine, so the full width is checked in simulation only (`formal_dpc_pattern` and the port assertion of every `dpc_*` line). |
| Register without a reset in the cap unit | Synthesis takes 57 register bits as constants, among them `base_r[0]` of the class split, a datapath register with no reset that is always loaded with zero and is taken to power up with that value. The equivalence proof and the reset-from-X bench pass, but the RTL register was not given a reset or removed. |
| Testbench clock | The regulator's bench had a race at time zero under Verilator (a falling clock edge before reset), now fixed. The DPC benches start their clocks the same way, and no such race has been seen in them, but they were not changed. |

## Release

The regulator is at release 1.2.1. Every feature of the requirements is
built. Short on-counts are carried in forced conduction as well as in diode
emulation, so the duty reaches zero and a 240 to 120 A release does not end in
OV. The load-line droop passes a low-pass filter (LL_K, with the smallest time
constant and the recommended settings in the Block Specification, section
5.10), the output-rule flag is taken from a 16-update mean of the error
against a margin that follows the load pulse (SKIP_K), the closed ramp ends on
that flag, a bank change moves only the DC part of P, and the phase current
ramps with the balance loop off. A rail stop with an update in flight leaves
the loop in WAIT until a new sample meets its rule, and OFF holds the duty, the
u and I reports and the skip flag at zero, so a restart always begins from a
cleared state (Block Specification, section 5.5). A stage that keeps ready high
after its enable falls keeps its READY_STUCK cause for as long as it does
(Block Specification, section 8.2). Every test that passed at release 1.1
passes. The targets it misses are the known issues above, each with its
measured figure. `make pnr`, `make equiv` and `make gls` were run on the
release 1.2.1 RTL and are not part of CI.

The DPC is at release 1.0. Every unit and feature of its specification is in
RTL, wired into `mrm_dpc_top` and tested there against its C model and plant,
at NS = 8 and NC = 16 and, for nine lines, at NS = 4 and NC = 8. Its coverage
is gated at 90% of lines and branches with 64 cover points, five of its
properties are proved by `make formal`, and it has been laid out whole, its
routed netlist proved equal to the RTL and its synthesized netlist simulated
(`make pnr-dpc`, `make gls-dpc`), outside CI. Every target of its
architecture is listed above beside its measured figure. What stays open is
the droop path on a load ramped over 50 and 200 ns, where the minimum is lower
with the path than without it, and the other DPC items of the known issues.
