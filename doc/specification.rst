..
   ==========================================================================
   specification.rst : behaviour, number formats and timing of every unit
   ==========================================================================

=================================
Marmolada-VRM Block Specification
=================================

1 Design
========

Marmolada-VRM is a single-clock digital controller for a one-to-eight-phase
buck converter on a 0.75 V, 240 A rail fed from 12 V. One voltage loop turns
the output-error sample into a common duty command, scales it by an exact
Vref/Vin feedforward term and hands it to a DPWM with eight trailing-edge
carriers. A current-balance loop adds a small trim per phase. The phase
manager decides how many phases switch, from a decaying load estimate and from
host hints. Protection watches every sample and can end a pulse, shut a phase
or shut the rail.

The ports, registers, reset behaviour and the outcome of requests that meet on
one resource are given in the Marmolada-VRM Interface Specification. This
document gives the behaviour and every number format behind them.

The block is built from the units below.

============================  =====================================================
Unit                          Modules
============================  =====================================================
Registers and hint scheduler  ``mrm_axil_slave``, ``mrm_regfile``, ``mrm_regfile_cfg``,
                              ``mrm_timebase``, ``mrm_hint_sched``, ``mrm_hint_queue``
Sense front end               ``mrm_sense_imon``, ``mrm_sense_volt``
Compensator                   ``mrm_comp``, ``mrm_comp_start``, ``mrm_comp_law``,
                              ``mrm_comp_coef``, ``mrm_comp_fast``
Divider                       ``mrm_div_arb``, ``mrm_div_srt4``
Phase manager                 ``mrm_phase_mgr``, ``mrm_phase_ctrl``,
                              ``mrm_phase_est``, ``mrm_phase_balance``
DPWM                          ``mrm_dpwm``, ``mrm_dpwm_chan``
Protection                    ``mrm_protect``
Common                        ``mrm_pkg``, ``mrm_reg_pkg``, ``mrm_sync``,
                              ``mrm_rst_sync``
============================  =====================================================

2 Conventions
=============

2.1 Arithmetic
--------------

Every arithmetic path is exact integer arithmetic on the formats of section 3.
The C reference model computes the same integers in 64-bit arithmetic. The
following operators are used throughout.

=====================  ========================================================
Operator               Meaning
=====================  ========================================================
``x >>> s``            Arithmetic shift right (floor of x / 2^s)
``rnd(x, s)``          ``(x + 2^(s-1)) >>> s``, halves toward plus infinity
``x << s``             x times 2^s, signed values included
``sat(x, W)``          x limited to [-2^(W-1), 2^(W-1) - 1]
``usat(x, W)``         x limited to [0, 2^W - 1]
``term(c, x, s)``      ``rnd(c * x, s)``
=====================  ========================================================

2.2 Time
--------

One tick is one clock cycle (2.78 ns at 360 MHz). Every timer, timeout, dwell
and latency register counts ticks unless its table says otherwise. Two times
are compared on their signed 48-bit difference, never on raw values.

3 Number Formats
================

Every value that crosses a unit boundary has one of the formats below. An
``s`` prefix marks two's complement, ``u`` unsigned, and Qm.f gives integer
and fraction bits.

=========================  ========  ============================================
Value                      Format    Scale
=========================  ========  ============================================
IMON raw code              u12       code = 2048 + 16 x I (A)
Calibration gain           u16       Q2.14, 0x4000 is 1.0
Calibration offset         u12       raw code at zero current
Calibrated current         s16       1/64 A
Average accumulator        s24       calibrated LSB with 8 fraction bits
Raw average                u16       Q12.4 of the raw code
Total current              s20       1/64 A
Droop filter state xf      s31       1/64 A with 11 fraction bits
Filtered total current     s20       1/64 A
Error sample               s10       0.5 mV, Vout minus the reference
Filtered error             s16       Q10.6 of the error sample
Vin sample                 u12       5 mV
Filtered Vin               u16       Q12.4 of the Vin sample
Vin accumulator            u24       Q12.12 of the Vin sample
VREF register              u16       5/64 mV (78.125 uV), 9600 is 0.75 V
Load-line resistance RLL   u16       2^-10 mOhm
Droop                      u17       filtered-error LSB (2^-7 mV)
Loop error e and ed        s18       filtered-error LSB, positive when Vout is low
Target offset tgt          s18       filtered-error LSB, target below the setpoint
Flag window sum S          s22       filtered-error LSB, sum of 16 values of e
Margin pulse term PT       u18       filtered-error LSB
Coefficients ki b0..b2 g   s24       scaled by 2^-12
Coefficients a1 a2         s24       scaled by 2^-22
Integrator I               s36       Q2.34
P                          s32       Q2.30
u, um                      s24       Q2.22
VREF reciprocal RV         u24       2^38 / (10 x VREF)
Feedforward FF             u24       Q0.24, Vref / Vin
Duty D                     u16       Q0.16 of the period
Soft-start ramp r          u17       Q1.16
Trim                       s16       Q0.16 of the period
Balance accumulator        s24       trim LSB with 8 fraction bits
Slot bias integrator       s23       duty LSB with 12 fraction bits
Estimate accumulator       s36       total-current LSB with 16 fraction bits
Sharing quotient           u24       1/64 A per phase at full weight
Period P                   u10       clock counts, 360 to 900
=========================  ========  ============================================

4 Sense Front End
=================

4.1 Current calibration
-----------------------

Each IMON channel may strobe as often as once every 8 cycles, and all eight
may strobe in the same cycle. Every strobe is held in a per-phase register
until the shared calibration multiplier takes it. The multiplier takes one
phase per cycle in round-robin order, so every sample is calibrated within 8
cycles of its strobe. A new strobe replaces a held sample that has not been
taken yet. The calibrated sample is

``ical = sat(rnd((code - offset) * gain, 12), 16)``

where ``code - offset`` is a signed 13-bit difference. The calibrated stream
(``o_cal_valid``, ``o_cal_phase``, ``o_cal_data``) carries one sample per
cycle at most.

4.2 Averages and zero cross
---------------------------

Every calibrated sample of phase p updates its average accumulator, and every
raw strobe updates its raw average. With k = AVG_SHIFT,

``acc = acc + (((ical << 8) - acc) >>> k)``, ``avg = acc >>> 8``

``racc = racc + (((code << 8) - racc) >>> k)``, ``raw_avg = racc >>> 4``

where acc is s24, racc is a 20-bit accumulator (Q12.8) and both reset to zero.
The zero-cross output ``o_zc[p]`` is a one-cycle pulse, in the cycle of
``o_cal_valid``, with each calibrated sample of phase p that is below ZC_TH
(signed compare). The averages and the total hold their values between
updates.

4.3 Total current
-----------------

In the cycle of each DPWM master wrap (``i_wrap``), the sense unit adds the
averages of the phases that are in the switching set in that cycle. The sum is
the total current, s20, presented with ``o_itot_valid`` at most 4 cycles
later. A phase outside the switching set contributes zero.

4.4 Output error and Vin
------------------------

The error sample is registered once and passed on with its valid (``o_err_raw``)
and through a first-order filter. With k = ERR_SHIFT,

``facc = (k == 0) ? (verr << 6) : facc + (((verr << 6) - facc) >>> k)``

and ``o_err_filt = facc`` (s16, Q10.6). Both outputs and ``o_err_valid``
appear in the same cycle, one cycle after the ADC strobe.

The first Vin sample after reset loads the Vin accumulator directly
(``vacc = vin << 12``). Every later sample updates it with k = VIN_SHIFT,

``vacc = vacc + (((vin << 12) - vacc) >>> k)``, ``vinf = vacc >> 8``

and ``o_vinf_valid`` strobes one cycle after the ADC strobe. Until the first
sample ``o_vinf`` is zero.

5 Compensator
=============

5.1 Update cadence
------------------

The compensator runs one update per accepted error sample. A sample is
accepted when no sample was accepted in the previous 23 cycles, so samples
spaced 24 cycles or more are always taken. A sample that arrives sooner is
dropped and counts in DROP_COUNT, which saturates at 65535. Samples are
accepted in every loop state.

An update takes the droop, FF, reciprocal RV, truncation flag, loop state and
every configuration value it uses (VREF, SS_STEP, SS_TIMEOUT, SKIP_EN,
SKIP_MARGIN, DUTY_MIN, DUTY_MAX and the fast-path settings) in the cycle in
which its sample is accepted. An FF or RV strobed in cycle t is used by
samples accepted in cycle t + 1 or later. The droop of a total-current update
strobed in cycle t is used by samples accepted in cycle t + 4 or later, and an
earlier sample uses the droop before it. That droop takes RLL, LL_EN and LL_K
from cycle t. The new duty leaves the compensator with ``o_duty_valid`` at
most 18 cycles after the sample is accepted, so that the time from the ADC
strobe at the block port to the duty register of the DPWM is at most 20
cycles.
Every term that uses only past samples is computed after the previous update.

5.2 Loop error and droop
------------------------

The droop is computed from the total current through a first-order low-pass
filter, so that the setpoint does not follow the inductor-current swings of a
fast-path pulse or a release ring. At every total-current update m the filter
state xf and the droop are recomputed and then held until the next update.
With k = LL_K,

``x[m] = LL_EN ? itot[m] : 0``

``xf[m] = xf[m-1] + (((x[m] << 11) - xf[m-1]) >>> k)``

``ifl[m] = rnd(xf[m], 11)``

``droop[m] = min(rnd(RLL * max(ifl[m], 0), 9), 2^17 - 1)``

The difference inside the shift is exact (s32). Each update moves xf towards
x << 11 and never past it, so xf stays between its previous value and the
input, needs no saturation, and ifl fits s20. The time constant of the filter
is tau = 2^k x T, where T is the master period (P clock counts).

The filter is exactly unity at DC. For an input held at x, ifl reaches x after
a finite number of updates and stays there. From above, xf falls by at least
one LSB per update until it equals x << 11. From below, it stops at most
2^k - 1 LSB short of x << 11, which is less than half an LSB of ifl because k
is at most 10. The droop of a steady load, and so the static load line, is
therefore that of the unfiltered current, with no dead band or bias. At k = 0
xf is x << 11 after every update and ifl equals x, so the current passes
through unfiltered.

xf resets to zero with the block and is kept in every loop state. While no
phase switches the total current is zero, and xf decays to zero. LL_K, LL_EN
and RLL are taken with the total-current strobe (section 5.1), and a write of
each has the effect below.

=============  ===============================================================
Write          Effect
=============  ===============================================================
LL_K           Changes the time constant from the next update. xf keeps its
               value, because its 11 fraction bits do not depend on k
LL_EN          Changes the filter input, so the droop moves to its new value
               with the time constant of the filter (in one update at k = 0)
RLL            Scales the droop from the next update, as a step
=============  ===============================================================

The deviation of update n from the load-line setpoint (Vref - RLL x I) is

``ed[n] = sat(-(err_filt[n] + droop), 18)``

and the loop error is taken from the loop's own target, which lies tgt below
the setpoint (section 5.5).

``e[n] = sat(ed[n] - tgt[n], 18)``

A positive e means Vout is below its target. Outside SS_CLOSED tgt is zero, so
e equals ed.

5.3 Control law
---------------

The law is a parallel form with an explicit integrator. I is s36 (Q2.34) and
adds every ki x e product without rounding. P is s32 (Q2.30), eight bits finer
than u, so that the rounding of its recursion stays well below one LSB of u.
With the coefficients of the active bank,

``P[n] = sat(term(b0, e[n], 4) + term(b1, e[n-1], 4) + term(b2, e[n-2], 4)
- term(a1, P[n-1], 22) - term(a2, P[n-2], 22), 32)``

``inc = ki * e[n]`` (Q2.34)

``I[n] = freeze ? I[n-1] : sat(I[n-1] + inc, 36)``

``u[n] = sat(rnd(I[n] + (P[n] << 4), 12), 24)``

The sums inside P and u are exact before their rounding and saturation. The
integrator freezes in any of these cases:

* the fast path is active after this sample (section 5.6);
* the previous update was high and inc is positive;
* the previous update was low and inc is negative;
* the truncation flag T[n] of this update is set and inc is positive.

An update is high when its Draw exceeds DUTY_MAX or its u is at the positive
limit 2^23 - 1. It is low when its Draw is below DUTY_MIN or when its onepu
is zero or less (section 5.4). No other low case exists in any mode. The
short-pulse carry of section 9.9 delivers every on-count below MIN_ON with
diode emulation on or off, so a lower u lowers the delivered charge down to a
duty of zero, and DUTY_MIN and DUTY_MAX are the true limits of the actuator
as long as DUTY_MAX x P <= (P - MIN_OFF) x 65536 at every period in use.
A larger DUTY_MAX is not flagged, and the integrator can then wind up
against the on-count limit of section 9.3, so the settings must keep this
bound.
The flags of update n stand through any
re-initialization at its end, the hand-over preset clears them, and OFF clears
them.

