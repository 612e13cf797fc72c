..
   ==========================================================================
   dpc_specification.rst : behaviour, number formats and timing of the DPC
   ==========================================================================

=======================
DPC Block Specification
=======================

1 Design
========

The droop-response and power-capping controller (DPC) throttles the packet
cores of the SmartNIC. It has two control paths that end in one throttle
unit. The droop path compares on-die sensor codes with three thresholds every
cycle and lowers the issue enables of the affected core clusters within three
clock edges. The power-cap path takes rail voltage and current telemetry,
computes power, keeps a short and a long exponential average and an energy
count, and runs two PI power limiters and a current limiter that give a cap
demand in cluster-levels. The throttle unit takes, per cluster, the largest of
the droop level, the cluster's share of the cap demand, the alert level and a
software floor, applies it at once when it rises and releases it at a
programmed rate. A comparison against a shared bit-reversed counter turns the
applied level into an issue-enable bit every cycle.

The block is usable alone. It shares with the Marmolada-VRM regulator only the
AXI4-Lite slave and the synchronizer wrappers. Its ports, registers and reset
behaviour are given in the DPC Interface Specification.

The block is built from the units below.

===================  ==========================================================
Unit                 Modules
===================  ==========================================================
Bus and registers    ``mrm_axil_slave``, ``mrm_dpc_regfile``
Droop detector       ``mrm_dpc_droop``
Power cap            ``mrm_dpc_tlm``, ``mrm_dpc_cap``, ``mrm_dpc_mult``
Throttle             ``mrm_dpc_throttle``, ``mrm_dpc_pattern``
Common               ``mrm_axil_pkg``, ``mrm_dpc_pkg``, ``mrm_dpc_reg_pkg``,
                     ``mrm_sync``, ``mrm_rst_sync``
===================  ==========================================================

The top level ``mrm_dpc_top`` has the parameters NS (sensors, 1 to 8, release
value 8) and NC (clusters, 2 to 16 and a power of two, release value 16).

2 Conventions
=============

2.1 Arithmetic
--------------

Every arithmetic path is exact integer arithmetic on the formats of section 3,
and the C reference model computes the same integers. ``x >>> s`` is an
arithmetic shift right (the floor of x / 2^s), ``x >> s`` a logical shift of a
non-negative value, and ``clamp(x, lo, hi)`` limits x to [lo, hi].
``max`` of several values is the largest of them.

2.2 Cycles and edges
--------------------

Every time in this document counts clock cycles. Edge t is the rising clock
edge that ends cycle t. A value "at edge t" is the value a register takes at
that edge and holds in cycle t + 1. A port sample "before edge t" is the value
present at the port in cycle t, taken by the port register at edge t.

The register file answers a request one edge after the bus slave passes it
on, and the slave raises its response one edge later. A register write
therefore takes effect at edge t - 1, where t is the edge at which
``o_axil_bvalid`` rises for it, and every unit sees the new value from cycle
t. A read returns the values held in cycle t - 1, where edge t raises
``o_axil_rvalid``, and a side effect of the read (a clear or a snapshot) acts
at edge t - 1.

3 Number Formats
================

The formats below are declared in ``mrm_dpc_pkg``.

=======================  =========  ===========================================
Value                    Format     Scale
=======================  =========  ===========================================
Sensor code              u8         2 mV per LSB above 0.5 V
Calibration offset       s8         code LSB, added to the raw code
Corrected code           s10        raw code plus offset
Threshold                u8         corrected code
Corrected threshold      s10        threshold minus offset
Severity                 u2         0 to 3
Level                    u9         0 to 256 blocked cycles of every 256
Telemetry voltage V      u16        2^-13 V
Telemetry current I      u16        2^-6 A
Interval                 u16        cycles, saturating at 65,535
Power P                  u21        2^-8 W, ``(V * I) >> 11``
Average                  u41        power with 20 fraction bits
Average read value       u21        average ``>> 20``
Energy                   u64        power LSB times cycles, modular
Demand                   u13        cluster-levels, 0 to DMAX (at most 4,096)
Limiter error e          s18        power LSB, clamped
kp, ki                   u16        see section 6.4
PI integrator            u29        demand with 16 fraction bits
=======================  =========  ===========================================

4 Droop Path
============

