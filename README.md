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
- Register header for software: `sw/mrm_regs.h`.
- Team tools and versions: `tools/README.rst`.

## Build and test

The test command is `make test`. CI runs `bash .ci/run`, which installs the
distribution packages it needs and calls `make lint`, `make elab`,
`make test`, `make mutants` and `make formal`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped file list `rtl/mrm.f`, waivers with reasons in `rtl/lint_waivers.vlt` |
| `make test` | Every line of `dv/tests/cases/tests.txt` (unit benches, the C model test and top-level tests against the plant) in the simulator, in parallel |
| `make test-verilator` | The same list in Verilator |
| `make elab` | Elaboration check by the synthesis tool: no latch, loop, undriven or multiply driven net |
| `make mutants` | The deliberate one-line faults of `dv/mutants/mutants.tsv` for the units listed in `dv/mutants/ci_units.txt`, each against its test, with the equivalence proofs of survivors |
| `make formal` | SymbiYosys proofs of the divider, bus slave, DPWM phase, hint table and scheduler at small sizes (Formal Proofs, `doc/formal.rst`) |
| `make synth` | Synthesis and timing of the whole block at the ASAP7 slow corner, 360 MHz |

The simulator, synthesis, layout and equivalence tools are named only in
`tools/`, whose README gives their versions and the step each one runs. The
layout target (`make pnr`) is not written yet.

## Measured results

The figures below were measured in simulation against the C plant, or by the
synthesis tool, with the make target named in each row.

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
| Synthesis at 2.78 ns, ASAP7 slow corner, by the tool's layout estimate | no negative slack | +10 ps, 67,317 cells, 12,492 registers | `make synth` |

## Known issues

The tests that fail on the present design are listed in
`dv/tests/cases/known_issues.txt`. They run in every `make test` and are
reported, but do not fail it.

| Item | Reason |
|---|---|
| `top_skip_soft_start` fails | With one phase at 400 kHz, skip mode and 5 A, the converter is in discontinuous conduction, where the duty that holds 0.75 V is about a quarter below FF. The loop closes at u = 0 and the integrator of that bank needs about 170 us to get there, so Vout drifts to +43 mV after soft start. The soft-start ramp itself stays below +10 mV only with SS_STEP 16 (at 64 it reached +13 mV). |
| Start-up (`top_startup_*`) | The matrix of 144 starts from 0 V, 0.7 V and 0.9 V fails 92. The open ramp overcharges a lightly loaded output in skip mode by up to 44 mV. At 1 MHz the skip-mode ramp skips every pulse until the duty reaches MIN_ON, so the first pulses drive a phase past its 60 A limit, and the close at u = 0 kicks a phase past it at 30 A per phase. After the close, forced conduction sinks up to 8 A while the output is over its target. An output pre-biased at 0.9 V trips OV as soon as RAIL_EN is set. |
| Overload recovery (`top_ovl_recovery_*`, `top_overload_step`) | The integrator freezes on a duty clamp but not while phases are truncated. After 15 us in current limit the output overshoots by 67 mV at 1 MHz and 50 mV at 400 kHz, after 25 us by 89 mV at 400 kHz, and OV trips on recovery after 25 us at 1 MHz and after 100 us at both. The unhinted 40 to 200 A step with 32 A limits falls to 0.32 V and trips OV on recovery. |
| Phase spread without the balance loop (`top_spread_nobal`) | The error ADC aliases the output ripple into a tone locked to the master period, so each slot takes its own mean duty. The spread is 104 % at 120 A and 56 % at 240 A, against the specification's limits of 12.6 % and 11.6 %. |
| Settings at the edges of their ranges (`top_edge_*`) | The fast path cycles at a steady load (20 to 90 mV p-p, about 25 entries in 100 us) with FP_ENTRY 1280 and FP_HOLDOFF 8 at 13.2 V, and with FP_SLOPE 192 after a 240 A to 120 A release at 1 A/ns. The cycling drives the trims into BAL_LIM. |
| Timing is an estimate | The +10 ps slack comes from the synthesis tool's estimate of the layout. No place and route, equivalence check or gate-level simulation has been run. |
| Verilator runs of the top-level tests | The top-level testbench builds in Verilator but takes about 8 minutes, and the full list has not been run there. |
| Coverage | The Verilator coverage step and the test plan are not finished, so line and branch coverage has not been measured. The cover points of `dv/tb/mrm_cover.sv` are compiled into every top-level run. |
| Top checker and a rail start | The checker reports a false loop-state mismatch when RAIL_EN is written while an update of the OFF state is in flight. Tests write RAIL_EN after a duty strobe to avoid it. |