Protection keeps, for every phase p, a truncation run flag. A cycle in which
``i_truncated[p]`` is high sets it. The DPWM pulses ``i_truncated[p]`` for a
truncated pulse and for a period skipped for overcurrent (section 9.5), so a
held period sets it too. A period start of p (``i_period_start[p]``)
clears it when ``i_truncated[p]`` was high in no cycle from the previous
period start of p up to and including this one. It is cleared in every cycle
in which p is not in the switching set, and this clear wins over a set. Each rule takes effect in the
next cycle. A phase is limited in a cycle when its run flag is set or its
``i_truncated`` is high. T[n] is set when, in the cycle in which sample n is
accepted, at least one phase is ON at full weight (phase state ON,
``i_phase_on``) and every such phase is limited. A phase that one low limit
holds in overcurrent therefore does not stop the integrator while the other
phases can still take the load, and a phase still ramping in does not release
the freeze of an overload.
Protection registers it in that cycle and presents it from the next
(``o_trunc_flag``). A truncated pulse delivers less than the duty command, so
the integrator would otherwise wind up through an overload and overshoot on
recovery.

5.4 Duty and feedforward
------------------------

``onepu = 2^22 + u[n]``

``Draw = (onepu <= 0) ? 0 : min((FF * onepu + 2^29) >> 30, 65535)``

``D = (Draw > DUTY_MAX) ? DUTY_MAX : (Draw < DUTY_MIN) ? DUTY_MIN : Draw``

The gain from u to Vout is Vref at any Vin, so the u that holds a measured
output is its deviation from Vref over Vref. The presets of section 5.5 take
it from the raw error sample of update n, so that the error filter adds no
lag.

``um[n] = sat(rnd((err_raw[n] << 6) * RV, 16), 24)``

RV is the reciprocal of VREF (section 6.2), and ``D = FF x (1 + um)`` is
Vout / Vin.

5.5 Loop states and soft start
------------------------------

The loop has five states. OFF clears I, P, both error and P histories, the
ramp, the target and the clamp flags (the loop variables), holds the duty
register D, the reported u and I and ``o_ss_skip`` at zero, and every update
gives D = 0. The fast path runs only in CLOSED (section 5.6). Soft start runs in two states: an open ramp of the duty that
brings the output into the range of the window ADC, and a closed ramp of the
loop's target from the measured output to the setpoint. The loop is done in
CLOSED.

The states and the way each is left are listed below.

=============  ====================================================================
State          Left when
=============  ====================================================================
OFF            The rail runs (``i_rail_run``), to WAIT in the next cycle
WAIT           At an accepted sample with the phases ready (``i_phases_ready``), FF
               valid and not stale and RV valid, to SS_OPEN; that sample is the
               first open-ramp update
SS_OPEN        At the hand-over update, to SS_CLOSED after that update
SS_CLOSED      At the last closed-ramp update, to CLOSED after that update
CLOSED         Never, except to OFF
any            The rail stops, to OFF in the next cycle
=============  ====================================================================

FF is valid for soft start when an ``i_ff_valid`` has come since the last
rising edge of ``i_ff_stale`` and ``i_ff_stale`` is low, and a rise of
``i_ff_stale`` in the same cycle as ``i_ff_valid`` leaves FF not valid. RV is
valid while ``i_rv_ok`` is high. The change of state, ``o_ss_skip``, D, the
reported u and I and the new values of I, P, the histories and the target
appear in the cycle of ``o_duty_valid``. An update follows the rules of the
loop state of its accept cycle, so one accepted in OFF gives D = 0 and
writes nothing back. An update is interrupted when the loop is OFF in any
cycle from the one after its accept cycle up to the one before its
``o_duty_valid``. It gives D = 0, reports zero for u and I and writes nothing
back. OFF clears the loop variables once no update is in flight, also when the
loop has already moved on to WAIT, and at the latest at the end of the accept
cycle of the next update, and that update reads the cleared variables. When
the loop turns OFF in the cycle of ``o_duty_valid`` itself, the update keeps
its D and its reports in that cycle, OFF wins over the loop state and the
variables it writes, and the variables are cleared. D, the reported u and I
and ``o_ss_skip`` are set to zero at the end of every cycle in OFF, whatever
else would write them, and ``o_ss_skip`` is low in every OFF cycle. D and the
reports therefore read zero from the cycle after the first OFF cycle until an
update writes them, and a restart never applies a duty from before the stop.
The clear is not an update and raises no ``o_duty_valid``.
With D = 0 every period is skipped (section 9.9), and skip mode is on outside
CLOSED (section 9.3), so phases that are ON in WAIT stay TRI unless protection
holds them LOW (section 11.3).

In WAIT every update but the first open-ramp update gives D = 0. In SS_OPEN
each update adds SS_STEP to the ramp r, limited to 65536, and gives

``D = min((FF * r + 2^23) >> 24, DUTY_MAX)``

An SS_OPEN update is the hand-over update when RV is valid and its raw error
sample is inside the window ADC's range (above -512 and below 511), or when r
has reached 65536 and the raw sample is below zero. The second case does not
test RV. The loop leaves WAIT only with RV valid, and RV becomes not valid
only after a write of VREF, which must not come during soft start. After such
a write the hand-over preset uses the RV last accepted. The first open-ramp update
can be the hand-over update (an output pre-biased inside the window), and the
loop then goes from WAIT to SS_CLOSED in the cycle of its ``o_duty_valid``. It gives its ramp duty,
and then the loop is preset. Below Vref the first closed update continues the
duty being applied, or gives Vout / Vin where the ramp has built less than the
measured output needs (a pre-biased output). At or above Vref the output needs
no duty, so the applied duty is continued.

``uc = (r << 6) - 2^22``, the u that gives the ramp duty

``up = (err_raw[n] < 0) ? max(uc, um[n]) : uc``

``I = up << 12``, ``P[n] = P[n-1] = 0``, ``e[n] = e[n-1] = 0``

``tgt = sat(-((err_raw[n] << 6) + droop), 18)``

``tstep = max((10 * VREF * SS_STEP + 2^15) >> 16, 1)``

The high and low flags are cleared. tstep is u20, taken in the hand-over update and
held until the loop is done. 10 x VREF is Vref in filtered-error LSB, so
tstep is the ramp step SS_STEP expressed in e units, and the target moves at
the rate of the open ramp.

Each SS_CLOSED update first sets its target offset and then runs the law of
sections 5.2 to 5.4 with it. The output lags the target by
``lag = s * (ed[n] - tgt[n-1])``, where s is the sign of tgt[n-1] (+1 when the
target lies below the setpoint). The target holds when T[n] is set or when
lag exceeds the band ``B = max(16 x tstep, 1024)``, and otherwise moves by
tstep towards zero without passing it. A target that is already zero stays
zero. The update is the last closed-ramp update when all of the following
hold:

* its tgt is zero;
* T[n] is clear;
* the output-rule flag F[n] of section 5.5.1 is clear;
* e[n] <= B.

The end of the closed ramp and the output rule take the same flag, so no band
lies between them. Once the target has reached the setpoint, an output whose
window mean stays the margin M or more above it keeps the loop in SS_CLOSED,
the output rule
skips while every switching phase is in discontinuous conduction, and the load
discharges the output. SS_TIMEOUT bounds this wait. An output that does not
come down in time, because another source holds it up or no load draws from
it, stops the rail with SS_TIMEOUT instead of being handed to forced
conduction. B is at least 8 mV, well inside the UV and OV thresholds, and wide
enough that a bank with a slow integrator, which leaves a few millivolts of
tracking error in diode emulation, still finishes the ramp.

The hold keeps the target within reach of an output whose current is limited,
and lets a pre-biased output above the setpoint come down at the rate of its
load. An output that falls faster than the ramp is caught by the loop,
which builds current so that the output follows the target down.

Outside CLOSED the DPWM uses diode emulation whatever SKIP_EN says. Every
update sets ``o_ss_skip`` as given below, and the value holds until the next
update. OFF clears it, and an interrupted update leaves it clear.

=========================  ================================================
Update                     ``o_ss_skip``
=========================  ================================================
SS_OPEN                    Set when the raw error sample is zero or more
                           (Vout at or above Vref)
SS_CLOSED                  F[n] (section 5.5.1)
CLOSED with SKIP_EN set    F[n]
Any other                  Clear
=========================  ================================================

SKIP_EN, SKIP_MARGIN and the pulse term of the margin are the values of the
accept cycle. F[n] is clear at
the last closed-ramp update, so ``o_ss_skip`` is clear from the end of soft
start until the first CLOSED update.

In SS_OPEN the DPWM skips every pulse while the flag is set. This
keeps a pre-charged output from being sunk through the low-side switches,
and keeps a lightly loaded output from overcharging under open-loop duty. An
output held above the window by another source keeps the loop in SS_OPEN with
every pulse skipped. In SS_CLOSED and CLOSED the flag means that the output
lies on average at least the margin M above its target, and the DPWM skips a
pulse on it only under the output rule of section 9.9, which needs every switching phase in
discontinuous conduction. Diode emulation is released, and undervoltage
counted (section 11.2), only in CLOSED.

The duty of a lightly loaded phase in diode emulation is lower than the duty
of continuous conduction, so when SKIP_EN is clear the last closed-ramp update
is followed by a second preset that raises u to the measured output where it
is lower.

``I[n] = sat((um[n] << 12) - (P[n] << 4), 36)`` when um[n] > u[n]

With SKIP_EN set, with T[n] set, or with um[n] <= u[n], I is kept. The u of
the loop after this preset is u'[n], which is um[n] where the preset acted and
u[n] otherwise.

The preset is needed where the closed ramp leaves the integrator far below the
duty of the measured output. An output pre-biased above the setpoint comes
down with every pulse skipped and reaches the end of the ramp with the duty
near zero and no inductor current, and forced conduction at that duty would
sink it to undervoltage. A phase that lags its target in continuous
conduction is also helped. At 30 A per phase on one phase, lagging by 8 mV,
the preset raises D from 4099 to 4502 and keeps the output within 10 mV of its
target, against about 15 mV without it. Near light load the same preset steps the
duty up. The inductor currents enter forced conduction from the zero valley of
discontinuous conduction, so that at the duty of the measured output each
phase carries half its ripple (about 8.8 A at 400 kHz) whatever its load. At
two phases, 400 kHz, 5 A per phase, 10.8 V and a pre-bias of 0.7 V the preset
raised D from 4301 to 4443 at the release, and the output peaked 10.55 mV above
its target, against 7.49 mV with u kept. The update alone cannot tell these
cases apart. Neither the sign of the window mean nor the conduction flags of
the phases separate them, because at the end of the ramp the phases of the
light case still carry the ramp current near the boundary of continuous
conduction.

While the target climbs, P carries a share of u that belongs to the ramp rate,
and it would leave with the ramp. The last closed-ramp update therefore also
applies the DC re-initialization of section 5.8, with the u'[n] of the second
preset, whatever SKIP_EN says, so that the integrator takes over the operating
point.

Every update that is not interrupted reports its u[n] and I[n] (``o_u``,
``o_integ``, I shown as I >>> 12) as the law computes them, before any preset
or re-initialization at its end. Updates in OFF, WAIT and SS_OPEN report zero
for both.

SS_STEP is u16, and zero acts as one, in the ramp and in tstep.

Soft start must end in time. The compensator counts the accepted samples from
the cycle the loop leaves OFF, the sample of the last closed-ramp update
included. When a sample accepted outside OFF and CLOSED brings the count to
exactly SS_TIMEOUT x 256, it raises ``o_ss_timeout`` for one cycle, the cycle
after the accept, and protection latches the rail cause SS_TIMEOUT (section
11.2). The count is u24 and saturates at 2^24 - 1. SS_TIMEOUT is read in each
accept cycle, so a value written below the present count takes effect only at
the next soft start, and that soft start is then bounded by nothing. SS_TIMEOUT
must therefore not be written during soft start, like VREF and SS_STEP. An
SS_TIMEOUT of zero never times out. The reset value, 64, allows 16,384 updates (1.64 ms),
which covers the ramp at the reset SS_STEP, the wake of the slowest stage and
the discharge of a 0.9 V pre-bias by a light load. An output that another
source holds above the target, or an output held in current limit through
soft start, then stops the rail instead of holding it in soft start. SS_STEP sets the charge current of the
output capacitance during soft start (about 29 A at the reset value with
4 mF), which, with the load, must stay below the overcurrent limits of the
phases that start. VREF and SS_STEP must not be written during soft start. A
write there takes effect at the next update as a step.

5.5.1 Output-rule flag
~~~~~~~~~~~~~~~~~~~~~~

The output rule of section 9.9 and the end of the closed ramp take one flag
F[n]. It compares the mean of e over the last 16 updates of the closed states
(1.6 us at 10 MS/s, about one switching period) with a margin M that is
SKIP_MARGIN plus about one pulse of the present load. A skipped pulse removes
the charge of one pulse from the output, so a margin below one pulse would
let the rule and the loop cycle, and a flag on a single sample would be set
by ripple and noise while the output sits on its target (section 5.5.2).