4.1 Sensor port and thresholds
------------------------------

Each sensor's code and valid bit are registered at the port. A sensor is
enabled by its bit of SNS_EN and the droop path by CTRL.DROOP_EN. For every
sensor s the block keeps three corrected thresholds, registered,

``thc_j[s] = TH_j - OFFSET[s]``  (j = 1, 2, 3, s10)

recomputed every cycle from the registers, so a write of THRESH or OFFSET is
seen by the compares one cycle after the configuration changes. The severity
of a valid sample with raw code x is 3 when ``x <= thc_3``, else 2 when
``x <= thc_2``, else 1 when ``x <= thc_1``, else 0, each compare on signed
values with x zero-extended.

4.2 Sensor severity and stale sensors
-------------------------------------

Each sensor keeps the severity of its last valid sample (``sev_hold``, 0 after
reset and while the sensor or the droop path is disabled). Its present
severity is:

* 0 while the sensor or the droop path is disabled,
* the sample's severity in a cycle whose registered valid bit is high,
* else STALE_CFG.SEV while the sensor is stale,
* else ``sev_hold``.

A stale counter per sensor counts consecutive cycles whose registered valid
bit is low, saturating at 65,535, and is cleared by a valid cycle. The sensor
is stale in every cycle in which the counter is at or above STALE_CFG.TIMEOUT
(a timeout of 0 turns stale detection off), so it stops being stale in the
cycle after a registered valid bit is high. The sensor's SNS_STALE cause
latches at the edge that ends the first stale cycle. Only enabled sensors
count. The counter is held at 0 while the sensor or the droop path is
disabled, and a disabled sensor is never stale.

4.3 Cluster severity
--------------------

The severity of cluster c is the largest present severity over the sensors
set in its CLUSTER[c].MASK, and 0 when the mask is empty. It is registered.
The throttle maps severity 1, 2 and 3 to the levels SEV_LEVEL1, SEV_LEVEL2 and
SEV_LEVEL3, and severity 0 to level 0. A level of 256 stops the cluster.

4.4 Latency
-----------

The path has three registers: the sensor port, the cluster severity and the
throttle outputs. A sample at or below a threshold present at the port before
edge k is taken at edge k, its cluster severity is registered at edge k + 1,
and ``o_level`` and ``o_issue_en`` change at edge k + 2. At level 256 the
issue enable is low from that edge, and at a lower level L the first blocked
cycle follows within 768 / L cycles. The bound is three times the mean
spacing of blocked cycles, not twice, because the L blocked codes form one run
in bit-reversed order, and a run can straddle the aligned blocks whose codes
are evenly spaced in time (2.8 x 256 / L at worst, over every level and
cluster offset).

4.5 Sensor statistics
---------------------

Per enabled sensor, while the droop path is enabled, every valid sample
updates the lowest corrected code (``raw + OFFSET``, s10, with the OFFSET of
the cycle in which the registered sample is compared) and, when its severity
is 2 or 3 while ``sev_hold`` is 0 or 1, increments a saturating 16-bit event
count. A valid sample of an enabled sensor at severity 3 while the droop path
is enabled latches the SEV3 cause. While the droop path is disabled both
values hold, and a read still clears them. To keep the statistics without
throttling, CTRL.DROOP_EN is set with SEV_LEVEL1 to SEV_LEVEL3 at 0.

Reading SNS_STAT[s] returns both values and, at the edge of the read, sets the
lowest code to 511 (no sample yet) and the count to 0; a sample in the same
cycle is counted after the clear.

5 Telemetry
===========

5.1 Capture and interval
------------------------

A counter ``since`` counts the cycles after the previous strobe, from 0 at
reset, saturating at 65,535. A strobe (``i_tlm_valid`` high) is taken at the
port register together with its interval, which is ``since`` plus one
(saturating), so strobes 360 cycles apart carry an interval of 360. Each
captured strobe updates TLM_LAST, INTERVAL and the peak current
(``PEAK_CURR = max(PEAK_CURR, I)``) at the edge that captures it, and a write
of any value to PEAK_CURR clears it to 0. A strobe captured at the edge of the
clear is taken after the clear, so PEAK_CURR then holds its current.

5.2 Launch, holding register and overrun
----------------------------------------

