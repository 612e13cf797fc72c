# Marmolada-VRM

Marmolada-VRM is a one-to-eight-phase digital buck controller for a 0.75 V,
240 A SmartNIC core rail fed from 12 V. It adds phases ahead of load from host
hints, sheds them on a decaying load estimate, drives a 16-bit dithered DPWM
and runs a fixed-point compensator with exact Vin feedforward that matches its
C reference model bit for bit. The RTL is SystemVerilog at one clock of
360 MHz in ASAP7.

## Block diagram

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

## Features

- One to eight phases, 400 kHz to 1 MHz per phase, carriers spaced 360/N
  degrees and re-spaced at period boundaries.
- Three-pole, two-zero compensator in parallel form with a saturating
  integrator and conditional integration, four coefficient banks with a
  shadow set and bumpless switching, optional load line.
- Exact Vref/Vin feedforward from a radix-4 SRT divider with a carry-save
  remainder, shared with the current-sharing quotient.
- 16-bit duty with first-order sigma-delta dither, minimum on and off times,
  pulse skipping with diode emulation.
- Load-step fast path, per-phase current balance with calibrated IMON.
- Phase adding from host hints ahead of load and shedding on a decaying load
  estimate.
- Cycle-by-cycle overcurrent, OV, UV, Vin UV and power-stage fault handling
  with latched causes and an interrupt.

## Documents

- Block Specification (`doc/specification.rst`): behaviour and number formats.
- Interface Specification (`doc/interface.rst`): ports, registers, reset and
  access rules.
- Design Review (`doc/design_review.rst`): faults found in the plan and the
  tests that cover them.
- Formal Proofs (`doc/formal.rst`): what each proof shows and its size.
- Test Plan (`doc/test_plan.rst`): the tests and cover points of every
  feature, mode, invariant, corner case and review finding, and the coverage
  goals and results.
- Register header for software: `sw/mrm_regs.h`.
- Team tools and versions: `tools/README.rst`.

## Build and test

The test command is `make test`. CI runs `bash .ci/run`, which installs the
distribution packages it needs and calls `make lint`, `make elab`,
`make test`, `make mutants`, `make formal` and `make coverage`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped file list `rtl/mrm.f`, waivers with reasons in `rtl/lint_waivers.vlt` |
| `make test` | Every line of `dv/tests/cases/tests.txt` (unit benches, the C model test and top-level tests against the plant) in the simulator, in parallel |
| `make test-verilator` | The same list in Verilator, built once per testbench with coverage on and every line run from its build |
| `make coverage` | The whole list in Verilator from the same builds, then line and branch coverage of `rtl/` and the cover points of the test plan (Test Plan, section 8), failing below 90% of lines or branches or on a cover point not hit |
| `make elab` | Elaboration check by the synthesis tool: no latch, loop, undriven or multiply driven net |
| `make mutants` | The deliberate one-line faults of `dv/mutants/mutants.tsv` for the units listed in `dv/mutants/ci_units.txt`, each against its test, with the equivalence proofs of survivors |
| `make formal` | SymbiYosys proofs of the divider, bus slave, DPWM phase, hint table and scheduler at small sizes (Formal Proofs, `doc/formal.rst`) |
| `make synth` | Synthesis and timing of the whole block at the ASAP7 slow corner, 360 MHz |

CI runs `make coverage` but not `make test-verilator`, because the coverage
step already runs every line of the list in Verilator and fails on the same
failures. Both targets share the builds in `build/verilator`, and Verilator
skips a build whose sources and options have not changed, so either target
run after the other only reruns the tests.

The times of the CI targets are listed below. They were measured on the
8-core machine while other jobs kept it busy (load average about 16), with
at most three jobs of our own at once, so the processor time is the better
guide. The equivalence proofs of mutant survivors run in parallel, longest
first, which shortens `make mutants` wherever cores are free. Their
processor time is mostly the two compensator proofs.

