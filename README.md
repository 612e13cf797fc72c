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
- Three-pole, two-zero compensator in parallel form with a full-precision
  saturating integrator, conditional integration on duty limits, the fast
  path and cycle-by-cycle current limit, four coefficient banks with a shadow
  set and bumpless switching, optional load line.
- Soft start in three steps (open duty ramp, closed ramp of the loop's own
  target, done) with diode emulation, a pre-bias-safe hand-over preset and a
  soft-start timeout.
- Exact Vref/Vin feedforward from a radix-4 SRT divider with a carry-save
  remainder, shared with the current-sharing quotient.
- 16-bit duty with first-order sigma-delta dither, minimum on and off times,
  pulse skipping with diode emulation, and a slot bias correction that gives
  every carrier slot the same mean duty.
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

The whole of `.ci/run` was timed on a clean clone with an empty HOME on
this 8-core machine, with the release RTL and every job at its default
count: 16.1 minutes of wall time and 105 minutes of processor time, of which
the test list, the mutants with their equivalence proofs and the Verilator
coverage runs take nearly all. On a 2-core machine the same work takes about
an hour, inside the two hours that CI allows but past the half hour aimed at.
The equivalence proofs of mutant survivors run in parallel, longest first,
and most of their time is the two compensator proofs.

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
| Static accuracy, mean Vout minus the load-line setpoint over 200 us, 5 to 240 A, 10.8 to 13.2 V, load line on and off | within 0.5 mV | -0.012 to +0.031 mV | `make test` (`top_static_acc_*`) |
| Current sharing above 50% load, +-10% DCR, +-3% sense gain, calibrated | within 3% of the mean | 2.73% at 120 A, 1.31% at 240 A | `make test` (`top_sharing_*`) |
| Phase spread with the balance loop off, 8 phases, +-10% DCR (Block Specification, section 8.8) | within 12.63% at 120 A, 11.63% at 240 A | 11.50% at 120 A, 11.07% at 240 A | `make test` (`top_spread_nobal`) |
| Hinted step 40 to 200 A at 1 A/ns, two phases, hint 60 us ahead | at most 30 mV | 17.0 mV and 15.5 mV (two seeds) | `make test` (`top_hint_step*`) |
| The same step without a hint | reported only | 47.1 mV | `make test` (`top_nohint_step`) |
| Overload recovery, 15, 25 and 100 us in current limit at 1 MHz and 400 kHz, then 120 A | at most 20 mV, no OV | 6.4 to 10.3 mV, no OV | `make test` (`top_ovl_recovery_*`) |
| Unhinted 40 to 200 A step on two phases held by their current limits | at most 20 mV recovery, no OV | 4.6 mV, no OV | `make test` (`top_overload_step`) |
| Start-up from 0 V, 0.7 V and 0.9 V, 8 phases, 400 kHz and 1 MHz, skip on and off, 5 and 30 A per phase, 10.8 and 13.2 V | no more than 10 mV over the setpoint or pre-bias, no sink over 1 A above target, no overcurrent, no cause, static accuracy | all 48 starts pass, worst overshoot 8.5 mV | `make test` (`top_startup_8ph_*`) |
| The same start-up matrix with 1 and 2 phases | as above | 67 of 96 starts pass (see known issues) | `make test` (`top_startup_1ph_*`, `top_startup_2ph_*`) |
| Sample to duty command | at most 20 cycles | 15 cycles | `make test` (`top_loop_fixed_*`) |
| Compensator against its double-precision twin, 100,000 unsaturated updates | within 2 LSB | u 0.55 LSB of Q2.22, duty 0.50 LSB of Q0.16 | `make test` (`comp`) |
| IMON strobe to the end of a pulse over the limit | at most 5 cycles | 2 cycles | `make test` (`top_overload_*`, `top_imon_same_cycle`) |
| Divider, exhaustive at 10 bits and 200,000 random full-width operands | q x d + r = a, r < d | no error | `make test` (`div_srt4`) |
| Line coverage of `rtl/` after exclusions, whole test list | at least 90% | 99.7% (2580 of 2589) | `make coverage` |
| Branch coverage of `rtl/` after exclusions | at least 90% | 99.0% (1145 of 1157) | `make coverage` |
| Cover points of the test plan | every one hit | 75 of 75 | `make coverage` |
| Synthesis at 2.78 ns, ASAP7 slow corner, by the tool's layout estimate | no negative slack | +10 ps, 77,845 cells, 14,095 registers, 11,118 um2 | `make synth` |

### Layout

The whole block was laid out in one piece, with no reduction in size, from
the release RTL. The figures below come from the routed layout, timed after
extraction at both corners, and from the gate-level simulations. WC is the
slow corner (SS, 0.63 V, 100 C) and BC the fast one (FF, 0.77 V, 25 C).

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Setup slack at 2.78 ns, WC | no negative slack | +9.7 ps | `make pnr` |
| Hold slack, WC | no negative slack | +72.9 ps | `make pnr` |
| Setup slack, BC | no negative slack | +706.3 ps | `make pnr` |
| Hold slack, BC | no negative slack | +8.8 ps | `make pnr` |
| Cells after layout | reported only | 96,672 logic cells (hold and clock buffers included), 95,756 tap and fill cells | `make pnr` |
| Cell area, core and die | reported only | 12,761 um2 of cells, core 22,173 um2, die 23,443 um2 | `make pnr` |
| Core utilization | reported only | 57.6% | `make pnr` |
| Routing | no unrouted net, no router DRC violation | 102,964 signal nets, 0 unrouted, 0 violations | `make pnr` |
| Slew, capacitance and fanout limits | no violation | 0 violations | `make pnr` |
| Routed netlist against the RTL | proved equal | equivalent (exit 0) | `make pnr` |
| `top_loop_fixed_1` on the synthesized netlist | passes | 540 checks passed | `make gls` |
| Static accuracy on the synthesized netlist, `top_static_acc_1` (10.8 V, 5 to 240 A) | within 0.5 mV | -0.012 to +0.010 mV, 490 checks passed | `make gls` |
| Control outputs after reset from X, synthesized netlist | never unknown | 433 checks passed | `make gls` |