An update runs as a fixed sequence of SEQ_LEN = 32 cycles from its launch edge
to its commit edge, at which every result of section 6 changes at once. The
sequence is busy from its launch edge to its commit edge and idle in the
cycle after the commit, so launches are at least 33 edges apart.

In every cycle in which the sequence is idle, it is launched at the next edge
with, in order of priority:

1. the strobe in the holding register, if the holding register is full,
2. a strobe captured at the previous edge,
3. a split-only update (section 6.6) while telemetry is stale.

A captured strobe that is not launched (the sequence busy, or the holding
register launched instead) goes into the one-deep holding register. A strobe
that finds the holding register full overwrites it, increments the saturating
16-bit OVERRUNS count and latches the OVERRUN cause. A strobe that goes into
the holding register at the edge that launches the held strobe overwrites
nothing and is not an overrun. A strobe captured at edge t with the sequence
idle is therefore launched at edge t + 1.

5.3 Telemetry stale
-------------------

Telemetry is stale in every cycle in which ``since`` is equal to or greater
than TLM_TIMEOUT (0 turns this off), so a write of a timeout below the present
count makes it stale from the cycle in which the write takes effect. It stops
being stale at the edge that captures the next strobe. The TLM_STALE cause
latches at the edge that ends the first stale cycle.
While stale, the cap demand is replaced by SAFE_DEMAND limited to DMAX
(section 6.6), and the PI integrators and averages hold because no strobe
update runs.

6 Power Cap
===========

6.1 Operands and the multiplier
-------------------------------

An update takes its operands at its launch edge: V, I and the interval of its
strobe, and a copy of every cap register (limits, gains, exponents, current
limiter, class map, ceilings, SAFE_DEMAND and the limiter enables). A register
write during the sequence is used from the next update. All products of the
sequence come from one two-stage signed multiplier ``mrm_dpc_mult`` (22 x 18
bits, a 40-bit product two edges after its operands).

6.2 Power, energy and averages
------------------------------

A strobe update computes, in order:

* ``P = (V * I) >> 11``,
* ``ENERGY = (ENERGY + P * interval) mod 2^64``,
* ``A_S = A_S + ((P << 20) - A_S) >>> k_S`` and
  ``A_L = A_L + ((P << 20) - A_L) >>> k_L``, with k from AVG_K (0 to 20),
* the read values ``a_S = A_S >> 20`` and ``a_L = A_L >> 20``.

The averages start at 0. A write of k changes only the time constant and
never rescales an average.

6.3 Limiter error
-----------------

For PL1 (on ``a_L``) and PL2 (on ``a_S``) the error is
``e = clamp(a - LIMIT, -2^17, 2^17 - 1)``, positive when the power is over
the limit.

6.4 PI limiters
---------------

Each limiter keeps an integrator ``Q`` (u29, demand with 16 fraction bits).
With DMAX the value adopted by this update (section 6.6):

1. ``Q0 = min(Q, DMAX << 16)``.
2. ``prop = (kp * e) >>> 12``.
3. ``pre = (Q0 >> 16) + prop``.
4. The integrator holds (``Q1 = Q0``) when ``pre >= DMAX`` and ``e > 0``, or
   when ``pre <= 0`` and ``e < 0``. Otherwise
   ``Q1 = clamp(Q0 + ki * e, 0, DMAX << 16)``.
5. ``demand = clamp((Q1 >> 16) + prop, 0, DMAX)``.

A disabled limiter (CTRL.PL1_EN or CTRL.PL2_EN low at launch) gives demand 0
and sets its integrator to 0.

6.5 Current limiter
-------------------

With I the strobe's current and ``C0 = min(C, DMAX)``, the current-limiter
demand ``C`` becomes ``min(C0 + ICC_STEP, DMAX)`` when ``I > ICC_LIMIT``,
``max(C0 - ICC_STEP, 0)`` when ``I < ICC_LIMIT - ICC_HYST`` (compared as
signed values, so never when the hysteresis exceeds the limit), and ``C0``
otherwise. Taking C0 first keeps the demand within DMAX after a class-map or
ceiling write has lowered it. A disabled limiter gives 0 and resets C to 0.

6.6 Cap demand and class split
------------------------------