The window holds 16 entries w[0] to w[15] of the e format (s18), w[0] the
newest, and their exact sum S (s22). Each SS_CLOSED and CLOSED update n forms

``S[n] = S[n-1] + e[n] - w[15]``

``F[n] = (S[n] + (M[n] << 4) <= 0) and (e[n] <= 0)``

so that F[n] is set when the mean S[n] / 16 is -M[n] or less and the newest
sample does not lie below the target. The comparison is exact, with no
division or rounding. At the end of the update, in the cycle of
``o_duty_valid``, the window shifts by one entry and w[0] takes e[n]. The
newest-sample term clears the flag at the first update whose sample shows the
output below its target, so that the lag of the window cannot hold a skip
through a falling output.

The window changes only as listed below.

==============================================  ==============================================
Event                                           Window
==============================================  ==============================================
Reset, OFF                                      Every entry and S are zero
Update in WAIT or SS_OPEN                       Every entry and S are zero
Hand-over update                                Every entry and S are zero, as e[n] and e[n-1]
                                                are zeroed by the hand-over preset
SS_CLOSED or CLOSED update                      Shifts in e[n] and keeps S[n]
Interrupted update (section 5.5)                No change
==============================================  ==============================================

The window therefore runs on through the change from SS_CLOSED to CLOSED,
bank changes, commits, the second preset and the fast path, and in CLOSED
whatever SKIP_EN says, so that a write of SKIP_EN from 0 to 1 in CLOSED finds
a full window. The first SS_CLOSED update has S[n] = e[n], so that its flag is
set only when e[n] <= -16 x M[n], and the window fills over the next 15
updates.

The margin is

``M[n] = SKIP_MARGIN + PT``

``PT = (min(q, 65535) * P * SKIP_K) >> 16`` (u18)

where q is the sharing quotient of section 6.2 (the current of one phase at
full weight, 1/64 A) and P the PERIOD register. PT is zero after reset and in
OFF. In every other state it is recomputed from each ``o_share_valid`` with
the P and SKIP_K of that cycle, and it is presented from the third cycle after
the strobe. An update takes SKIP_MARGIN and PT in its accept cycle, so M[n] is
u19. One pulse of a phase carrying I in discontinuous conduction raises the
output by I x T / C, which is ``q * P / 720`` e units for C = 4 mF at 360 MHz.
The reset SKIP_K of 114 (2^16 x 1.25 / 720) sets PT to 1.25 pulses of that
capacitance, and SKIP_K scales with 1 / C for another output capacitance.
SKIP_K is u8 and every value from 0 to 255 is taken. SKIP_K of zero leaves
the margin at SKIP_MARGIN. SKIP_MARGIN is u12 in e units (2^-7 mV), writes of
1 to 4095 are taken, and its reset value is 16 (0.125 mV).

5.5.2 Flag margin
~~~~~~~~~~~~~~~~~

The flag must stay clear while the integrator holds the output on its target,
and must set within about one pulse when the output rises above it. The
figures below are computed for the plant (100 nH per phase, 4 mF, 0.1 mOhm
ESR, 0.75 V out, 10.8 to 13.2 V in) in steady discontinuous conduction, with
the pulses of the switching phases spaced by their slots. A phase carrying I
at period T delivers Q = I x T in each pulse, with a peak current

``Ipk = sqrt(2 Q (Vin - Vout) Vout / (L Vin))``

and conducts for ``Ipk L Vin / ((Vin - Vout) Vout)``. It enters continuous
conduction above ``Ib = Vout (1 - Vout / Vin) T / (2 L)``, 8.7 to 8.8 A at
400 kHz and 3.5 A at 1 MHz, where the rule is off. The window ADC samples
every 100 ns and rounds to 0.5 mV, and the plant adds Gaussian noise of
0.3 LSB rms before the rounding, so that one sample carries about 0.42 LSB rms
and a 16-update mean about 0.10 LSB rms from the ADC alone. The filter of
section 4.4 passes the sample unchanged at the reset ERR_SHIFT of 0.

The table below gives, for 0.3 to 5 A per phase at 400 kHz and 0.3 to 2 A at
1 MHz, the peak-to-peak output ripple and how often a flag would be set at a
period start by ripple and ADC noise alone, with the mean output on its
target. The decision uses the newest update whose sample is at least 20
cycles old. Each rate is the mean over the phases and sampling offsets, with
the rate of the worst phase in brackets.

======  ==============  ====================  ====================  =====================
Phases  Ripple (mV)     One sample, 1 code    One sample, 2 codes   16-update mean,
                                                                    quarter code
======  ==============  ====================  ====================  =====================
1       0.21 to 1.84    2.1 % (4.5 %)         0 (0)                 0.5 % (1.6 %)
2       0.21 to 1.29    1.9 % (4.3 %)         0 (0)                 1.6 % (4.9 %)
4       0.19 to 1.16    8.7 % (23.3 %)        0 (0)                 2.7 % (5.8 %)
8       0.17 to 0.93    23.3 % (67.5 %)       0.1 % (1.0 %)         2.2 % (5.3 %)
======  ==============  ====================  ====================  =====================

The single sample at one code, the rule of release 1.1, is set at 23 % of
the period starts at 8 phases, 400 kHz and 5 A per phase, and each skip there
removes a whole pulse (12.5 uC, 3.1 mV), which the loop makes up with wider
pulses. The output then sat 0.5 to 0.75 mV low. The loop adds a wander of its
own to the ripple. In the closed loop at that point, with the rule held off,
the 16-update mean of e has a standard deviation of about 0.35 codes, three
times the ADC figure, and reaches one code below the target about once in a
hundred updates. A fixed margin of a quarter, one or two codes of mean still
let the rule skip there, and the output then dipped by a pulse, the loop
overshot by about a pulse, and the rule skipped again, so that the output
cycled about the target at the switching frequency with a mean error of up to
0.5 mV. A margin above one pulse (4 mV at 8 codes) stopped the cycle, with
the mean error within 0.02 mV.

At light load a small margin is needed instead. When the integrator gives
more duty than discontinuous conduction needs, after a load step down or the
preset of continuous conduction, the rule skips until the window mean falls
below the margin, and each pulse that follows lifts the output by its own
charge, so the output is held near the margin plus half a pulse until the
integrator has wound down at ki x e. At 0.3 A on one phase at 1 MHz the
integrator takes several milliseconds, a pulse at its duty lifts the output
about 0.75 mV, and a margin of 4 mV held the output 4 mV high, one code
0.7 mV high and a quarter code about 0.4 mV high.

A margin that follows the pulse of the present load meets both. PT is
1.25 pulses, 3.9 mV at 8 phases, 400 kHz and 5 A per phase, and 0.09 mV at
0.3 A on one phase at 1 MHz, where SKIP_MARGIN dominates. The ripple and the
noise set F[n] at the rates of the last column of the table only where the
margin is a quarter code, at the lightest loads, and a skip there removes a
pulse smaller than the margin.

The rise is caught as follows. An output that sits on its target, with the
window at zero, and then rises at s codes per update sets F[n] after k updates,
counted from the start of the rise, with ``s k (k + 1) / 2 >= M / 4`` codes
(M in e units). Under the preset of continuous conduction
at 8 phases, 400 kHz and 5 A per phase, each phase delivers about 8.8 A against
5 A, the output rises at 7.6 mV/us (1.5 codes per update), and PT is 6.9 mV
at 8.8 A per phase. There the loop bounds the overshoot before the rule
acts. The 8-phase skip-mode starts of the start-up tests peak at most 7.4 mV
above the setpoint or pre-bias (``top_startup_8ph_*``). At light load the margin is
a fraction of a millivolt. A step of one pulse at the integrator's duty from
an output on its target (0.75 mV at 0.3 A on one phase at 1 MHz, M of 28)
sets F[n] after 4 to 7 updates, as the ADC rounds the step to one or two
codes. An output that the rule already holds near the margin has its window
near -16 x M, and there F[n] sets within two updates of the next pulse. The rule then skips at each period start while every switching phase
is in discontinuous conduction, and the pulses already under way end on their
own, so the overshoot is bounded by the margin, about 1.25 pulses, and one
more pulse.

5.6 Fast path
-------------

The fast path runs only in CLOSED and is evaluated at every update, with two
counters that count updates. It has a level trigger on e[n] and a slope
trigger on the raw error sample. The level trigger is always armed. The slope
trigger is armed only once e has stayed inside a settle band for a programmed
number of updates, so that an output that returns steeply from the overshoot
of a load release does not trip it.

The state machine is listed below.

============  ====================================================================
State         Behaviour at each update
============  ====================================================================
IDLE          Goes ACTIVE with count FP_MAX_ON when e[n] > FP_ENTRY, or when
              SLOPE_EN is set, the slope trigger is armed and
              slope[n] > FP_SLOPE
ACTIVE        Count decreases by one. Goes to HOLDOFF with count FP_HOLDOFF when
              e[n] < FP_EXIT or the count reaches zero
HOLDOFF       Count decreases by one. Goes IDLE when the count reaches zero
============  ====================================================================

A zero FP_MAX_ON acts as one, and a zero FP_HOLDOFF goes straight to IDLE.
FP_ENTRY and FP_SLOPE are unsigned, FP_EXIT is signed, all in e units.
As everywhere in the compensator, e is positive when Vout is below its
target, and in CLOSED the target is the load-line setpoint.

The slope is the first difference of the raw error sample (s10, Vout minus the
reference) of this update and of the previous update, turned to the sign of e
and scaled to e units.

``slope[n] = (err_raw[n-1] - err_raw[n]) << 6``

It holds no droop and no filter, so a step of the droop at a total-current
update and the lag of the error filter do not reach it. A falling output gives
a positive slope.

A settle count c (u8) decides when the slope trigger is armed. Every CLOSED
update sets

``c[n] = (-SETTLE_BAND <= e[n] <= SETTLE_BAND) ? min(c[n-1] + 1, 255) : 0``

SETTLE_BAND (u12, e units) and SETTLE_COUNT (u8, updates) are the two fields
of register FP_SETTLE. The slope trigger of update n is armed when
c[n-1] >= SETTLE_COUNT, that is, when the SETTLE_COUNT updates before update n
all had e inside the band. Update n itself does not take part in its own
arming, so that the first sample of a load step, which already lies below the
band, can trip. An update with the output above its
setpoint by more than the band (e[n] < -SETTLE_BAND) clears c, and so does an
update below it by more than the band (e[n] > SETTLE_BAND). Either disarms the
slope trigger for at least the next SETTLE_COUNT updates. SETTLE_COUNT is at
least one, so an armed trigger always has a CLOSED update n - 1, and
err_raw[n-1] is its raw sample.

The settle count runs at every CLOSED update in every state of the fast path.
Entry, exit and the holdoff neither clear nor hold it, and the arming is only
used in IDLE. c resets to zero and is held at zero, together with the state
and its count, in every cycle in which the loop is not CLOSED, so the slope
trigger is disarmed for the first SETTLE_COUNT updates after soft start is
done. SLOPE_EN does not affect c. SETTLE_BAND and SETTLE_COUNT are taken with
the other fast-path settings in the accept cycle of the update (section 5.1).

``o_fast`` is high while the state is ACTIVE and the loop is CLOSED. It rises
at most 6 cycles after the ADC strobe of the sample that trips it, by either
trigger, which puts every ready phase HIGH through the DPWM (section 9.6).

5.7 Precision
-------------

The compensator output is u, and through it the duty command D. A
double-precision twin of the law computes u = I + P and D = FF x (1 + u)
without rounding or saturation, from the same e and coefficients, and is
loaded from the fixed-point state at every preset and re-initialization. Over
any run of 100,000 updates in which nothing saturates and nothing freezes, u
stays within 2 LSB of Q2.22 of the twin and D within 2 LSB (2^-15 of the
period). The integrator adds exact products, so it does not drift from the
twin. Each of the five P terms is rounded to 2^-31, so the error of P is at
most 2.5 x 2^-8 LSB of u times the sum of the absolute impulse response of the
P recursion. The bound holds in the worst case when that sum is at most 150,
and for larger sums (poles nearer one) it holds because the roundings do not
add up in one direction. The comp bench measures both figures.

5.8 Coefficient banks
---------------------

Four banks each hold ki, b0, b1, b2, a1, a2 and g, where g is the DC gain of
P from e (``(b0 + b1 + b2) / (1 + a1 + a2)``, scaled like b0). Software writes a
shadow set and commits it to one bank with a single write. The commit takes
all seven shadow values in the cycle of its COEF_COMMIT write, and shadow
writes while it is pending change only the shadow set. The active bank is the
one that the phase manager selects from BANK_MAP for the switching phase
count. The phase manager raises a bank change whenever the switching count,
or the bank that BANK_MAP gives for it, changes (section 8.3), so a BANK_MAP
write that changes the bank of the present count is a bank change like any
other. The loop runs its law in SS_CLOSED and CLOSED, the closed states.

