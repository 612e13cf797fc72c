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
- Register header for software: `sw/mrm_regs.h`.
- Team tools and versions: `tools/README.rst`.

## Build and test

The test command is `make test`. CI runs `bash .ci/run`, which calls
`make lint`, `make elab` and `make test`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped file list `rtl/mrm.f` |
| `make test` | Unit benches and top-level tests in the simulator, in parallel |
| `make test-verilator` | The same tests in Verilator |
| `make elab` | Elaboration check by the synthesis tool: no latch, loop, undriven or multiply driven net |
| `make synth` | Synthesis and timing at the ASAP7 slow corner, 360 MHz |

The simulator, synthesis, layout and equivalence tools are named only in
`tools/`.

## Measured results

No figure has been measured yet.

## Known issues

No test has run yet.