Every update (strobe or split-only) first takes the class map and the four
ceilings from its operand copy and computes, for each class c, its cluster
count ``n[c]`` (clusters 0 to NC - 1 whose CLASS_MAP field is c), its span
``S[c] = n[c] * CEIL[c]``, the prefix ``B[c] = S[0] + ... + S[c-1]`` and
``DMAX = S[0] + S[1] + S[2] + S[3]``. These values are adopted at this update
and read back through DMAX.

The cap demand of a strobe update is ``D = max`` of the enabled demands of
PL1, PL2 and the current limiter. While telemetry is stale at launch, and in a
split-only update, ``D = min(SAFE_DEMAND, DMAX)`` and the limiter states and
demands are left as they are. A strobe launched from the holding register
while telemetry is stale is still a strobe update for sections 6.2 and 6.7,
and only its limiters are left as they are.

Class c receives ``share[c] = clamp(D - B[c], 0, S[c])``. With ``n = n[c]``
greater than 0, the quotient ``q = floor(share / n)`` is found as
``q0 = (share * R[n]) >> 16`` with ``R[n] = floor(65536 / n)``, and
``q = q0 + 1`` when ``(q0 + 1) * n <= share``, else ``q = q0``. The remainder
is ``r = share - q * n``. The clusters of class c, taken in increasing cluster
index, receive ``q + 1`` for the first r of them and q for the rest. An empty
class receives nothing. The cap level of every cluster and the results below
change together at the commit edge. DMAX, CAP_DEMAND and every cap level are 0
after reset until the first update commits.

6.7 Results and causes
----------------------

At the commit edge of a strobe update, POWER, AVG_SHORT, AVG_LONG, ENERGY,
the demands, CAP_DEMAND, DMAX and the cap levels change, and UPDATES
increments by one (modulo 2^16). A split-only update changes only CAP_DEMAND,
DMAX and the cap levels. At the commit of a strobe update that runs the
limiters (telemetry not stale at launch), a limiter whose new demand is above
0 latches its cause (PL1, PL2 or ICC).

6.8 Recommended settings
------------------------

The recommended coefficients for the power-cap targets, and the range of kp
and ki over which each limiter is stable, are given in section 9.

7 Throttle
==========

7.1 Enable and drain
--------------------

The throttle has three states. OFF after reset: every target is 0 and, because
every applied level is 0, every issue enable is high (fail-open). ON while
CTRL.EN is high. DRAIN when CTRL.EN falls in ON: every target except the droop
level is forced to 0, the applied levels fall through the hold and release of
section 7.3, and the droop path stays armed. In OFF the droop path has no
effect. STATUS.STATE gives the state.

The state is a register, and the targets of a cycle follow the state held in
that cycle. At every edge the state changes as below.

=========  =========================================================  ========
State      Condition in the cycle that the edge ends                  Next
=========  =========================================================  ========
OFF        CTRL.EN high                                               ON
ON         CTRL.EN low                                                DRAIN
DRAIN      CTRL.EN high                                               ON
DRAIN      CTRL.EN low, every applied level 0 and every droop level   OFF
           (section 4.3) 0
=========  =========================================================  ========

A droop level in a cycle in which every applied level is 0 therefore keeps the
block in DRAIN, and OFF always starts with every applied level at 0.

7.2 Target
----------

In ON, the target level of cluster c is the largest of its droop level
(section 4.3), its cap level (section 6.6), ALERT_LEVEL while the synchronized
alert is high and CTRL.ALERT_EN is set, and CLUSTER[c].FLOOR. In DRAIN it is
the droop level, and in OFF it is 0. The alert input passes a two-stage
synchronizer. At each rise, the ALERT cause latches at the edge that ends the
first cycle in which the synchronized alert is high, whatever CTRL.ALERT_EN.

7.3 Attack, hold and release
----------------------------

Each cluster has an applied level ``L``, a hold counter ``h`` and an interval
counter ``g``, all 0 after reset. With T the target in the cycle, at every
edge:

* when ``T >= L``: ``L = T``, ``h = HOLD``, ``g = RELEASE.INTERVAL - 1``,
* else when ``h > 0``: ``h = h - 1``, ``g = RELEASE.INTERVAL - 1``,
* else when ``g > 0``: ``g = g - 1``,
* else ``L = max(L - RELEASE.STEP, T)`` and ``g = RELEASE.INTERVAL - 1``.