| Target | Jobs | Wall time | Processor time |
|---|---|---|---|
| `make lint` | 1 | 3 s | 3 s |
| `make elab` | 1 | 0.1 s | 0.1 s |
| `make test` | 2 | 3.0 min | 10.4 min |
| `make mutants` | 2 | 7.3 min, of which the proofs 5.5 min | 13.8 min, of which the proofs 11.5 min |
| `make formal` | one proof file at a time | 1.2 min | 1.3 min |
| `make coverage`, empty build folder | 3 | 8.1 min | 20.9 min |
| Total | | 19.7 min | 46.4 min |

The processor time of the whole run is about 46 minutes, so `.ci/run`
should take about 25 to 35 minutes on two cores and, with the builds and
proofs spread over eight idle cores, about 10 to 15 minutes.

The simulator, synthesis, layout and equivalence tools are named only in
`tools/`, whose README gives their versions and the step each one runs. The
layout target (`make pnr`) is not written yet.

## Measured results

The figures below were measured in simulation against the C plant, in
Verilator for coverage, or by the synthesis tool, with the make target named
in each row.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Static accuracy, mean Vout minus the load-line setpoint over 200 us, 5 to 240 A, 10.8 to 13.2 V, load line on and off | within 0.5 mV | -0.008 to +0.034 mV | `make test` (`top_static_acc_*`) |
| Current sharing above 50% load, +-10% DCR, +-3% sense gain, calibrated | within 3% of the mean | 1.84% at 120 A, 1.06% at 240 A | `make test` (`top_sharing_*`) |
| Hinted step 40 to 200 A at 1 A/ns, two phases, hint 60 us ahead | at most 30 mV | 18.9 mV and 16.1 mV (two seeds) | `make test` (`top_hint_step*`) |
| The same step without a hint | reported only | 47.7 mV | `make test` (`top_nohint_step`) |
| Sample to duty command | at most 20 cycles | 12 cycles | `make test` (`top_loop_fixed_*`) |
| Compensator duty against its double-precision twin, 100,000 unsaturated updates | within 2 LSB | 0.64 LSB | `make test` (`comp`) |
| IMON strobe to the end of a pulse over the limit | at most 5 cycles | 2 cycles | `make test` (`top_overload_*`, `top_imon_same_cycle`) |
| Divider, exhaustive at 10 bits and 200,000 random full-width operands | q x d + r = a, r < d | no error | `make test` (`div_srt4`) |
| Line coverage of `rtl/` after exclusions, whole test list | at least 90% | 100.0% (2216 of 2216 lines) | `make coverage` |
| Branch coverage of `rtl/` after exclusions | at least 90% | 99.7% (982 of 985 branches) | `make coverage` |
| Cover points of the test plan | every one hit | 75 of 75 | `make coverage` |
| Synthesis at 2.78 ns, ASAP7 slow corner, by the tool's layout estimate | no negative slack | +10 ps, 67,317 cells, 12,492 registers | `make synth` |

## Known issues

The tests that fail on the present design are listed in
`dv/tests/cases/known_issues.txt`. They run in every `make test` and are
reported, but do not fail it.

| Item | Reason |
|---|---|
| `top_skip_soft_start` fails | With one phase at 400 kHz, skip mode and 5 A, the converter is in discontinuous conduction, where the duty that holds 0.75 V is about a quarter below FF. The loop closes at u = 0 and the integrator of that bank needs about 170 us to get there, so Vout drifts to +43 mV after soft start. The soft-start ramp itself stays below +10 mV only with SS_STEP 16 (at 64 it reached +13 mV). It fails the same way in Verilator and is left out of the coverage figures. |
| Overload recovery | After 15 us in current limit the output overshoots by about 65 mV on recovery, because the integrator freezes on a duty clamp but not while phases are truncated. A 25 us overload at 1 MHz tripped OV on recovery. |
| Timing is an estimate | The +10 ps slack comes from the synthesis tool's estimate of the layout. No place and route, equivalence check or gate-level simulation has been run. |
| Branches not reached | Three branches of `rtl/` are never hit and are not excluded: the upper limit of the loop error, the saturation of the 32-bit phase timers after 11.9 s, and an implied else of the register writes (Test Plan, section 8.6). |
| Top checker and a rail start | The checker reports a false loop-state mismatch when RAIL_EN is written while an update of the OFF state is in flight. Tests write RAIL_EN after a duty strobe to avoid it. |