A request (a bank change ``i_bank_change``, or a commit) is judged by the loop
state in its own cycle. A request in a closed state in cycle t takes effect at
the end of the first update whose sample is accepted after cycle t, once that
update has given its duty. Several requests before one boundary take effect
together. In any other state a request takes effect in the cycle after it, and
an update that is already under way when the loop leaves the closed states
applies nothing. A commit to a bank that is not active only writes the bank.
Requests still pending when the loop leaves the closed states apply at once
with no shift. A commit while one is pending is ignored, and the register
file refuses it. At the hand-over update the loop is not yet closed, so a
request judged there applies at once and the hand-over preset stands.

Only the updates of the closed states read the coefficients. Because a
request in a closed state takes effect only at an update boundary, every
closed update runs one bank from its accept to its duty, and the past terms
of the next update are computed with the bank that is active after the
boundary. The updates of OFF, WAIT and SS_OPEN read no coefficient, and the
hand-over preset sets P and both histories to zero (section 5.5), so a change
before or during the hand-over update leaves no DC part of P to shift.

A bank change, or a commit to the active bank, in a closed state shifts the DC
part of P into the new bank at the end of update n, so that the duty does not
step while the error is steady. The histories of P and e are kept. Both P taps
move by the change of the DC part and the integrator by the opposite amount.
The transient part of P, which the old bank built from a recent change of e,
stays in P and decays with the poles of the new bank. g_old is the g of the
coefficients that ran update n, and g_new the g of the bank that is active
after the boundary (the committed g for a commit to the active bank).

``gd = g_new - g_old`` (s25)

``d = term(gd, e[n], 4)`` (P units)

``P0 = P[n] + d``, ``P1 = P[n-1] + d``, ``Is = I[n] - (d << 4)``

These sums are exact. The shift sets P[n] = P0, P[n-1] = P1 and I[n] = Is,
unless one of the conditions below holds, and then nothing moves.

* d is zero.
* P0 or P1 lies outside s32, or Is outside s36.
* The fast path is active after update n.
* d is negative, so that I would rise, and update n is high or T[n] is set.
* d is positive, so that I would fall, and update n is low.

These are the freeze rules of the integrator (section 5.3) applied to the
direction of the shift. e[n] and e[n-1] are kept in every case, and the high
and low flags of update n stand. I + (P[n] << 4) is the same before and after,
so the u that the loop continues from is u[n] bit for bit whether the shift
applies or not, also while the truncation freeze or a clamp holds the
integrator. A withheld shift leaves
the DC part of P to settle to g_new x e through the new bank's own recursion.
A change to a bank with the same g, which includes the active bank with
unchanged coefficients, moves nothing and only changes the coefficients that
update n + 1 runs. A bank change and a commit that meet at one boundary give
one shift, with the g_new of the bank that is active after the boundary.

Update n + 1 then runs the law with the new coefficients. With e steady and P
at its DC value g_old x e, P stays at g_new x e, and u[n + 1] differs from u[n]
only by the integrator's increment and the roundings of g and of the P
recursion.

The last closed-ramp update (section 5.5) uses a DC re-initialization
instead, which also moves the transient part of P into the integrator.
Here u'[n] is the u'[n] of the second preset of section 5.5, I[n] is the
integrator after that preset, and g is the g of the bank that is active after
the boundary.

``Pdc = sat(term(g, e[n], 4), 32)``