After the last cycle t0 in which the target was at or above L, the first fall
is at edge t0 + HOLD + RELEASE.INTERVAL and the following ones every
RELEASE.INTERVAL edges, never below the target. ``o_level`` is L.

7.4 Issue enables
-----------------

One free-running 8-bit counter n, 0 after reset, increments at every edge.
At every edge the issue enable of cluster c is loaded with

``((bitrev8(n) + c * 256 / NC) mod 256) >= L_next``

where n is the counter value before the edge and L_next is the applied level
loaded at the same edge. Level 0 always enables and level 256 never does. For
a constant level L, every 256 consecutive cycles hold exactly 256 - L enabled
cycles of each cluster, and in a cycle in which every cluster has the same
level the number of enabled clusters is within one of NC * (256 - L) / 256.

7.5 Blocked-cycle counters
--------------------------

Each cluster counts the cycles in which its ``o_issue_en`` is low in a 64-bit
modular counter. The count is two cycles behind the port, so a cycle t in
which ``o_issue_en`` is low is first counted in the value held in cycle t + 2.
Both words change at the same edge, also at a carry out of the low word. The
low word reads at BLOCKED_LO[c], and that read copies the high word into a
snapshot that BLOCKED_HI[c] returns, so a low read followed by a high read
gives one consistent 64-bit value. ENERGY_LO and ENERGY_HI work the same way.

8 Registers, Causes and Interrupt
=================================

Every cause of the table below is latched until software writes one to its bit
of CAUSE. A cause set in the same cycle as its clear stays set. IRQ_EN has one
enable per cause, and ``o_irq`` is registered, the OR of the enabled causes.

================  =====  ======================================================
Cause             Bit    Latched when
================  =====  ======================================================
SNS_STALE[s]      0-7    Sensor s becomes stale (section 4.2)
SEV3              8      A valid sample of an enabled sensor at severity 3
                         while the droop path is enabled (section 4.5)
TLM_STALE         9      Telemetry becomes stale (section 5.3)
OVERRUN           10     A strobe overwrites the holding register (section 5.2)
PL1               11     A strobe update commits a PL1 demand above 0
PL2               12     A strobe update commits a PL2 demand above 0
ICC               13     A strobe update commits a current-limiter demand
                         above 0
ALERT             14     The synchronized alert rises
================  =====  ======================================================

A write whose value is out of a field's range is refused with SLVERR and
changes no field of that register. The ranges are given in the DPC Interface
Specification, section 3. A THRESH write is refused unless TH1 >= TH2 >= TH3.
The registers of a sensor at or above NS or a cluster at or above NC are not
in the map and answer DECERR.

9 Recommended Settings
======================

9.1 Plant
---------

The power-cap settings were worked out on the plant model of the verification
environment, which stands for a die of 16 clusters and 8 droop sensors on one
rail. The plant is stepped once per clock cycle. A cluster draws an idle
current plus an active current times its workload (0 to 1) in every cycle in
which its issue enable is high, both scaled with the die voltage. The
regulator is a source with a first-order response and a load line, and it
feeds the die capacitance through the package inductance and resistance.
Each sensor sees the die voltage less the grid drop of the mean current of
its clusters (clusters c with ``c * NS / NC = s``). The parameters are listed
below.

==========================  =================  ================================
Parameter                   Value              Note
==========================  =================  ================================
Cluster current             1 A + 10 A x work  At 0.75 V, scaled with voltage
Regulator set point         0.800 V            At no load
Regulator load line         0.10 mOhm
Regulator time constant     2 us
Package inductance          0.633 pH           Resonance with the die at
                                               100 MHz
Package resistance          0.15 mOhm          Q of about 2.6
Die capacitance             4.0 uF
Sensor grid drop            0.4 mOhm           Per ampere of mean cluster
                                               current
Sensor offset               1 code             Standard deviation, fixed per
                                               sensor and seed
Sensor noise                0.5 code           Standard deviation per sample
Sensor code                 (V - 0.5 V) / 2    Rounded down, clamped to 0..255
                            mV
Telemetry period            360 cycles         1 us
Telemetry noise             0.5 mV, 0.25 A     Standard deviation, then
                                               rounded to the formats of
                                               section 3
==========================  =================  ================================

