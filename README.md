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
- Implementation (`doc/implementation.rst`): constraints, synthesis, layout,
  the equivalence proof and the gate-level tests.
- Test Plan (`doc/test_plan.rst`): the tests and cover points of every
  feature, mode, invariant, corner case and review finding, and the coverage
  goals and results.
- Register header for software: `sw/mrm_regs.h`.
- Team tools and versions: `tools/README.rst`.

## Build and test

The test command is `make test`. CI runs `bash .ci/run`, which installs the
distribution packages it needs and calls `make lint`, `make elab`,
`make test`, `make mutants`, `make formal` and `make coverage`.

Every line of the test list gives its seed, which the runner passes to the
simulator and, as `+SEED`, to the testbench. The seed drives the testbench's
own generator, the plant's noise and the bus timing, and a top-level run
without one fails. The `top_random_*` lines change modes at random while the
loop runs and differ only in their seed.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped file list `rtl/mrm.f`, waivers with reasons in `rtl/lint_waivers.vlt` |
| `make test` | Every line of `dv/tests/cases/tests.txt` (unit benches, the C model test and top-level tests against the plant) in the simulator, in parallel |
| `make test-verilator` | The same list in Verilator, built once per testbench with coverage on and every line run from its build |
| `make coverage` | The whole list in Verilator from the same builds, then line and branch coverage of `rtl/` and the cover points of the test plan (Test Plan, section 8), failing below 90% of lines or branches or on a cover point not hit |
| `make elab` | Elaboration check by the synthesis tool: no latch, loop, undriven or multiply driven net |
| `make mutants` | The deliberate one-line faults of `dv/mutants/mutants.tsv` for the units listed in `dv/mutants/ci_units.txt`, each against its test, with the equivalence proofs of survivors |
| `make formal` | SymbiYosys proofs of the divider, bus slave, DPWM phase, hint table, scheduler, event log, phase drive path and protection causes, at small sizes or block size (Formal Proofs, `doc/formal.rst`) |
| `make synth` | Synthesis and timing of the whole block at the ASAP7 slow corner, 360 MHz |
| `make pnr` | Synthesis, layout of the whole block by the ASAP7 OpenROAD flow scripts at the WC and BC corners (`syn/config.mk`, `syn/mrm_top.sdc`), the equivalence proof of the routed netlist, and last `syn/check_layout.py`, which prints the figures and fails on a missing report, an unrouted net, a router DRC violation or negative slack |
| `make equiv` | The equivalence proof of the last routed netlist against the RTL alone |
| `make gls` | Synthesis, then `top_loop_fixed_1` and `top_static_acc_1` built with GATE_LEVEL and the reset bench `dv/gls/tb_gls_reset.sv` on the synthesized netlist (`GLS_NETLIST` names another netlist) |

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
`tools/`, whose README gives their versions and the step each one runs.
`make pnr`, `make equiv` and `make gls` need the ASAP7 platform of the
OpenROAD flow scripts in `$FLOW_HOME` and are not part of CI. Each target
records its wall time in `build/wall_time/`.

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
| Synthesis at 2.78 ns, ASAP7 slow corner, by the tool's layout estimate | no negative slack | +18 ps, 67,254 cells, 12,492 registers, 9,642 um2 | `make synth` |

### Layout

The whole block was laid out in one piece, with no reduction in size. The
figures below come from the routed layout, timed after extraction at both
corners, and from the gate-level simulations. WC is the slow corner (SS,
0.63 V, 100 C) and BC the fast one (FF, 0.77 V, 25 C).

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Setup slack at 2.78 ns, WC | no negative slack | +32.9 ps (shortest period 2.747 ns) | `make pnr` |
| Hold slack, WC | no negative slack | +70.2 ps | `make pnr` |
| Setup slack, BC | no negative slack | +708.2 ps | `make pnr` |
| Hold slack, BC | no negative slack | +8.5 ps | `make pnr` |
| Cells after layout | reported only | 83,252 logic cells (10,675 hold buffers and 305 clock buffers among them), 82,771 tap and fill cells | `make pnr` |
| Cell area, core and die | reported only | 11,040 um2 of cells, core 19,222 um2, die 20,412 um2 | `make pnr` |
| Core utilization | reported only | 57.4% | `make pnr` |
| Routing | no unrouted net, no router DRC violation | 86,831 signal nets, 0 unrouted, 0 violations, 404,353 um of wire | `make pnr` |
| Slew, capacitance and fanout limits | no violation | 0 violations | `make pnr` |
| Routed netlist against the RTL | proved equal | equivalent (exit 0) | `make pnr`, `make equiv` |
| `top_loop_fixed_1` on the synthesized netlist | passes | 538 checks passed, Vout figures equal to the RTL run | `make gls` |
| Static accuracy on the synthesized netlist, `top_static_acc_1` (10.8 V, 5 to 240 A) | within 0.5 mV | -0.007 to +0.003 mV, 496 checks passed | `make gls` |
| Control outputs after reset from X, synthesized netlist | never unknown | 433 checks passed | `make gls` |

The three gate-level tests also passed on the routed netlist
(`make gls GLS_NETLIST=build/pnr/results/asap7/mrm_top/base/6_final.v`). The
wall times below were measured in two full runs of `make pnr` on 8 cores
shared with other jobs, and both runs gave the same figures.

| Step | Wall time |
|---|---|
| Synthesis | 17 s |
| Layout, floorplan to GDS | 171 to 213 s |
| Equivalence proof of the routed netlist | 36 to 43 s |
| All of `make pnr` | 3 min 51 s to 4 min 28 s |
| Gate-level tests (`make gls`, after synthesis) | 50 s |

## Known issues

The tests that fail on the present design are listed in
`dv/tests/cases/known_issues.txt`. They run in every `make test` and are
reported, but do not fail it.

| Item | Reason |
|---|---|
| `top_skip_soft_start` fails | With one phase at 400 kHz, skip mode and 5 A, the converter is in discontinuous conduction, where the duty that holds 0.75 V is about a quarter below FF. The loop closes at u = 0 and the integrator of that bank needs about 170 us to get there, so Vout drifts to +43 mV after soft start. The soft-start ramp itself stays below +10 mV only with SS_STEP 16 (at 64 it reached +13 mV). It fails the same way in Verilator and is left out of the coverage figures. |
| Overload recovery | After 15 us in current limit the output overshoots by about 65 mV on recovery, because the integrator freezes on a duty clamp but not while phases are truncated. A 25 us overload at 1 MHz tripped OV on recovery. |
| Hold buffers at the ports | Clock tree synthesis adds 10,675 hold buffers, 8.9% more cell area. The worst hold slack before repair was -204 ps, on an input path (`i_axil_wdata` to `u_axil.wr_data_r`). The 50 ps minimum input delay is counted from the ideal clock at the port, while the tree inserts 180 to 210 ps, so paths from the inputs are padded (`i_rst_n` reaches every register). A minimum input delay that includes the insertion delay of the source clock would remove most of them. |
| Gate-level tests check the ports only | Under GATE_LEVEL the checker, the cover points and the latency and compensator comparisons are left out, so the netlist runs check Vout, settling, the status and telemetry reads and the fault causes. Of the top-level tests only `loop_fixed`, `static_acc` and `vin_step` can be chosen under GATE_LEVEL, and only `top_loop_fixed_1` and `top_static_acc_1` have been run on a netlist. |
| Branches not reached | Three branches of `rtl/` are never hit and are not excluded: the upper limit of the loop error, the saturation of the 32-bit phase timers after 11.9 s, and an implied else of the register writes (Test Plan, section 8.6). |