``Ir = sat((u'[n] << 12) - (Pdc << 4), 36)``

``I' = Ir``, limited to at most I[n] when the update is high or T[n] is set,
to at least I[n] when the update is low, and equal to I[n] when the fast path
is active after update n

``I[n] = I'``, ``P[n] = P[n-1] = sat(((u'[n] << 12) - I') >>> 4, 32)``,
``e[n-1] = e[n]``

When I' equals Ir, P is Pdc. A bank change or a commit that meets the last
closed-ramp update at one boundary takes no shift of its own, because the DC
re-initialization already sets P from the g of the new bank.

5.9 Fast-path settings
----------------------

The fast path drives every switching phase HIGH for whole updates (one per
error sample, 100 ns at a 10 MHz ADC). With N phases the total current then
rises by N x (Vin - Vout) / L per unit time, about 90 A per update with eight
phases. The error falls below FP_EXIT only some updates after the current
has risen, at the third update in the runs below, so FP_MAX_ON is what bounds
a pulse. The settings below keep one load step to one entry and keep the path quiet in
steady state. The figures were measured against the plant with eight phases,
P = 360, Vin = 12 V and a 20 A to 200 A step at 1 A/ns.

==============  ==========================  =====================================================
Setting         Range                       Reason
==============  ==========================  =====================================================
FP_ENTRY        2560 to 3840 (20 to 30      At 960 and below the error that follows a
                mV), or 0xFFFF for off      fast-path pulse trips it again, and it cycles in
                                            steady state (7 to 11 entries in 40 us at 2, 5 and
                                            7.5 mV). 1280 (10 mV) with FP_HOLDOFF 8 cycled at a
                                            steady 120 A and 240 A at 13.2 V (``top_edge_a_*``,
                                            ``top_edge_c_*`` before the range was narrowed). At
                                            30 mV the undershoot is 33 mV, against 26 mV at
                                            20 mV
FP_EXIT         0 to FP_ENTRY / 2           A negative value waits for an overshoot and tripped
                                            OV. A value at or above FP_ENTRY leaves at once and
                                            enters again after the holdoff. 0 is safe only with
                                            FP_MAX_ON in its range
FP_MAX_ON       1 to ceil(dI / (N x 11 A))  The late exit leaves FP_MAX_ON as the bound. For a
                                            180 A step with eight phases, 2 gave 2 mV overshoot,
                                            4 gave 23 mV, and 64 with FP_EXIT = 0 collapsed the
                                            output. With 1 a second entry is needed
FP_HOLDOFF      32 to 64                    The holdoff must cover the recovery of the voltage
                                            loop after a pulse. With FP_MAX_ON = 2, 8 and 32 gave
                                            one entry per step, but 8 let the level trigger cycle
                                            at a steady load. 64 delays the response to a second
                                            step by 6.4 us
SLOPE_EN        Set with FP_SLOPE and       The slope trigger enters one update earlier than the
                FP_SETTLE below, or clear   level trigger (11 mV undershoot against 26 mV). Both
                                            triggers may be on together
FP_SLOPE        192 to 640 (1.5 to 5 mV     64 trips on noise and cycles. 128 needs a 3-LSB ADC
                per update)                 step and did not trip in 190 us at 20 A or 100 A, so
                                            192 keeps one LSB of margin. 1280 enters late
                                            (21 mV undershoot). A ramp of 100 A/us trips none of
                                            these
SETTLE_BAND     128 to 512 (1 to 4 mV),     The raw sample moves by one LSB (64) on noise and
                enforced                    ripple at a steady load, and a band under two LSB
                                            would rarely arm. A wider band lets the output
                                            return from a release overshoot while the count
                                            builds up. At 512 the steepest return, about 2.7 raw
                                            LSB (173) per update, crosses the band in 6 updates,
                                            fewer than the smallest SETTLE_COUNT
SETTLE_COUNT    10 to 255 updates,          Must cover at least one switching period, that is
                enforced, and at least      the ADC rate over the switching frequency (10 at
                f_ADC / f_sw                1 MHz and 25 at 400 kHz with a 10 MHz ADC). A
                                            shorter count can arm on the quiet part of the
                                            ripple of one period
==============  ==========================  =====================================================

The figures of SLOPE_EN and FP_SLOPE were measured while the slope was taken
from e, before the settle count was added. With that rule the two triggers
together (FP_ENTRY 2560, FP_EXIT 640, FP_SLOPE 192, FP_HOLDOFF 32) cycled
after a 240 A to 120 A release at 13.2 V and held the output about 30 mV low.
After a release the integrator still carries the duty of the heavier load, so
the output falls steeply through the setpoint on its way back from the
overshoot, and an armed slope trigger fires there. The overshoot clears the
settle count, so the slope trigger stays disarmed until the output has stayed
inside SETTLE_BAND for SETTLE_COUNT updates. With the load line on, the droop
steps of e no longer reach the slope.

The level trigger stays armed after a release. At 1 MHz and 13.2 V the
output undershoots by up to 20.5 mV (e = 2624) about 12 us after a 240 A to
120 A release, once the integrator has absorbed the overshoot, so a level
trigger at FP_ENTRY 2560 enters there (``top_edge_a_1mhz``,
``top_edge_c_1mhz``). With FP_MAX_ON 1 the output recovers. With FP_MAX_ON 2
the pulse raised the phase currents from 106 A to 296 A against a 120 A load
and tripped OV at 0.855 V. At 400 kHz no release entered.

FP_ENTRY must lie above the closed-ramp band B of section 5.5 (1504, or
11.75 mV, at the reset VREF and SS_STEP), because the loop may enter CLOSED
with an error up to B.

dI is the largest load step that the fast path must carry, and 11 A is
(Vin - Vout) / L over one update at 12 V. The fast path is off at reset
(FP_ENTRY and FP_SLOPE at 0xFFFF, SLOPE_EN clear), and FP_MAX_ON resets to 2,
so that enabling a trigger alone gives a bounded pulse. SETTLE_BAND resets to
256 and SETTLE_COUNT to 25. A write of FP_SETTLE with either field outside its
range is refused. The fast path carries load steps only. A load release is
left to the voltage loop.

5.10 Droop-filter settings
--------------------------

Unfiltered (LL_K = 0), the setpoint follows the sensed phase current. After a
load release the phase current lies below the load while the output gives back
its overshoot, so the setpoint rises past the load line, and each fast-path
pulse then swings the current and the setpoint with it. With the load line on
and the fast path enabled the level trigger entered 37 to 47 times after a
release (``top_fp_release_*_ll1_*``). LL_K sets how far the droop follows such
a swing.

A fast-path pulse of eight phases raises the total current by about 270 A
(dI) within one total-current update. The phases can lower it again no faster
than N x Vout / L (8 x 0.75 V / 100 nH, 60 A/us), so the filter input carries
the excursion as a falling series of samples, one per master period T, from
the one that sees the whole pulse.

``s_i = max(dI - 60 A/us x i x T, 0)``, i = 0, 1, 2, ...

With fewer phases the pulse and the rate of fall shrink together, so the
series is no longer and no larger. Each sample moves xf by at most its own
excursion over 2^k, so one pulse moves the droop by at most RLL x S / 2^k,
where S is the sum of the s_i. The first term alone, 270 A x RLL / 2^k, is the
step at the update that sees the pulse (54 mV / 2^k at 0.2 mOhm, RLL 205).

The criterion is that one fast-path pulse moves the droop by no more than the
smallest SETTLE_BAND, 1 mV (128 e units). The pulse then neither clears the
settle count of the slope trigger nor adds more than 1 mV to the e that the
level trigger compares with FP_ENTRY (at least 20 mV), so a pulse cannot trip
the next one through the setpoint. It needs

``2^k >= RLL x S / 1 mV``, that is ``tau >= RLL x S x T / 1 mV``

S x T is 975 A us at 400 kHz (S = 390 A), 900 A us at 500 kHz, 787.5 A us at
800 kHz and 750 A us at 1 MHz (S = 750 A), so at 0.2 mOhm the time constant
must be at least 195 us at 400 kHz and 150 us at 1 MHz. S x T grows with the
period, so the smallest time constant at which the fast path may run with the
load line on, at every frequency from 400 kHz to 1 MHz, is 195 us at
0.2 mOhm. It scales with RLL.

The bound and the largest movement of the droop of section 5.2 for one pulse
on a steady 120 A at 0.2 mOhm, computed bit for bit, are listed below.

====  ==========================  ==========================  ==========================
k     400 kHz (P = 900)           500 kHz (P = 720)           1 MHz (P = 360)
====  ==========================  ==========================  ==========================
5     80 us, 2.44 mV, 2.38 mV     64 us, 2.82 mV, 2.68 mV     32 us, 4.69 mV, 4.30 mV
6     160 us, 1.22 mV, 1.21 mV    128 us, 1.41 mV, 1.38 mV    64 us, 2.35 mV, 2.24 mV
7     320 us, 0.61 mV, 0.61 mV    256 us, 0.70 mV, 0.70 mV    128 us, 1.17 mV, 1.15 mV
8     640 us, 0.30 mV, 0.30 mV    512 us, 0.35 mV, 0.35 mV    256 us, 0.59 mV, 0.58 mV
====  ==========================  ==========================  ==========================

Each entry gives tau, the bound RLL x S / 2^k and the movement. The
recommended LL_K at 0.2 mOhm is 7 at 400 kHz (tau 320 us) and 8 at 1 MHz
(tau 256 us). At any other period the smallest k with 2^k >= RLL x S / 1 mV
applies (7 at 500 kHz and at 800 kHz). Because k counts master periods, a
setting made for 400 kHz is 2.5 times shorter at 1 MHz and must be raised
when the period is lowered. The register file does not enforce the minimum,
because it depends on RLL and PERIOD. With both fast-path triggers off any k
in the range may be used, and k = 0 gives the unfiltered droop.

The filter delays the load line after a real load change as well. The droop
comes within 0.05 mV of its final value about tau x ln(RLL x dI / 0.05 mV)
after a change dI, 6.5 tau for 40 to 200 A at 0.2 mOhm (2.08 ms at 400 kHz
and k = 7, 1.66 ms at 1 MHz and k = 8), and a static-accuracy measurement with
the load line on starts its window after that. The fast path still acts on the
real undershoot of a load step, because the setpoint moves down only slowly.

LL_K is the field RLL[19:16]. Its reset value is 0, and its range is 0 to 10.
The 11 fraction bits of xf keep the shortfall of section 5.2 below half an LSB
up to k = 10, and 10 covers a load line of 1.3 mOhm at 1 MHz by the rule
above. A write of RLL with LL_K
above 10 is refused, and neither field changes.

6 Divider
=========

6.1 Quotient
------------

``mrm_div_srt4`` divides an unsigned dividend a of DVD_W bits by an unsigned
divisor d of DVS_W bits. Its results are defined as exact integers.

``q = floor(a / d)``, ``rem = a - q * d``, ``q_rnd = q + ((2 * rem >= d) ? 1 : 0)``

The overflow flag is set when q_rnd is 2^Q_W or more, and the divide-by-zero
flag when d is zero. With either flag set, q and q_rnd are 2^Q_W - 1 and rem
is zero, so no result ever wraps. Otherwise rem < d and
q * d + rem = a hold for every result.

The divider is a radix-4 SRT divider with digit set {-2, ..., 2} and a
carry-save partial remainder. The divisor is normalized by a leading-zero
count. Each iteration picks a quotient digit from a constant selection table
indexed by a few leading bits of the carry-save remainder and of the
normalized divisor, and the iteration count is fixed by Q_W. The final
remainder is assimilated once, and a negative remainder is corrected by
adding d and subtracting one from q. The result is presented with a one-cycle
``o_done`` ceil((Q_W + 2) / 2) + 4 cycles after ``i_start`` (17 cycles for the
block's divider, 10 for the 10-bit test build). ``o_busy`` is high from the
cycle after the start to the cycle before the done, so a new start can be
taken in the done cycle, and a start while busy is ignored. A zero divisor
sets only the divide-by-zero flag.

6.2 Clients
-----------

One divider with DVD_W = 40, DVS_W = 16 and Q_W = 24 serves three clients, one
division at a time. Each client holds at most one pending request, and a newer
request from the same client replaces the pending operands. When several are
pending, the feedforward client goes first, then the sharing client, then the
reciprocal client. The clients are listed below.

==========  ==============================================  =====================================
Client      Division, rounded quotient                      Requested at
==========  ==============================================  =====================================
FF          ``(VREF << 22) / vinf``                         Every filtered Vin sample
Sharing     ``(max(itot, 0) << 3) / N8``                    Every total-current update
Reciprocal  ``RCP_DIVIDEND / VREF``                         Whenever no reciprocal is valid for
                                                            the present VREF and none is pending
                                                            or in flight
==========  ==============================================  =====================================

RCP_DIVIDEND is 27487790694, which is 2^38 / 10 rounded, so RV is
2^38 / (10 x VREF) and serves the presets of section 5.5. VREF is taken with
each FF and reciprocal request. ``o_rv_ok`` is a register. It is high in cycle t + 1
when, in cycle t, the newest accepted reciprocal (one strobed in cycle t
included) was computed from the VREF of cycle t, and it is low from reset until
the first one is accepted. It therefore rises in the cycle after
``o_rv_valid``, together with the first use of the new RV. A reciprocal request is pending from the cycle it is
made until its result is accepted or discarded, so a new one is made only
after that, and only when VREF then differs from the VREF of the newest
accepted reciprocal (or none has been accepted). A VREF below 1639 makes the quotient overflow, so no
reciprocal is accepted and soft start does not begin.

N8 is the sum of the weights of the switching phases (section 8.3). A sharing
request with N8 = 0 is ignored and leaves an older pending request in place.
A result with either flag set is discarded. ``o_ff_valid``,
``o_share_valid`` and ``o_rv_valid`` strobe one cycle after the divider's
done. Vin undervoltage does not block the reciprocal client.

6.3 Vin undervoltage
--------------------

While ``i_vin_uv`` is high no FF request is issued, and a pending one is
dropped. An FF division during which ``i_vin_uv`` was high in any cycle from its issue
to its done is discarded. FF keeps its last good value. ``o_ff_stale`` is high from reset,
rises in the cycle after ``i_vin_uv`` rises, and falls when an FF result is
accepted. An accepted result strobes ``o_ff_valid`` with the new FF.

7 Feedforward Use
=================

The feedforward is defined in section 5.4. Soft start waits for an FF that has
been accepted since the last time it went stale.

8 Phase Manager
===============

8.1 Ranks
---------

The usable set is the populated mask less every phase with a latched fault
(``i_usable``). Rank r is the r-th usable phase by index, counting from zero.
The switching count target N is held between N_MIN and the smaller of N_CFG
and the usable count, and the upper limit wins when N_MIN is above it. In fixed mode N equals that upper limit. In automatic
mode the estimate sets it (section 8.5). A rank that a hint pre-activates
(``i_prearm``) is wanted, so N is at least one more than the highest such
rank, within the usable count. A rank that a hint holds (``i_hold``) is never
shed, but a hold alone adds no phase. In fixed mode N returns to its limit as
soon as the pre-activation ends. In automatic mode a count that pre-activation
raised above the estimate's count, within the limit, then falls one phase at a
time under the rules of section 8.5. A count above the upper limit (N_CFG
lowered, or pre-activation above N_CFG) falls to the limit, or to one more than
the highest rank still held or pre-activated, as soon as nothing keeps it
there, in either mode and without waiting for DWELL, because the limit is the
configured maximum.

8.2 Phase states
----------------

Each phase moves through the states below. A phase is switching in RAMP_IN,
ON and RAMP_OUT, and its slot is its position by index among the switching
phases.

===========  =================================================================================
State        Behaviour
===========  =================================================================================
OFF          Enable low, output TRI. Goes to WAKING with enable high when its rank is wanted
             and the rail runs
WAKING       Counts ticks. At the low-to-high edge of synchronized ready the count is the
             measured wake latency. Goes to ON at full weight while the loop is OFF or WAIT,
             otherwise to RAMP_IN with weight 1. After WAKE_TIMEOUT ticks without the edge
             it reports a wake timeout
RAMP_IN      Weight rises by one at each of its own period starts, to ON at 8
ON           Weight 8. Goes to RAMP_OUT when its rank is no longer wanted
RAMP_OUT     Weight falls by one at each of its own period starts. At 0 the phase leaves the
             switching set, keeps its enable for P + 1 more ticks so that its last pulse
             ends, then drops the enable and goes to OFF_WAIT. An add or pre-activation that
             wants the rank again turns it back to RAMP_IN from its present weight
OFF_WAIT     Enable low. Goes to OFF once synchronized ready has been seen low and OFF_MIN
             ticks have passed since the enable fell. Reports ready stuck in every cycle
             from STUCK_TIMEOUT ticks after the enable fell until synchronized ready is
             seen low
===========  =================================================================================

A rank that stops being wanted in WAKING drops its enable and goes to
OFF_WAIT, and one that stops being wanted in RAMP_IN goes to RAMP_OUT from its
present weight. A RAMP_OUT phase wanted again at weight 8 goes straight to ON.
The measured wake latency counts from the first cycle with the enable high to
the first cycle with synchronized ready high, so it includes the synchronizer,
and it saturates at 20 bits. A phase that becomes unusable, or every phase when the rail stops,
drops its enable at once and goes to OFF_WAIT, except that a phase held LOW by
the overvoltage response (``i_force_low``) keeps its enable until that ends.
Synchronized ready that falls while a phase is switching reports ready lost.
The wake latency of a phase is the value of WAKE_DEFAULT until its first
measurement. Each report is a one-cycle pulse to protection, except ready
stuck, which is held while its condition lasts. READY_STUCK is then set again
in every cycle, so a write that clears it has no effect while the stage keeps
ready high (section 11.3), as with STAGE_FAULT while its fault line is high.
The phase stays out of the usable set for that time, and the ranks of the
other phases do not change. The report is last made in the first cycle in
which synchronized ready is low. A clear that takes effect in that cycle or
earlier leaves the cause set, and a later one clears it. The tick count since
the enable fell saturates, and it is compared with the present value of
STUCK_TIMEOUT in every cycle. A STUCK_TIMEOUT of zero reports as soon as the
enable has fallen, so STUCK_TIMEOUT must be set above the time the stage takes
to lower ready after its enable falls, synchronizer included. When a phase
becomes unusable or the rail stops, a phase in OFF stays in OFF, and a phase in
OFF_WAIT stays there with its tick count and its record of ready seen low.

``o_phases_ready`` is high when N is not zero and every wanted rank is ON.
``o_rank_on_full[r]`` is high when the phase of rank r is ON.

8.3 Counts and banks
--------------------

``o_n_switching`` is the number of switching phases, and ``o_n8`` the sum of
their weights. The bank for a count n is the two-bit field n - 1 of BANK_MAP,
and count 0 uses the field of count 1. ``o_bank_change`` pulses for one cycle
whenever the switching count or the bank that BANK_MAP gives for it changes,
and ``o_bank`` gives the new bank in that cycle.

8.4 Load estimate
-----------------

At every total-current update the estimate follows a higher current at once
and otherwise decays toward it with a time constant of 2^k updates, k = EST_K
(6 to 16).

``acc = (itot > (acc >>> 16)) ? (itot << 16) : acc + (((itot << 16) - acc) >>> k)``

``est = acc >>> 16``, with acc s36 reset to zero.

8.5 Adding and shedding
-----------------------

In automatic mode the count is evaluated at every estimate update.
ADD_TH[n] is the estimate at which n phases are needed (n = 2 to 8).
The count rises at once to 1 + the number of n in 2..8 with est >= ADD_TH[n]
when that is more than the present count, several phases at a time. It falls
by one, shedding the highest rank, when all of the following hold.

* est < ADD_TH[N] - HYST, signed.
* More than DWELL ticks have passed since the last change of N, whatever its
  cause.
* No hint holds rank N - 1 or a higher rank.
* The fast path is not active and has not been active in the last DWELL ticks.

Entering automatic mode keeps the present N. The count then changes only at
estimate updates under the rules above, and the dwell runs from the last change
of N, not from the change of mode. A count that has been steady for more than
DWELL ticks can therefore shed one phase at the first update, and the next phase
only more than DWELL ticks later. The mode change never removes phases in one
step, which a user expects because the estimate may lag a load that fixed mode
was carrying.

8.6 Current balance and ramps
-----------------------------

The balance loop runs at every sharing-quotient update (``i_share_valid``)
with the quotient S and the averages in that cycle. A phase integrates when it
is ON, the fast path is not active, and since the previous balance update it
was neither truncated by overcurrent nor skipped by the output rule of
section 9.9 (``i_output_skip``). A phase that does not integrate is frozen.

``err = sat(S - avg, 21)``

``tacc = sat(tacc + ((BAL_KI * err) >>> 10), 24)`` for integrating phases

The mean of the accumulators of the M phases that are ON is then removed, so
that the trims always sum to nearly zero and the common duty stays with the
voltage loop.

``mean = (sum * RCP[M] + 2^15) >>> 16``, RCP = {65536, 32768, 21845, 16384,
13107, 10923, 9362, 8192} for M = 1 to 8

``tacc = sat(tacc - mean, BAL_LIM << 8)`` (limited to +-BAL_LIM x 256) for
every ON phase. The trim of an ON phase is

``trim = clamp((tacc >>> 8) + pterm, -BAL_LIM, BAL_LIM)``

where ``pterm = (BAL_KP * err) >>> 10`` for an integrating phase and zero for
a frozen one. A phase in RAMP_IN or RAMP_OUT holds its accumulator and has
``trim = clamp(tacc >>> 8, -BAL_LIM, BAL_LIM)``. The trims of switching phases
change only at a balance update, all together, in cycle t + 26 for an
``i_share_valid`` in cycle t. A phase that leaves the switching states has its
accumulator and trim cleared within two cycles. A truncation in the cycle
before ``i_share_valid`` counts for that update, and ``i_fast`` is taken in the
cycle of ``i_share_valid``. An ``i_output_skip`` pulse counts for the update
whose ``i_share_valid`` comes in the same cycle or later, and for no other.

A phase that joins or leaves moves its current by a ramp step A added to its
on-count product (section 9.3), so that its current follows its weight over
its ramp in every mode, with the balance loop on or off. The balance loop
alone cannot do this, because a trim is at most BAL_LIM and the ramping
phases hold theirs. A is a feed-forward term. One count of on-time moves the
current of a 100 nH phase by Vin / (360 MHz x 100 nH), 0.333 A at 12 V, so
one ampere per period takes 3 counts at 12 V.

At every total-current update (``i_itot_valid``), with itot and the number N
of phases in the switching set of the phase manager in that cycle
(``i_n_switching``), the share q (1/64 A) and the two steps (on-counts with
16 fraction bits, u22) are

``q = (N == 0) ? 0 : (max(itot, 0) * RCP[N] + 2^15) >> 16``

``R_OUT = min(384 * q, 2^22 - 1)``

``R_IN = min((3511 * q + 4) >> 3, 2^22 - 1)``

with RCP of the table above. R_OUT moves one eighth of the share per period
and R_IN one seventh (3511 / 8 is 3 x 2^16 / (64 x 7) rounded), because a
phase in RAMP_OUT starts eight periods with a weight of 1 or more, and a
phase in RAMP_IN starts seven before it reaches ON (each of its period starts
raises the weight, from 1). q, R_OUT and R_IN reset to zero, and the values
of an update strobed in cycle t hold from cycle t + 3.

The DPWM forms the steps from its inputs ``i_switching``, ``i_ramp`` and
``i_ramp_in``. A phase is in the switching set of the phase manager when
``i_switching[p]`` is high. Within that set it is in RAMP_IN when
``i_ramp_in[p]`` is high, in RAMP_OUT (with a weight of 1 or more, because a
phase at weight 0 has left the set) when ``i_ramp[p]`` is high and
``i_ramp_in[p]`` low, and ON when both are low. In every cycle, with
n_in, n_out and M the numbers of phases in RAMP_IN, RAMP_OUT and ON that are
also in the switching set of the master period (section 9.1),

``C = (M == 0) ? 0 : rnd((n_out * R_OUT - n_in * R_IN) * RCP[M], 16)``

and the step of phase p is given below.

===============================================  ===========================
Phase p                                          A[p] (s26, counts x 2^16)
===============================================  ===========================
RAMP_IN                                          R_IN
RAMP_OUT                                         -R_OUT
ON                                               C
Outside the switching set of the phase manager   0
===============================================  ===========================

The A[p] of cycle t is formed from the inputs, the membership of the master
period, the counts, R_OUT and R_IN of cycle t - 2, and A resets to zero. A
phase takes its own step whether or not it is yet in the switching set of
the master period, so that a phase that joins in slot 0, whose first start
is computed before the wrap, takes R_IN at all seven of its starts in
RAMP_IN. The counts take only phases in the switching set of the master
period, so that the ON phases start to take the opposite steps once the new
phase switches. Between them the ON phases take the opposite of the steps of
the ramping phases, so the volt-seconds of a master period and the voltage
loop hardly see the ramp, and the ON phases pick up the current that a shed
phase gives up. At the first and last period of a ramp an ON phase may take
one opposite step more or fewer than the ramping phase, depending on the
order of the slots. The steps act in every loop state and do not depend on
the balance registers, the fast path or protection. A step that takes prod
below zero is cut there (section 9.3), so a phase in RAMP_OUT that carries
more than about 8 x Vout x T / L (60 A at 1 MHz) takes longer than its ramp
to reach zero.

A phase that joins has no current, and a pulse of the whole on-count from
zero current would leave its mean current half a ripple above zero for the
whole ramp and past its share at the end by dI / 2, where
dI = (Vin - Vout) x Vout / (Vin x L x f) is the ripple (17.6 A at 400 kHz
and 7.0 A at 1 MHz and 12 V). The first period start of a phase in RAMP_IN
after it joined the switching set of the master period therefore takes half
of Dp x P (section 9.3), so that the ripple of the phase starts centred on
zero.

The step assumes 100 nH and 12 V and leaves out the DCR. At 10.8 V and
13.2 V a ramp moves 0.9 and 1.1 times its share. A phase whose ramp ends
short of its share reaches it through the balance loop, or with the loop off
through its DCR with L / DCR (200 us, section 8.8). A phase that enters
RAMP_OUT after the on-count of its next period start was computed (section
9.3) starts only seven periods with the step, so it ends with about one
eighth of its share, which then decays while it is LOW and TRI.

The ramps meet the following target in the plant of the Test Plan in
continuous conduction, with 100 nH per phase and Vin from 10.8 to 13.2 V,
with the balance loop off (BAL_KP, BAL_KI and BAL_LIM zero) and with it on.
For a phase in RAMP_OUT, I0 is its mean current over its last period before
its first period start in RAMP_OUT, and the linear ramp falls from I0 at
that start to zero eight of its periods later. For a phase in RAMP_IN, I0 is
the mean per-phase current of the switching phases over its first period in
ON, and the linear ramp rises from zero at its first period start to I0
seven of its periods later. Over each period of the ramp, the mean current
of the phase lies within 0.25 x I0 of the mean of the linear ramp over that
period. Under diode emulation the current of a phase cannot fall below zero
and returns to zero in every period of discontinuous conduction, so a
phase's current there follows its on-count and not a ramp, and the target
does not apply. The steps and the halved first start act there as well.

8.7 Balance settings
--------------------

The balance loop updates once a master period (T = P / 360 MHz). Above
DCR / (2 pi L), 800 Hz, a trim step integrates into the phase current at
Vin / (65536 x L), 1.83 A/ms per trim LSB at 12 V. The loop senses the IMON
average, whose time constant is 8 x 2^AVG_SHIFT ticks (1.42 us at 6). The
proportional gain sets the crossover and the integral gain sets a zero.

``wc = BAL_KP x Vin / (2^20 x L)`` rad/s (114 x BAL_KP at 12 V)

``wz = BAL_KI / (256 x BAL_KP x T)`` rad/s

Per update, with the error in 1/64 A, the loop gain, the zero and the filter
pole are

``K = wc x T = BAL_KP x Vin x T / (2^20 x L)``

``r = wz x T = BAL_KI / (256 x BAL_KP)``

``m = P / (8 x 2^AVG_SHIFT)``, ``a = exp(-m)``

The trims of update n are committed after its sample, and the phase in slot
0 takes them at the next wrap, so the loop is modelled with one whole update
of delay. The phase current ramps under the held trim and the average
filters that ramp, which gives the open-loop transfer function per update

``L(z) = K x (1 + r z / (z - 1)) x ((m - 1 + a) z + 1 - a - m a) / (m z (z - 1) (z - a))``

With BAL_KI = 0 the closed loop is a cubic, and the Jury conditions bound K
by Kmax, the positive root of

``b0^2 K^2 + (b1 + (1 + a) b0) K - (1 - a) = 0``

``b1 = (m - 1 + a) / m``, ``b0 = (1 - a - m a) / m``

The gain margin is then Kmax / K. The zero lowers both margins, which are
read from L(e^jwT). A tick-level model of the loop with the eight slot
offsets, the IMON stagger and latency and the trim commit put the limit
within 1 % of Kmax at P = 360 and 7 % above it at P = 900, where most slots
take the trims in the period of the sample. The bound at the AVG_SHIFT that
the rule at the end of this section gives is listed below.

====  =========  =====  =====  ======================  ======================
P     AVG_SHIFT  m      Kmax   BAL_KP limit at 12 V    BAL_KP limit at 13.2 V
====  =========  =====  =====  ======================  ======================
360   7          0.352  0.725  6337                    5761
900   8          0.439  0.738  2579                    2345
====  =========  =====  =====  ======================  ======================

The earlier measurements (6144 stable and 8192 oscillating at P = 360, 2048
stable and 3072 oscillating at P = 900) bracket the bound at AVG_SHIFT = 6
and 12 V, which is 6748 and 3025. At 13.2 V, with AVG_SHIFT by the rule,
BAL_KI = 0 and BAL_LIM = 1024, the trims varied by at most 101 LSB rms at
BAL_KP = 6400 and by 424 to 535 LSB rms at 7168 (P = 360), and by at most
82 LSB rms at 2304 and 91 to 314 LSB rms at 2688 (P = 900). The bound
therefore holds at P = 900 and is 11 to 24 % low at P = 360, for a reason
that was not found.

The ranges below keep a gain margin of at least 2.5 at P = 900 and
Vin = 13.2 V with BAL_KI at its maximum, and a zero at most a third of the
crossover.

==========  =============================  ====================================================
Setting     Range                          Reason
==========  =============================  ====================================================
BAL_KP      256 to 832, or 0 with          Gain margin at P = 900 and 13.2 V with BAL_KI at
            BAL_KI = 0 (off)               its maximum
BAL_KI      0 to 0.0098 x BAL_KP^2         The zero stays below wc / 3 at P = 360 and 12 V,
                                           which is the binding period (6784 at
                                           BAL_KP = 832). With BAL_KP = 0 the loop is an
                                           integrator on the phase lag and oscillates from
                                           about BAL_KI = 2048
BAL_LIM     32 to 64, or 0 (trims held     A phase at 240 A and 10 % low DCR needs 9 LSB at
            at zero)                       10.8 V. A trim of BAL_LIM moves a phase by up to
                                           BAL_LIM x 0.37 A, which bounds what a failed IMON
                                           can do
==========  =============================  ====================================================

The margins of L(z) at the edges of the ranges and 13.2 V are listed below.

=======  ======  ============  ============  ============  ============
BAL_KP   BAL_KI  Gain margin   Phase margin  Gain margin   Phase margin
                 P = 360       P = 360       P = 900       P = 900
=======  ======  ============  ============  ============  ============
832      6784    6.1           48 degrees    2.54          34 degrees
832      0       6.9           65 degrees    2.82          42 degrees
256      642     21.7          66 degrees    8.9           66 degrees
=======  ======  ============  ============  ============  ============

BAL_KP ended at 1024, and the limits were given as about 6700 and 2900.
Those hold at AVG_SHIFT = 6, but the rule below sets 7 at P = 360 and 8 at
P = 900. There BAL_KP = 1024 with BAL_KI = 10240 has a gain margin of 2.0
and a phase margin of 26 degrees at P = 900 and 13.2 V, so the range now
ends at 832. The statement that BAL_KI = 65535 at BAL_KP = 1024 stayed
stable was removed, because that zero lies above the crossover. At P = 360
and BAL_LIM = 64 it gave trims of 50.6 LSB rms and 128 LSB p-p at 240 A,
which is a limit cycle held by BAL_LIM.

The proportional path passes the noise of the sensed error to the trims at
BAL_KP / 16 LSB per ampere. At P = 900 and BAL_KP = 1024 the trims varied
by 15 to 19 LSB rms with no effective limit (BAL_LIM = 1024), about 0.27 A
rms of sensed error, and at BAL_KP = 256 by 6 to 15 LSB rms. A variation
near BAL_LIM / sqrt(2) at BAL_LIM = 32 is therefore noise and not an
oscillation.

The loop equalizes the sensed averages, so the average must hold no ripple
that depends on the slot. Each slot's average is taken at the sharing update,
at a fixed point of its own ripple, and at AVG_SHIFT = 6 and P = 900 that
left 11 % spread with the loop running, against 2.9 % at AVG_SHIFT = 8.
AVG_SHIFT should therefore give 8 x 2^AVG_SHIFT >= 2 P (7 up to P = 512, 8 up
to P = 900), which lowers the BAL_KP limits by 6 to 15 %. All balance
registers reset to zero, which is the loop off.

8.8 Phase current spread
------------------------

With the balance loop off every switching phase has the same mean Dp
(section 9.8), so the phases share as their DCR allows. In steady state

``Ik = I x (1 / Rk) / sum(1 / Rj)``

The deviation of phase k from the per-phase mean I / N is then
(1 / Rk) / mean(1 / Rj) - 1. For eight DCRs spaced evenly over +-10 % it lies
between -9.5 % and +10.6 %. For any eight DCRs within +-10 % it lies between
-16.3 % and +18.9 %.

The differential current settles with L / DCR, 200 us. After a load step
from I0 to I the deviation of phase k is

``dk(t) = ((1 / Rk) / mean(1 / Rj) - 1) x (1 + (I0 / I - 1) x exp(-t x DCR / L))``

when the phases had settled at I0, because a step moves every phase by the
same current at first.

The correction leaves each slot only the duty noise above
1 / (2 pi x 11.4 us). Taken as white noise sampled once a period, that noise
gives a phase current error of

``sigma = Vin x sigma_d x sqrt(T x 4096 / (2 x 360 MHz)) / (65536 x L)``

which is 0.16 A for the 36 LSB rms duty noise measured at 120 A and P = 360.
This is an upper estimate, because most of the duty noise lies well below the
update rate. Measured after 1 ms at the load with evenly spaced DCRs, the
difference from the DCR share was 0.07 A rms and 0.16 A at worst over eight
runs of eight phases. A per-phase allowance of 0.3 A covers both.

The limit below applies with eight phases, P = 360, Vin = 12 V, the balance
loop off, DCRs spread evenly over +-10 %, the load held for at least 1 ms
(five time constants) and the currents averaged over at least 100 us.

==========  =====================  ===================
Load        DCR term               Limit (deviation)
==========  =====================  ===================
120 A       +10.6 % / -9.5 %       12.6 %
240 A       +10.6 % / -9.5 %       11.6 %
==========  =====================  ===================

The limit is the DCR term plus 0.3 A over the per-phase mean, which is 2.0 %
of 15 A and 1.0 % of 30 A. With the correction the worst deviation measured
between 10.4 % and 11.2 % at 120 A and between 10.4 % and 10.9 % at 240 A
over four seeds. Without it the deviation was 85 % at 120 A.

9 DPWM
======

9.1 Master counter and slots
----------------------------

The master counter runs from 0 to P - 1 and ``o_wrap`` is high in the cycle
in which it is zero. The switching set, the slots and the switching count N
are taken at the edge into that cycle and kept for the master period. The
period register is sampled 32 counts before the wrap, limited to 360 to 900,
and applied at the wrap, so that the phase in slot 0 starts with an on-count
computed from the new P. A PERIOD write in those last 32 counts takes effect
one master period later. The start offset of slot j is

``offset(j) = floor((2 * j * P + N) / (2 * N))``

which is round(j x P / N) with halves rounded up. It is computed with a
constant table of 1/(2N) with 18 fraction bits and a multiply, which is exact
over the whole range. Each offset is known before the master count reaches it.

9.2 Period start
----------------

A switching phase starts a period when the master count equals the offset of
its slot, provided that its drive is allowed (``i_drive_ok``), that it is not
HIGH, that at least MIN_OFF counts have passed since it left HIGH, and that at
least its last on-count plus MIN_OFF counts have passed since its last period
start. Otherwise it waits for the next occurrence of its offset. The period
start and the first HIGH cycle fall in the cycle in which the master count
equals the offset. Re-spacing and a change of period therefore never shorten
a pulse. They lengthen at most one off time per phase, by at most one period
when the last on-count plus MIN_OFF fits in the new period, and otherwise by
as many periods as it takes. A phase that leaves the switching set finishes
its pulse, stays LOW for MIN_OFF counts and then goes TRI. ``o_period_start[p]`` pulses in
the cycle of each period start, skipped periods included.

9.3 On-count and dither
-----------------------

Each phase latches its on-count at its period start. The count is computed
ahead through one shared multiplier. A turn counter, zero in the first cycle
after reset and advanced by one in every cycle modulo 8, names the phase
whose inputs are taken in each cycle. The inputs of phase p are the duty
register D, the slot bias correction c (section 9.8), the trim, the ramp
step A (section 8.6), the first-start flag f and the period P that the next
wrap applies (section 9.1), all of one cycle c0 in which the turn counter is
p. A period start of phase p in cycle s uses the inputs of the latest such
cycle c0 with c0 <= s - 4.

``Dp = clamp(D + c + trim, 0, 65535)``

``prod = max(((Dp * P) >> f) + A, 0)``, ``base = prod >> 16``,
``frac = prod & 0xFFFF``

f is 1 when phase p is in RAMP_IN (``i_ramp_in[p]``) and has not started a
period since it was last outside the switching set of the master period,
and 0 otherwise (section 8.6). A is zero for every phase while none ramps,
so that prod is then Dp * P.

``{carry, acc} = acc + frac`` (acc is u16, reset to zero and cleared whenever
the phase leaves the switching set)

``on = base + carry``

The accumulator advances at every period start, skipped periods included.
The rows of section 9.9, the fast path and truncation all act on the on-count
of this start. The on-count is then limited.

* If on < MIN_ON, the short-pulse carry of section 9.9 decides the period,
  with diode emulation on or off. No on-count is raised to MIN_ON.
* on is at most P - MIN_OFF.

MIN_ON + MIN_OFF must not exceed the smallest period in use. If it does, a
pulse still lasts MIN_ON (section 9.7) and the next period start waits for
MIN_OFF after it (section 9.2), so periods are lost.

Skip mode is SKIP_EN, or the loop in any state but CLOSED. Section 9.9 gives
every reason to skip a period and the order in which they apply.

9.4 Output
----------

From its period start a phase is HIGH for the on-count and LOW for the rest of
the period. In skip mode it drives LOW for at least MIN_OFF counts after a
pulse, then stays LOW until a zero-cross pulse of its own (``i_zc[p]``), and
then TRI until its next period start. A zero-cross pulse counts from the first
cycle after the pulse, also inside MIN_OFF. Skip mode is read in every
cycle. After a withdrawn drive a phase stays TRI until its next period start
or an override pulse. A skipped period is TRI throughout in
skip mode and LOW throughout otherwise.

9.5 Truncation
--------------

While ``i_truncate[p]`` is high a HIGH pulse ends as soon as it has lasted
MIN_ON counts. The phase then stays LOW, or follows the skip-mode rule, until
its next period start, and the fast path cannot drive it HIGH again in that
period. A period whose start finds ``i_oc_hold[p]`` high is skipped.
``o_truncated[p]`` pulses once for every period in which a pulse that had
reached MIN_ON was ended by ``i_truncate``, or that was skipped for
overcurrent.

9.6 Fast-path override
----------------------

While ``i_fast`` is high every phase of the switching set whose drive is
allowed and that is neither held nor truncated for overcurrent goes HIGH as
soon as it has been LOW or TRI for MIN_OFF counts, and stays HIGH until the
override ends or it is truncated. A phase that is enabled and ready but not
yet in the switching set joins at the next master wrap, so it is not driven by
the override before then. A pulse of the override uses up the current period
of the phase. When the
override ends, a HIGH phase stays HIGH until it has lasted MIN_ON counts and
then goes LOW. Normal periods resume at the next period start that meets
section 9.2.

9.7 Priorities
--------------

The outputs come straight from flops. The conditions act in this order.

#. ``i_force_low[p]``: LOW, after MIN_ON if the phase is HIGH.
#. No drive allowed: TRI at once. This is the only case that may cut a pulse
   below MIN_ON.
#. Truncation (section 9.5).
#. Fast-path override (section 9.6).
#. Normal periods (sections 9.2 to 9.4).

No HIGH pulse is shorter than MIN_ON counts unless its drive was withdrawn, and
no phase goes HIGH less than MIN_OFF counts after it left HIGH.

9.8 Slot bias correction
------------------------

The error ADC runs at its own rate, which is in general not a multiple of the
ripple frequency N / P. The sampled output ripple then aliases to a tone that
is locked to the master period, and the compensator passes it to the duty.
Because every slot takes its duty at its own point of the master period, each
slot would otherwise see its own mean of that tone. With N = 8, P = 360 and an
ADC every 36 ticks the tone has a period of P / 2, and the slots took mean
duties up to 33 LSB apart from the mean. One duty LSB moves a phase current by
Vin / (65536 x DCR), 0.37 A at 12 V and 0.5 mOhm, so that 33 LSB alone moves a
phase by 12.1 A, 81 % of the 15 A per phase at 120 A. With the DCR spread the
measured deviation was 85 %. The correction gives every switching
slot the same long-run mean Dp. It integrates only the differences between
the slots, leaves the common duty to the voltage loop and adds no delay to the
path from the error sample to the on-count.

Each slot j has a bias integrator bias[j] (s23, duty LSB with 12 fraction
bits, reset to zero), which is kept by the slot and not by the phase that
holds it. The correction of slot j is

``c[j] = -rnd(bias[j], 12)``

with rnd of section 2.1, so that halves round toward plus infinity also for a
negative bias (rnd(-2048, 12) = 0, rnd(-2049, 12) = -1). c lies in [-1024,
1024]. The on-count of a phase (section 9.3) uses the c of the slot that the
phase holds in the master period in which the on-count is computed. It uses
c = 0 instead when any of the following holds in that cycle.

* The loop is not CLOSED.
* The phase is not in the switching set of the master period.
* The sampled period differs from P, or ``i_n_switching`` differs from N, so
  that the next wrap clears the integrators, or it is the wrap cycle in which
  they are cleared.

The ramp weight of a phase (section 8.2) acts on N8 and the sharing quotient
(section 6.2), and its state selects the ramp step A (section 8.6), which is
added to the product after Dp (section 9.3). Dp never carries either, so Dh
holds no ramp step, and a phase in RAMP_IN or RAMP_OUT takes the c of its
slot like any other.

Phase p integrates (h = 1) in a cycle when every condition below holds, and
otherwise h = 0.

* The phase is tracking (below).
* The phase is ON, not in RAMP_IN or RAMP_OUT (``i_ramp`` low).
* Dh is neither 0 nor 65535, where Dh is the Dp that the phase latched at its
  last period start.

A phase stops tracking in every cycle in which one of the following holds.

* The loop is not CLOSED, or ``i_fast`` is high.
* The phase is not in the switching set of the master period.
* The sampled period differs from P, or ``i_n_switching`` differs from N.
* The master count equals the offset of the phase's slot and the phase does
  not start a period (section 9.2).
* It is a wrap cycle that changes N, P, the membership of the phase or its
  slot.

It tracks again from the cycle after its first period start that falls in no
such cycle. A phase therefore integrates nothing from ``i_fast`` rising until
its first period start after ``i_fast`` falls, nothing from a missed offset
or a withdrawn drive until its next period start, and nothing after it joins
or moves until its first period start in the new slot. Slot 0 starts in the
wrap cycle with an on-count computed before the wrap, so a phase that the
wrap moves into slot 0 tracks from its second start. Dh is zero at reset and
is never integrated before the phase's first period start.

In cycle t the error of every phase with h = 1 is

``x[p] = lim(Dh - D - trim, 128)``

where D is the duty register and trim the present trim of the phase, both in
cycle t, and lim(v, 128) limits v to [-128, 128]. With M the number of phases
that have h = 1 in cycle t,

``xm = (sum(x) * RCP[M] + 2^15) >>> 16``, with RCP of section 8.6 and
RCP[0] = 0

``e[p] = x[p] - xm`` for h = 1, and e[p] = 0 otherwise.

The errors sum to zero up to the rounding of xm, so the corrections never
shift the common duty. Each cycle updates every integrator once.

``bias[j] = sat(bias[j] + e - m, 23)``

Here e is the error of cycle t - 2 of the phase that holds slot j in the
present cycle, and zero when no switching phase holds it. m is zero except at
master count 4, where it is the mean of bias[j] over the N slots at master
count 2, computed like xm with RCP[N]. It removes the rounding of xm that has
built up. The update of a cycle in which the loop is not CLOSED, and that of
the wrap cycle of a change of N or P, sets every integrator to zero instead,
because the offsets and with them the slot biases move. Every update also
sets bias[j] to zero for each slot j at or above N. A change of the
membership alone keeps the integrators, and a TRI or skipped period clears
nothing.

The limit of 128 LSB bounds what one duty step can do. The slots take a step
up to a period apart, so that the held Dp of the slots that have not yet
started differs from those that have by the whole step. With the limit one
step moves a correction by at most 2 x 128 x P / 4096 LSB (22 at P = 360, 56
at P = 900), against up to dD x P / 4096 for a step dD without it. The tone
that the correction removes lies well inside the limit.

The time constant is 2^12 ticks (11.4 us). The loop gain per period is
P / 4096, at most 0.22, so that the correction settles without overshoot. It
does not fight the balance loop, whose trim is taken out of x and which acts
through the phase current over many periods.

9.9 Light-load pulses
---------------------

An on-count below MIN_ON is never raised to MIN_ON, with diode emulation on or
off. Each phase keeps a short-pulse carry k, which collects such on-counts
until together they make one pulse of exactly MIN_ON. The delivered
volt-seconds then equal those commanded down to a duty of zero, no pulse from
the carry is wider than MIN_ON, and the charge of a period never falls as the
on-count rises. A pulse of the whole collected width would instead deliver a
charge that grows with its square in discontinuous conduction, and raising
short on-counts to MIN_ON would put a floor under the delivered duty. k is u8
in counts and resets to zero.

Every period start is decided by the first row below that applies. Here on is
the on-count of section 9.3 after the dither and before its limits. Every
input is taken in the cycle before the period start, which is the cycle in
which the master count is one below the offset of the slot (P - 1 for
slot 0, which starts in the wrap cycle). MIN_ON and MIN_OFF may come from any
cycle up to 16 cycles before the period start, so MIN_TIME should not be
written while the rail runs.

=====  ============================================  ==================  ==================
Row    Condition                                     Period              k after the start
=====  ============================================  ==================  ==================
1      ``i_oc_hold[p]`` high (section 9.5)           Skipped             k
2      Loop SS_OPEN and ``i_ss_skip`` high           Skipped             k
3      Output rule (below)                           Skipped             0
4      on >= MIN_ON                                  Pulse of on         k
5      k + on >= MIN_ON                              Pulse of MIN_ON     k + on - MIN_ON
6      Otherwise                                     Skipped             k + on
=====  ============================================  ==================  ==================

The rows are the same in every mode. A skipped period is TRI throughout in
skip mode and LOW throughout otherwise (section 9.4), so a period that the
carry skips in forced conduction keeps the low-side switch on and the phase
current falls at its full rate. Every pulse is then limited to P - MIN_OFF
(section 9.3). The output rule wins over the carry. A period that it skips
has no pulse even when k + on has reached MIN_ON or on is MIN_ON or more, and
it clears k. A pulse of row 4 leaves k as it is. k grows only in row 6, where
it stays below MIN_ON, so it never exceeds 254.

k is also set to zero in the cycle after every cycle in which one of the
following holds, and this clear wins over a period start in that cycle.

* Skip mode is off and was on in the cycle before (diode emulation
  released).
* The loop is OFF (rail off).
* The phase is not in the switching set of the master period (section 9.1).

While skip mode stays off, k is kept and collects on-counts like under diode
emulation. Truncation, the fast-path override and a forced LOW do not change
k. The other DPWM rules meet the carry as follows.

* Fast path. In a period that the carry skips, the override of section 9.6
  may still drive the phase HIGH, and the override pulse uses up that period.
  The carry neither adds to nor shortens an override pulse.
* Truncation. A carried pulse lasts exactly MIN_ON, and truncation of section
  9.5 ends a pulse only once it has lasted MIN_ON, so it never shortens a
  carried pulse.
* Dither. The dither accumulator of section 9.3 advances at every period
  start whatever the row, and on already includes the dither carry, so the
  dither fraction reaches k like any other count.
* Slot bias correction. The integrators of section 9.8 take the latched Dp,
  which a carried or collected period latches like any other, so the carry
  does not move them.
* Ramping phases. A phase in RAMP_IN or RAMP_OUT carries like any other, with
  its ramp step A inside on (sections 8.6 and 9.3).

The output rule skips the period of phase p when all of the following hold in
the cycle before its period start.

* Skip mode is on and the loop is SS_CLOSED or CLOSED.
* ``i_ss_skip`` is high, so the output lies on average at least the margin M
  above its target (section 5.5.1).
* Phase p is not in RAMP_IN (``i_ramp_in[p]`` low).
* Every phase of the switching set of the master period, p included, has its
  discontinuous-conduction flag set.

The discontinuous-conduction flag of a phase is taken at each of its period
starts. It is set when the output of the phase was TRI in the cycle before
that start, which means that its current reached the zero-cross threshold, or
that it was skipped or not driven, and it is cleared otherwise. For phase p
itself the rule uses the value being taken at this start. The flag is held
between period starts and cleared in every cycle in which the phase is not in
the switching set, so that a phase that has joined counts as continuous until
its first period start. Both clears win over a period start in the same cycle.
A phase that joins in slot 0 starts in the wrap cycle, whose decision cycle
still belongs to the previous master period, so that start leaves its flag
and k at zero, and the rule at that start takes the switching set of the
previous master period. A phase in RAMP_IN is exempt from the rule because it
has no current yet and would otherwise be held off by the ripple of the
others, but its flag still counts for the others. The rule is therefore off
while any switching phase is in continuous conduction.

A period that the output rule skips is TRI throughout, and
``o_output_skip[p]`` pulses in its period start cycle together with
``o_period_start[p]``. The balance loop holds the phase at its next update
(section 8.6). The rule bounds an overshoot to about one pulse while the
integrator moves from the preset of continuous conduction down to the duty of
discontinuous conduction, and the integrator keeps integrating, so the mean
output is still regulated. Section 5.5.2 gives the figures.

10 Hint Scheduler
=================

10.1 Push and table
-------------------

The register file hands a push to the scheduler as a one-cycle request whose
operands stay stable until the scheduler answers with its result, one or more
cycles later. The write response of HINT_CMD waits for that answer.

A hint is pushed by writing HINT_TS_LO, HINT_TS_HI and then HINT_CMD, which
holds the tag, the load L in 0.25 A steps and the duration D in units of 256
ticks. The push is decided in order by the checks below, and the first that
applies gives the result.

===================================================================  =============  ==========
Check                                                                Result         Response
===================================================================  =============  ==========
PREFETCH_EN clear                                                    PREFETCH_OFF   SLVERR
T - now > 2^46                                                       TOO_FAR        SLVERR
Tag live in the table                                                TAG_LIVE       SLVERR
No free event-log entry beyond those reserved                        NO_LOG         SLVERR
T + D - now < 0 (already over)                                       EXPIRED        OKAY
Table holds 16 hints                                                 FULL           SLVERR
Otherwise the hint is stored QUEUED                                  OK             OKAY
===================================================================  =============  ==========

An EXPIRED push logs an EXPIRED event and stores nothing. Every SLVERR result
sets its sticky flag in HINT_STATUS and changes nothing else. The phase count
a hint needs is fixed at push time as N_h = 1 + the number of n in
2..N_CFG with ADD_TH[n] <= 16 x L.

The table is kept sorted by the signed difference of timestamps, with ties in
arrival order. It performs one insert, removal or fire per cycle.

10.2 Firing and pre-activation
------------------------------

The lead of rank r is its wake latency plus (8 + HINT_MARGIN) x P ticks.
L_max is the largest lead over the ranks below the usable count. A QUEUED hint
becomes due in the first time sample with T - now <= L_max, which includes
every hint whose time has passed. The first QUEUED hint fires as soon as it is
due. The table fires one hint per cycle, so a due hint may wait some cycles
behind another hint or a bus request.

At fire time the hint is late when some rank r < N_h that is not ON had
T - now < lead(r) in the sample in which the hint became due, or when its T is
earlier than the T of a hint that is already FIRED. A late hint logs
ACTED_LATE at once. Any other FIRED hint logs ACTED at T when every rank below
N_h is ON, and ACTED_LATE otherwise.

Two hints with equal timestamps become due in the same sample and are judged
on it, each by its own ranks, and an equal T is not earlier. The second of them
is therefore never late only because it fired a cycle after the first. This is
what a user expects, because both hints pre-activate their ranks from the same
T - lead(r).

A FIRED hint holds every rank r < N_h (``o_hold[r]``) until T + D, and
pre-activates rank r (``o_prearm[r]``) while T - now < lead(r), until T + D. A
FIRED hint leaves the table at T + D. The outputs are the OR over the FIRED
hints.

The leads are not frozen when a hint fires. Pre-activation follows the present
lead(r), so a lead that grows after the fire (a longer period, a larger
HINT_MARGIN or a slower measured wake) starts the pre-activation of its rank at
once. The verdict at fire is not revisited, and the outcome at T shows whether
the ranks came on. This keeps every pre-activation on the latest estimate of
the time a rank needs to come on, which is what a user expects after changing
the period with hints in flight.

10.3 Cancel, prefetch off and the log
-------------------------------------

A write of HINT_CANCEL finds the hint by tag. A QUEUED hint is removed and logs
CANCELLED. A FIRED hint is removed, which ends its holds and pre-activations,
and logs RELEASED. A tag that is not live logs CANCEL_MISS. Clearing
PREFETCH_EN empties the table, logging CANCELLED for each QUEUED hint and
RELEASED for each FIRED one.

The event log holds 32 events and is read by popping HINT_EVENT. It keeps one
entry in reserve for every live hint whose outcome is not yet logged, and a
push is refused (NO_LOG) unless the logged events plus those reserved entries
are fewer than 32, so no outcome is ever lost. A RELEASED or CANCEL_MISS event
that would take a reserved entry is dropped and counted in HINT_DROPS, which
saturates at 65535.

A hint reserves one entry from its push until its outcome (ACTED, ACTED_LATE,
EXPIRED, CANCELLED, or RELEASED before an outcome) is logged, and the outcome
takes that entry. The reservation is released in the cycle the outcome is
logged. After ACTED or ACTED_LATE no entry is reserved for the hint, although
it stays live and holds its ranks until T + D, so a RELEASED that follows is an
extra event. Software is promised one outcome per hint, and a RELEASED after
the outcome only reports a cancel that came too late to matter.

Clearing PREFETCH_EN starts a flush that runs until the table is empty, even
if the bit is set again, and a push waits for it. A QUEUED hint whose T + D has
passed still fires, logs its outcome and then retires. L_max is zero when no
rank is usable. The outcome at T and the end of a hold come at most 4 cycles
after T and T + D, and a pre-activation starts one tick after T - lead(r). A
hint that becomes due on time is not late for the rank with the largest lead,
because its late test uses the sample that made it due.

11 Protection
=============

11.1 Phase overcurrent
----------------------

Overcurrent is compared on the raw IMON code, one comparator per phase, against
the per-phase raw limit OC_LIMIT, which software sets from that phase's
calibration. The shared calibration multiplier cannot meet the detection
latency for eight phases that strobe together. ``o_oc_hold[p]`` and
``o_truncate[p]`` are registered in the cycle after each strobe of phase p, high
when code >= OC_LIMIT[p], so that the DPWM output reacts within 3 cycles of
the strobe at the port.

Protection counts, per phase, consecutive periods that were truncated or
skipped for overcurrent (``i_truncated``). A period start after a period
without truncation clears the count. A truncation reported in the cycle of a
period start counts for the period that starts, only the first truncation of a
period counts, and the count restarts at zero when the fault latches. When the count reaches OC_COUNT the phase
latches an overcurrent fault. An OC_COUNT of zero never latches.

11.2 Faults
-----------

The causes below are latched. A phase cause latches a phase fault, which holds
that phase TRI with its enable low and removes it from the usable set, so the
other phases are re-ranked and re-spaced. A rail cause latches only while
RAIL_EN is set, clears RAIL_EN (``o_rail_trip``) and stops the rail.

=================  ============================================================  ===========
Cause              Latched when                                                  Kind
=================  ============================================================  ===========
OVERCURRENT        Section 11.1                                                  Phase
STAGE_FAULT        Synchronized fault line high on a populated phase             Phase
READY_LOST         Report from the phase manager                                 Phase
WAKE_TIMEOUT       Report from the phase manager                                 Phase
READY_STUCK        Report from the phase manager                                 Phase
OV                 OV_COUNT consecutive error samples above the OV threshold     Rail
UV                 UV_COUNT consecutive error samples below UV_TH, loop CLOSED   Rail
VIN_UV             Vin undervoltage flag high                                    Rail
NO_PHASE           Usable set empty                                              Rail
SS_TIMEOUT         Soft start not done in time (``i_ss_timeout``, section 5.5)   Rail
=================  ============================================================  ===========

Every cause latches in the cycle after its event. A run of OV or UV samples
that has reached its count latches as soon as RAIL_EN is set, and a sample
outside CLOSED restarts the UV run. A sample in OFF restarts the OV run. The
OV threshold is OV_TH in CLOSED. In WAIT, SS_OPEN and SS_CLOSED it is
``min(max(OV_TH, e0 + 20), 510)``, where e0 is the raw error of the first
sample that protection sees after the loop leaves OFF (the pre-bias level),
and that first sample is compared against it too. Soft start may therefore
hold a pre-biased output but not raise it by more than 10 mV, and a clipped
sample (511) always counts. ``o_rail_trip`` pulses when a rail cause
goes from clear to set.

The Vin undervoltage flag (``o_vin_uv``) is high from reset, rises at a
filtered Vin sample below VINUV_TH and falls at one of VINUV_TH + VINUV_HYST or
more. An OV_COUNT or UV_COUNT of zero acts as one.

11.3 Responses
--------------

The rail runs (``o_rail_run``) while RAIL_EN is set, no rail cause is
latched, the Vin undervoltage flag is low and the usable set is not empty, so
that a restart inside the Vin hysteresis band never runs for a cycle. Drive is allowed (``o_drive_ok[p]``) while the rail runs, the phase
is enabled and its synchronized ready is high, and it has no phase fault. This
output is combinational from synchronized ready, so that no phase leaves TRI
unless ready was high in the cycle before.

While OV is latched and the latest error sample is above OV_TH, every phase
that is enabled and ready and has no phase fault is held LOW
(``o_force_low``). When a sample at or
below OV_TH arrives the hold ends and the phases go TRI with their enables low.

A write of one to a cause clears it. A cause that is set by hardware in the
same cycle as its clear stays set. A phase becomes usable again when all its
causes are clear. The rail starts again, through a new soft start, when
software has cleared the rail causes and sets RAIL_EN.

12 Latency Summary
==================

The latencies below are the limits that the testbench checks.

=====================================================  =========================
Path                                                   Limit (cycles)
=====================================================  =========================
Error strobe at the port to duty register of the DPWM  20
Error strobe at the port to ``o_fast``                 6
IMON strobe at the port to overcurrent truncation      5
IMON strobe to calibrated sample                       8 + 3
Master wrap to total current                           4
=====================================================  =========================