The telemetry reports the regulator output voltage and the package current.
At full work on every cluster the rail carries 177 A and 139 W, and the die
sits at 0.756 V. A step of every cluster from no work to full work takes the
die from 0.796 V down to 0.723 V in the first droop, 33 mV below its loaded
level.

9.2 Loop analysis
-----------------

A limiter is analysed per strobe update n, with the average exponent k,
``alpha = 2^-k`` and ``beta = 1 - alpha``:

* ``a[n] = a[n-1] + alpha * (P[n] - a[n-1])``,
* ``P[n] = P0 - G * D[n-1]``, because a demand commits 33 edges after its
  strobe is captured, well before the next strobe,
* ``D[n] = Kp * e[n] + Q[n]`` and ``Q[n] = Q[n-1] + Ki * e[n]``, with
  ``Kp = kp / 4096`` and ``Ki = ki / 65536`` in cluster-levels per power LSB.

G is the plant gain from demand to power in power LSB per cluster-level. It
was measured on the plant with one class of 16 clusters: 7.31 at full work,
6.83 at the PL1 operating point and 6.28 at the PL2 burst below. The
characteristic polynomial of the loop is

``z^2 + (G * alpha * (Kp + Ki) - 1 - beta) * z + (beta - G * alpha * Kp)``

and the Jury conditions make the limiter stable for every ki above 0 with

``32 * kp + ki < 2^17 * (2 - alpha) / (G * alpha)``.

The bound falls as G rises, so it is given below for the largest gain of the
plant (7.31). A ki of 0 leaves a proportional limiter with a steady error.

=====  ====================  =================================================
k      Bound on 32 kp + ki   Note
=====  ====================  =================================================
2      125,548
3      269,031
4      555,998               kp at most 17,118 with ki 8192
5      1,129,931
6..20  above 2,162,655       Every kp and ki of the register range is stable
=====  ====================  =================================================

Because the integrator and the demand are clamped (section 6.4), a gain pair
beyond the bound does not diverge. The demand then swings between 0 and DMAX
at the strobe rate.

9.3 Recommended settings
------------------------

The recommended settings are listed below. The PL2 pair puts both closed-loop
poles on the real axis at 0.87 and 0.63, inside the short-average pole of
0.9375, so the short average settles at the rate of its own filter once it has
crossed the limit. The PL1 pair puts the poles at 0.998 and 0.988, a slowest
time constant of about 470 updates against the 1,024 of the long average.
Both pairs are at a quarter or less of the bound of section 9.2.

===========  ========  ===========================================
Register     Value     Note
===========  ========  ===========================================
AVG_K        0x0A04    K_SHORT 4 (16 us), K_LONG 10 (1.02 ms)
PL1_KP       8192
PL1_KI       256
PL2_KP       4096
PL2_KI       8192
===========  ========  ===========================================

9.4 Measured results
--------------------

The targets were checked on the plant with the model of sections 4 to 8 in
closed loop (test ``dpc_model_loop``, seeds 1 to 3). For PL1 the workload of
every cluster offers 130 W against a PL1 of 100 W from reset. For PL2 the
workload offers 60 W until the short average has settled and then 120 W
against a PL2 of 80 W. The results are listed below.

=======================================  ===========  ======================
Check                                    Target       Measured
=======================================  ===========  ======================
PL1, AVG_LONG from 5 long time           within 1 %   0.012 % to 0.016 %
constants on, off PL1
PL1, highest AVG_LONG                                 101.6 W
PL2, AVG_SHORT from 3 short time         at most 2 %  0.58 % to 0.81 %
constants after the burst, over PL2
PL2, highest AVG_SHORT                                84.3 W
=======================================  ===========  ======================

The stability bound was checked on the same PL2 case at K_SHORT 4 by the
swing of the cap demand over the last quarter of a run of 640 updates, as
listed below.

=======  =======  ===============  ============
kp       ki       32 kp + ki       Demand swing
=======  =======  ===============  ============
4096     8192     139,264          243
16384    16384    540,672          1,667
20000    16384    656,384          3,164
24000    4096     772,096          4,096
=======  =======  ===============  ============

At the burst operating point (G of 6.28) the bound is 646,805, so the last
two pairs are beyond it and their demand swings across most of DMAX.