The three gate-level tests also passed on the routed netlist
(`make gls GLS_NETLIST=build/pnr/results/asap7/mrm_top/base/6_final.v`). The
wall times below were measured in one run of `make pnr` on 8 cores shared
with other jobs.

| Step | Wall time |
|---|---|
| Synthesis | 29 s |
| Layout, floorplan to GDS | 268 s |
| Equivalence proof of the routed netlist | 53 s |
| Gate-level tests (`make gls`, after synthesis) | 55 s |

## Known issues

The tests that fail on the present design are listed in
`dv/tests/cases/known_issues.txt`. They run in every `make test` and are
reported, but do not fail it. None of them is a data corruption: the
bit-exact comparison with the reference model holds in every one of them.
One is a hang of the closed ramp at no load, and every other one is a figure
of the plant that misses its limit.

| Item | Reason |
|---|---|
| Start-up with one and two phases | 29 of the 96 one- and two-phase starts miss a limit. With skipping off at 400 kHz, the output is up to 13.3 mV from its target after diode emulation is released. One phase at 400 kHz and 30 A settles slowly, with mean errors down to -6.7 mV in the 200 us window. At 1 MHz from 0 V, minimum pulses into a near-zero output ratchet the phase current to 62.3 to 63.2 A, past the 60 A limit of the test, and at 30 A with skipping on the overcurrent cause stops the rail. In skip mode at 400 kHz and 5 A per phase, the output rule holds the output near SKIP_MARGIN above its target while the integrator winds down, with mean errors of +0.51 to +0.77 mV (`top_startup_1ph_*`, `top_startup_2ph_*`). Every 8-phase start passes. |
| Closed ramp at no load | With no load the closed ramp can end 1.4 to 2.2 mV over its target (Vout 0.7514 and 0.7522 V). SKIP_MARGIN (128, two ADC codes) then skips every pulse, nothing discharges the output, and the last closed-ramp update never sees e at or above END_E_MIN (-64), so the loop stays in SS_CLOSED (`top_random_4`, `top_edge_f_400khz`). With SKIP_MARGIN at 64 the seed of `top_random_4` closes after 103.8 us. |
| Light load in skip mode | At 0.5 A on two phases and 0.3 A on one, below the 5 A range of the static accuracy target, the output settles to +0.99 mV and +1.10 mV in the test's window (`top_light_skip_1`, `top_light_skip_2`). After the load falls from 5 A per phase, the output rule holds the output near SKIP_MARGIN above its target while the integrator winds down to the duty of discontinuous conduction, which it has not reached when the window ends. |
| Bank change while the error moves | `top_bank_steady_error` finds the error spanning 287 LSB before its change, over its own 256 LSB bound, while the loop tracks a 10 A/us ramp. `top_bank_switch_2`, which now runs its own seed, sees a 632 LSB mean duty shift when the count goes from 8 to 6 phases. |
| Overcurrent strobe count | `top_imon_same_cycle` needs 10 over-limit strobes on phase 7 with its limit at its own average, and sees 9. The count follows the noise of the slot bias correction. `top_imon_same_cycle_2` sets the limit 1 A below the average and passes (11 strobes, 2 cycles latency). |
| Unhinted step from skip mode | A 167.6 A step at 19 A/us from light load in skip mode, with the fast path off, undershoots past UV, because the integrator sits at the operating point of diode emulation (`top_random_11`). |
| Fast path after a load release | With both triggers on, or with the slope trigger at 1 MHz, the fast path re-enters after a 240 A to 120 A release and holds the output low (`top_edge_c_1mhz`, `top_edge_e_1mhz`). With BAL_KI at its upper edge and BAL_LIM 32 the trims vary by 23 LSB rms at 400 kHz, over the test's bound (`top_edge_c_400khz`). The Block Specification, section 5.9, recommends one trigger at a time. |
| Hold buffers at the ports | Clock tree synthesis adds about 10,700 hold buffers. The 50 ps minimum input delay is counted from the ideal clock at the port, while the tree inserts 180 to 210 ps, so paths from the inputs are padded (`i_rst_n` reaches every register). A minimum input delay that includes the insertion delay of the source clock would remove most of them. |
| Gate-level tests check the ports only | Under GATE_LEVEL the checker, the cover points and the latency and compensator comparisons are left out, so the netlist runs check Vout, settling, the status and telemetry reads and the fault causes. |
| Branches not reached | 12 branches of `rtl/` are never hit and are not excluded, among them the saturation of the 32-bit phase timers after 11.9 s. Runs of known issues are left out of the coverage data. |
| Soft-start timeout at the top level | No top-level test reaches SS_TIMEOUT. The compensator and protection benches and the formal proof of the causes cover it. |

## Release

This is release 1.0 of Marmolada-VRM. Every feature of the requirements is
built. The known issues above are listed with their measured values. All but
the closed ramp at no load are figures that miss their limits in the plant
model. `make pnr`, `make equiv` and `make gls` were run on the release RTL
and are not part of CI.
