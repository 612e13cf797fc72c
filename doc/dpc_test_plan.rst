..
   ==========================================================================
   dpc_test_plan.rst : DPC features, invariants, tests and figures
   ==========================================================================

=============
DPC Test Plan
=============

1 Verification Environment
==========================

The DPC is verified at the top level by the testbench ``tb_dpc``, which runs
``mrm_dpc_top`` with NS = 8 and NC = 16 and, in a second build, with NS = 4
and NC = 8 (section 10.2). Every rule is taken from the DPC
Block Specification and the DPC Interface Specification, and no expected
value is read from the design.

The testbench is built from the parts below.

==========================  ===================================================
Part                        Function
==========================  ===================================================
``mrm_axil_master``         AXI4-Lite master of both benches. Valid delays
                            and ready back-pressure are drawn from the bus
                            stream of the seed, and a reset ends a transfer in
                            flight
``mrm_dpc_drivers``         Sensor, telemetry and alert drivers. Each source
                            follows the C plant or holds the values of a test,
                            and the plant steps every cycle with the real issue
                            enables
``mrm_dpc_model_checker``   Steps the C reference model in lockstep, two edges
                            behind the ports, and compares ``o_level``,
                            ``o_issue_en`` and ``o_irq`` in every cycle and
                            every read and write response
``mrm_dpc_port_checker``    Concurrent assertions and cover points on the ports
                            of the top
``mrm_dpc_cover``           Cover points on the ports, the bus responses and
                            the state of the C model
``mrm_dpc_test_lib``        Register access, set-ups and measurements
``mrm_dpc_tests_*``         The tests, by group
==========================  ===================================================

The model runs two edges behind because a write whose response rises at edge
t takes effect at edge t - 1 (DPC Block Specification, section 2.2), and that
rise is first sampled at edge t + 1. The checker applies each write and read
to the model at the edge at which it took effect in the design, so a read of
any register in any test is compared with the model. The result registers of
every committed update are read over the bus while a test enables the result
reader.

Each test is one ``dpc_*`` line of the test list with top ``tb_dpc``, its own
seed and ``+TEST=name``. The seed reaches the stimulus, the bus timing and
the plant noise through separate streams, and a run without ``+SEED`` fails.
A test passes when it reports no failed check and at least one passed check.
Each test prints its measured figures on lines of the form
``FIGURE test name value``.

The testbench also runs in Verilator 5.052, which measures line and branch
coverage. It must be built there without inlining its functions and tasks
(``-fno-inline-funcs``, with ``-Wno-IMPURE``), as the regulator bench is.
With inlining, one generated C++ file of the bench had not compiled after 9
minutes, and without it the whole bench builds in about 3 minutes.

2 Features
==========

The features of the DPC Block Specification and the DPC Interface
Specification are covered by the tests below. Every test also runs the model
comparison and the port assertions of section 3.

==================================  ============  ==========================================
Feature                             Section       Tests
==================================  ============  ==========================================
Reset values, ID, read-back         IS 3          ``dpc_regs``, ``dpc_reset_alone``
Field ranges and SLVERR             IS 2, 3       ``dpc_regs``, ``dpc_random_*``
Threshold order, merged strobes     IS 2          ``dpc_regs``
Read-only registers, PEAK_CURR      IS 2, 4       ``dpc_regs``, ``dpc_tlm_hold``
Unmapped addresses, DECERR          IS 2          ``dpc_regs``, ``dpc_random_*``
Causes, W1C, interrupt              BS 8, IS 3.2  ``dpc_causes``
Sensor statistics, read-clear       BS 4.5, IS 4  ``dpc_sns_stat``
64-bit snapshots                    BS 7.5, IS 4  ``dpc_snapshot``, ``dpc_dp5``
Reset alone, fail-open              IS 6          ``dpc_reset_alone``
Reset in mid-traffic                IS 6          ``dpc_reset_traffic``
Access in the first cycle           IS 6          ``dpc_first_access``
Droop latency                       BS 4.4        ``dpc_droop_latency``
Thresholds, offsets, masks          BS 4.1, 4.3   ``dpc_severity``
Sensor and droop-path enables       BS 4.2, 4.5   ``dpc_droop_off``, ``dpc_random_*``
Severity map                        BS 4.3        ``dpc_severity``, ``dpc_droop_latency``
Stale sensors                       BS 4.2        ``dpc_stale``, ``dpc_causes``
Telemetry capture and interval      BS 5.1        ``dpc_tlm_hold``, ``dpc_dp5``
Holding register and overrun        BS 5.2        ``dpc_tlm_hold``
Telemetry stale, safe demand        BS 5.3, 6.6   ``dpc_tlm_stale``
Power, energy, averages             BS 6.2        ``dpc_limiter``, ``dpc_dp5``, ``dpc_pl1``,
                                                  ``dpc_pl2``, ``dpc_dp3``
PI limiters                         BS 6.3, 6.4   ``dpc_limiter``, ``dpc_pl1``, ``dpc_pl2``,
                                                  ``dpc_dp3``
Current limiter                     BS 6.5        ``dpc_icc``
Class split                         BS 6.6        ``dpc_split``, ``dpc_dp4``, ``dpc_tlm_stale``,
                                                  ``dpc_icc``
Enable, drain and OFF               BS 7.1        ``dpc_drain``, ``dpc_floor``
Alert                               BS 7.2        ``dpc_alert``
Software floor                      BS 7.2        ``dpc_floor``
Attack, hold and release            BS 7.3        ``dpc_release``
Issue-enable pattern                BS 7.4        ``dpc_dp1``
Blocked-cycle counters              BS 7.5        ``dpc_snapshot``, ``dpc_dp5``
Mode changes while running          all           ``dpc_random_1`` to ``dpc_random_8``
==================================  ============  ==========================================

BS is the DPC Block Specification and IS the DPC Interface Specification.
``dpc_limiter`` keeps its own averages, integrators and demands by the rules
of the Block Specification, section 6, with random exponents, limits and
gains, and compares them with the registers after every update. The random
tests change modes, class maps, thresholds, exponents, enables,
strobe spacing and alert while traffic runs. Odd seeds drive the sensors
and telemetry from the plant with random workloads, and even seeds drive
them directly. ``dpc_split`` runs split-only updates of the safe demand over
maps with a class of one cluster, an empty class and random ceilings, and
compares every level, CAP_DEMAND and DMAX with the split rule of the Block
Specification, section 6.6, computed with plain division.

3 Invariants
============

The invariants below are checked in every cycle of every test.

==============================================  ==========================================
Invariant                                       Check
==============================================  ==========================================
Levels and enables equal the C model            ``mrm_dpc_model_checker``
Read data and responses equal the C model       ``mrm_dpc_model_checker``
Level at most 256                               ``a_level_range``
Level 256 never enables, level 0 always does    ``a_level_256_blocks``, ``a_level_0_enables``
Every enable equals the bit-reversed pattern     ``a_pattern``
of a counter at 0 before edge r + 2, with the
level loaded at the same edge
A fall of at most RELEASE.STEP                  ``a_release_step``
First fall no sooner than HOLD plus one         ``a_release_rate``
interval after a rise, then one interval apart
Exactly 256 - L enabled cycles in any 256       ``a_window_count``
cycles at a constant level L
Enabled clusters within one of                  ``a_equal_level_spread``
NC x (256 - L) / 256 at a common level
Fail-open from the first edge in reset          ``a_reset_fail_open``
No ready or response until the internal         ``a_reset_no_ready``
reset is released
Response held until accepted                    ``a_bvalid_held``, ``a_rvalid_held``
No response without a request, no EXOKAY        ``a_bresp_legal``, ``a_rresp_legal``, the
                                                request count of the port checker
Master valid held until ready                   ``a_awvalid_held``, ``a_wvalid_held``,
                                                ``a_arvalid_held``
==============================================  ==========================================

4 Design-Review Findings
========================

The DPC findings of the Design Review are covered by the tests below.

=====  =================================================  ====================
No.    What the test does                                 Test
=====  =================================================  ====================
PC1    Levels made different by classes, masks and        ``dpc_dp1``
       floors, then one common level. The enabled
       clusters are within one of the mean in every
       cycle, and every cluster has exactly 256 - L
       enabled cycles in the 256 cycles measured
PC2    Disable while every cluster is at 256 from a       ``dpc_drain``
       droop and while capped by the safe demand. The
       levels fall at the release rate, a droop during
       the drain still throttles, and the state reaches
       OFF only at level 0
PC3    Writes of both exponents up and down while         ``dpc_dp3``
       capped, inside the stable range of the
       recommended gains. The average moves by less than
       3% across the write, and the demand changes by no
       more than twice its largest change between
       updates at the old or the new exponent, plus 8
PC4    Class-map and ceiling writes while capped. After   ``dpc_dp4``
       each, the total of the levels equals the demand,
       and the demand changes by no more than twice its
       largest change between updates before, plus 8.
       The PL1 and PL2 targets are met with one
       coefficient set for 1, 4 and 16 clusters in class
       0 and with an empty class
PC5    Energy read as a snapshot across more than 50      ``dpc_dp5``
       low-word carries, each value equal to the sum at
       some commit as the testbench keeps it, and the
       blocked count of a cluster at level 256
=====  =================================================  ====================

The blocked-cycle counter cannot carry its low word in simulation (2^32
cycles), so PC5 checks the snapshot rule at a carry on the energy count,
which shares it.

5 Figures
=========

The figures below are measured and printed by the tests. The power-cap
tests run the recommended settings of the DPC Block Specification, section 9,
on the plant at full work. The offered power is the mean of 16 updates with
the limiters off, and PL1 is set to it divided by 1.3 and PL2 to it divided
by 1.5. The PL1 figure is the mean of AVG_LONG over 64 updates that start 5
long time constants after the limiter is enabled. The PL2 burst starts from
a workload of 0.2 with the limiter settled, and its figure is the highest
AVG_SHORT of the 200 updates that start 3 short time constants after the
burst.

===============================================  ==================  =====================
Figure                                           Target              Test
===============================================  ==================  =====================
Sample at or below a threshold to ``o_level``    3 edges at most     ``dpc_droop_latency``
and to the first blocked cycle at level 256
First blocked cycle at a lower level L           768 / L cycles      ``dpc_droop_latency``, ``dpc_unit_throttle``
Long average, offered load 30% over PL1, after   within 1% of PL1    ``dpc_pl1``, ``dpc_dp4``
5 long time constants
Short average, burst 50% over PL2, after 3       at most 2% over     ``dpc_pl2``, ``dpc_dp4``
short time constants                             PL2
First-droop minimum of an all-cluster burst      measured only       ``dpc_first_droop``
from idle, with and without the droop path
===============================================  ==================  =====================

6 Cover Points
==============

Cover points are counted when the list runs in Verilator with user coverage.
``make coverage`` fails when any point of this section is not hit, and when
the testbench holds a point that this section does not list. The tests named
for each point hit it in the last run. The port checker carries the points
below, which read the ports alone.

==========================  ==================================================  ======================
Cover point                 Event                                               Tests
==========================  ==================================================  ======================
``c_all_stopped``           Every cluster at level 256                          ``dpc_drain``,
                                                                                ``dpc_alert``
``c_common_partial_level``  Every cluster at one level between 1 and 255        ``dpc_dp1``
``c_release_fall``          A fall of the level of cluster 0                    ``dpc_release``,
                                                                                ``dpc_drain``
``c_full_window``           256 cycles of cluster 0 at one level above 0        ``dpc_dp1``,
                                                                                ``dpc_floor``
``c_irq``                   Interrupt asserted                                  ``dpc_causes``,
                                                                                ``dpc_tlm_stale``
``c_slverr``                A write refused with SLVERR                         ``dpc_regs``
``c_decerr``                A read answered with DECERR                         ``dpc_regs``
``c_reset_in_transfer``     Reset asserted while a request is valid             ``dpc_reset_traffic``
``c_first_cycle_access``    A read taken in the first cycle after the release   ``dpc_first_access``
==========================  ==================================================  ======================

The cover module ``mrm_dpc_cover`` carries the other points. It reads the
ports, the bus responses and the state of the C model, and reads no signal
inside the block. It finds its events at the falling clock edge, after the
model checker has stepped the model, so that the model state it reads is
that of the edge just stepped, two edges behind the ports. A point on the
model counts only once the model's internal reset has been released for two
edges. The droop-path points are listed below.

==============================  ================================================  ======================
Cover point                     Event                                             Tests
==============================  ================================================  ======================
``c_cluster_sev1``              A cluster at severity 1 in ON                     ``dpc_droop_latency``,
                                                                                  ``dpc_severity``
``c_cluster_sev2``              A cluster at severity 2 in ON                     ``dpc_droop_latency``,
                                                                                  ``dpc_severity``
``c_cluster_sev3``              A cluster at severity 3 in ON                     ``dpc_droop_latency``,
                                                                                  ``dpc_severity``
``c_sensor_stale``              A sensor becomes stale                            ``dpc_stale``,
                                                                                  ``dpc_causes``
``c_sensor_stale_recovered``    A stale sensor stops being stale while enabled,   ``dpc_stale``,
                                with its timeout unchanged                        ``dpc_causes``
``c_stale_severity``            A stale sensor with no valid sample at a present  ``dpc_stale``
                                severity above 0 in ON
``c_sensor_ignored``            A valid sample at a severity above 0 of a         ``dpc_droop_off``,
                                disabled sensor or with the droop path off, in    ``dpc_random_1``
                                ON
==============================  ================================================  ======================

The points of the bus, the registers and the causes are listed below. A
write is refused for a read-only register, a field range or the threshold
order, as the DPC Interface Specification, section 2, gives them.

==============================  ================================================  ======================
Cover point                     Event                                             Tests
==============================  ================================================  ======================
``c_slverr_read_only``          SLVERR for a write to a read-only register        ``dpc_regs``
``c_slverr_range``              SLVERR for a field out of its range               ``dpc_regs``
``c_slverr_order``              SLVERR for a THRESH write out of order            ``dpc_regs``
``c_decerr_write``              A write answered with DECERR                      ``dpc_regs``
``c_peak_curr_clear``           PEAK_CURR cleared from a value above 0            ``dpc_tlm_hold``
``c_sns_stat_read``             A SNS_STAT read with a MIN and an EVENTS count    ``dpc_sns_stat``
                                above 0
``c_energy_carry_read``         An ENERGY_HI read whose snapshot is below the     ``dpc_dp5``
                                present high word, so the low word carried
                                between the ENERGY_LO read and it
``c_blocked_read``              A BLOCKED_LO read of a count above 0              ``dpc_snapshot``,
                                                                                  ``dpc_dp5``
``c_reset_throttled``           Reset asserted while a cluster is throttled       ``dpc_reset_alone``,
                                                                                  ``dpc_reset_traffic``
``c_cause_sns_stale_set``       A SNS_STALE cause latched                         ``dpc_causes``
``c_cause_sns_stale_clear``     A SNS_STALE cause cleared by a CAUSE write        ``dpc_causes``
``c_cause_sev3_set``            The SEV3 cause latched                            ``dpc_causes``
``c_cause_sev3_clear``          The SEV3 cause cleared                            ``dpc_causes``
``c_cause_tlm_stale_set``       The TLM_STALE cause latched                       ``dpc_cause_cap``,
                                                                                  ``dpc_tlm_stale``
``c_cause_tlm_stale_clear``     The TLM_STALE cause cleared                       ``dpc_cause_cap``
``c_cause_overrun_set``         The OVERRUN cause latched                         ``dpc_cause_cap``,
                                                                                  ``dpc_tlm_hold``
``c_cause_overrun_clear``       The OVERRUN cause cleared                         ``dpc_cause_cap``
``c_cause_pl1_set``             The PL1 cause latched                             ``dpc_limiter``,
                                                                                  ``dpc_pl1``
``c_cause_pl1_clear``           The PL1 cause cleared                             ``dpc_cause_cap``
``c_cause_pl2_set``             The PL2 cause latched                             ``dpc_limiter``,
                                                                                  ``dpc_pl2``
``c_cause_pl2_clear``           The PL2 cause cleared                             ``dpc_cause_cap``
``c_cause_icc_set``             The ICC cause latched                             ``dpc_icc``,
                                                                                  ``dpc_cause_cap``
``c_cause_icc_clear``           The ICC cause cleared                             ``dpc_cause_cap``
``c_cause_alert_set``           The ALERT cause latched                           ``dpc_alert``,
                                                                                  ``dpc_causes``
``c_cause_alert_clear``         The ALERT cause cleared                           ``dpc_alert``,
                                                                                  ``dpc_causes``
==============================  ================================================  ======================

The points of the telemetry and the power cap are listed below. The class
points take the class map and ceilings of the committed update and its
demand, and count a class only when its share is above 0.

==============================  ================================================  ======================
Cover point                     Event                                             Tests
==============================  ================================================  ======================
``c_held_strobe_launch``        An update launched from the holding register      ``dpc_tlm_hold``,
                                                                                  ``dpc_cause_cap``
``c_tlm_stale_recovered``       Telemetry stale ends at a captured strobe         ``dpc_tlm_stale``
``c_split_only_update``         A split-only update commits                       ``dpc_tlm_stale``,
                                                                                  ``dpc_split``
``c_safe_demand``               An update while stale commits the safe demand,    ``dpc_tlm_stale``,
                                above 0                                           ``dpc_split``
``c_pl1_largest``               A strobe update where the PL1 demand is the       ``dpc_limiter``,
                                largest                                           ``dpc_pl1``
``c_pl2_largest``               A strobe update where the PL2 demand is the       ``dpc_limiter``,
                                largest                                           ``dpc_pl2``
``c_icc_largest``               A strobe update where the current-limiter demand  ``dpc_icc``
                                is the largest
``c_integrator_held``           A PI demand at DMAX with its error above 0 and    ``dpc_limiter``,
                                its integrator unchanged (anti-windup)            ``dpc_cause_cap``
``c_class_of_one``              A class of one cluster with a share above 0       ``dpc_split``,
                                                                                  ``dpc_dp4``
``c_class_of_all``              A class of all NC clusters with a share above 0   ``dpc_pl1``,
                                                                                  ``dpc_dp4``
``c_empty_class``               An empty class below a class with a share above   ``dpc_split``,
                                0                                                 ``dpc_random_1``
``c_split_remainder``           Levels q and q + 1 in one class                   ``dpc_split``,
                                                                                  ``dpc_limiter``
``c_class_map_adopted``         An update commits a class map other than that of  ``dpc_split``,
                                the update before                                 ``dpc_dp4``
``c_ceiling_adopted``           An update commits a ceiling other than that of    ``dpc_split``,
                                the update before                                 ``dpc_dp4``
``c_write_during_update``       At a commit, CLASS_MAP or a CEIL differs from     ``dpc_dp1``,
                                the copy of the update, so a write during the     ``dpc_random_1``
                                sequence waits for the next update
==============================  ================================================  ======================

The throttle points are listed below.

==============================  ================================================  ======================
Cover point                     Event                                             Tests
==============================  ================================================  ======================
``c_alert_enabled``             Synchronized alert high with ALERT_EN set and     ``dpc_alert``
                                ALERT_LEVEL above 0, in ON
``c_alert_disabled``            Synchronized alert high with ALERT_EN clear, in   ``dpc_alert``
                                ON
``c_floor_wins``                A floor above 0 and above the droop, cap and      ``dpc_floor``,
                                alert levels of its cluster, in ON                ``dpc_release``
``c_attack_in_hold``            A level rises at the edge after a hold step       ``dpc_first_droop``,
                                                                                  ``dpc_limiter``
``c_release_to_target``         A fall of less than RELEASE.STEP that ends on a   ``dpc_release``,
                                target above 0                                    ``dpc_floor``
``c_droop_in_drain``            A droop level above 0 in DRAIN                    ``dpc_drain``
``c_drain_reenabled``           DRAIN ended by CTRL.EN, back to ON                ``dpc_drain``
``c_drain_to_off``              DRAIN ended at level 0, to OFF                    ``dpc_drain``,
                                                                                  ``dpc_floor``
==============================  ================================================  ======================

7 Mutant Testing
================

Mutants M31 to M60 of the mutant table are one-line faults in the DPC RTL
(units ``dpc_registers``, ``dpc_droop``, ``dpc_cap`` and ``dpc_throttle``).
Each is applied to a copy of the RTL and run against the test named in its
row. A mutant is caught when that test fails on a check, an assertion or its
own cycle bound. A build error or the time-out of the runner catches nothing.
A mutant that no port can observe is proved equal to the design by the
equivalence flow at NS = 8 and NC = 16, and the same config must find a
control change different, to show that the proof can fail.

The table below gives the result of the last run of the DPC share.

==========  =====  ==================================================
Result      Count  Mutants
==========  =====  ==================================================
Caught      22     M31 to M34, M38 to M42, M47 to M57, M59, M60
Equivalent  8      M35 to M37, M43 to M46, M58
Waived      0
==========  =====  ==================================================

The equivalent mutants cannot reach a port for the reasons below.

* A loop run one step past its array (M35, M36, M43, M44, M58) writes an
  element that does not exist, or a read-back word outside the map, which
  answers DECERR with zero data.
* The section decode with ``>`` in place of ``>=`` (M37) still decodes
  address 0x300 as no section, because 0x300 shifted right by 8 is 3.
* The two clamps with ``>=`` in place of ``>`` (M45, M46) choose between two
  equal values at equality.

M41 and M42 are caught by ``dpc_severity``, which places codes within two of
each corrected threshold with offsets drawn from -40 to 40. M57 holds the block in DRAIN,
and ``dpc_unit_throttle`` catches it by a 900-cycle bound on its wait for
OFF.

8 Coverage Results
==================

``make coverage`` runs the whole test list in Verilator and reports the
DPC's RTL and the shared wrappers beside the regulator's. The DPC is held to
the goals of the regulator: at least 90% of lines and of branches after the
exclusions of ``dv/coverage/exclusions_dpc.txt``, and every cover point of
section 6 hit. A miss of any of them fails the step. The figures below were
measured by the DPC part of the ``make coverage`` report, over the 44
``dpc_*`` lines of the list run in Verilator.

==============================  ==============  =======
Figure                          Hit             Share
==============================  ==============  =======
Lines                           926 of 926      100.0%
Branches                        371 of 373      99.5%
Cover points                    64 of 64        100.0%
==============================  ==============  =======


Five properties of the DPC are proved with SymbiYosys by ``make formal``,
each complete by k-induction at depth 2, so none is bounded. The wrappers,
their properties and the sizes are described in the Formal Proofs document,
sections 8 to 12. Each property is also written as concurrent SVA in the
wrapper and runs under random stimulus in the simulator as the test list
line named below, at the widths of the block. The proofs are listed below.

==========================================  ===================  ============================  ======================
Property                                    Proof                Size                          Simulation
==========================================  ===================  ============================  ======================
Exactly 2^W - L enables in every 2^W        ``dpc_pattern_*``    W = 4 to 6 with four          ``formal_dpc_pattern``
cycles at a constant level L, and level                          clusters, W = 4 with 16
2^W never enables (BS 7.4)
The level rises to its target at the next   ``dpc_release``      Block widths, two clusters    ``formal_dpc_release``
edge, never falls below it, and falls by
at most RELEASE.STEP per RELEASE.INTERVAL
after the hold (BS 7.3)
A BLOCKED_LO[c] read followed by a          ``dpc_blocked``      64-bit counts, two clusters   ``formal_dpc_blocked``
BLOCKED_HI[c] read gives the count at the
low read, across both carries (BS 7.5)
A refused write changes no state, and       ``dpc_regfile``      NS = 8, NC = 16               ``formal_dpc_regfile``
TH1 >= TH2 >= TH3 always holds (BS 8,
IS 2)
Every telemetry sample is used by exactly   ``dpc_tlm``          Block widths, two clusters    ``formal_dpc_tlm``
one update or counted as one overrun,
never both and never lost (BS 5.2)
==========================================  ===================  ============================  ======================

Each proof has a control, a one-line fault in a copy of the RTL that must
make it fail, run by ``make formal-controls`` (Formal Proofs, section 14).
The pattern is proved at reduced widths only (W = 7 with ``FORMAL_ALL=1``),
and the release timing is checked only while HOLD and RELEASE.INTERVAL keep
the values that they had at the last attack.

10 Load Ramps and the Second Size
=================================

10.1 Load ramps
---------------

The test ``load_ramp`` takes every cluster from no work to full work at once,
as ``dpc_first_droop`` does, but the plant moves each workload linearly over
the rise time given by ``+RISE_NS`` (the plant parameter ``workload_ramp``,
0 for a step). The burst runs twice from the same idle state, first with
CTRL.DROOP_EN clear and then with it set. Every sensor is enabled, each
cluster watches the sensor of its own region, HOLD is 200 and RELEASE is 8
levels per 16 cycles.

The first-droop minimum is the lowest die voltage from the start of the ramp
to 100 cycles after its end. The thresholds of the second run come from the
first. TH1 is 2 codes above the lowest sensor code seen in that window, and
TH2 and TH3 are 1 and 2 codes below TH1. For rise times of 10 ns and more the
plant does not ring below its loaded level, so these thresholds lie above the
loaded sensor codes and the droop path keeps throttling after the ramp.

The testbench counts plant steps from the start of the ramp. The first blocked
cycle is the first step that draws a low issue enable. The droop path is
taken to respond before the minimum when that step is no later than the step
of the minimum of the run without it, and the minimum with the droop path
must then be higher. Otherwise both runs draw the same load up to that
minimum, and the minimum with the droop path must not be higher than without
it. The lines and the results of the last run are listed below, with the
idle die at 0.7958 V and the loaded die at 0.7557 V in every line.

=======================  ======  ======================  ======================  =======  ======
Line                     Rise    Minimum without         Minimum with            Blocked  Result
=======================  ======  ======================  ======================  =======  ======
``dpc_load_ramp_10ns``   10 ns   0.7681 V at step 4      0.7671 V at step 18     step 6   pass
``dpc_load_ramp_50ns``   50 ns   0.7689 V at step 119    0.7630 V at step 50     step 19  fail
``dpc_load_ramp_200ns``  200 ns  0.7684 V at step 173    0.7635 V at step 74     step 70  fail
=======================  ======  ======================  ======================  =======  ======

At 10 ns the response comes two steps after the minimum. At 50 and 200 ns it
comes well before it, yet the minimum is 5.9 and 4.9 mV lower with the droop
path, so both lines are known issues. The blocked cycles of the pattern switch
each throttled cluster on and off from cycle to cycle, which changes the rail
current by about one cluster current (11 A) at a time. The package of the
plant resonates with the die at 100 MHz (3.6 cycles), and this switching
swings the die by up to 30 mV between cycles, so its lowest points fall under
the ramp's own minimum. The same ring lowers the lowest die voltage of the
whole 10 ns run from 0.7557 V to 0.7483 V. Whether a die with the local
decoupling of real clusters rings in the same way was not examined.

10.2 Second size
----------------

NS and NC are parameters of ``tb_dpc`` with the release values 8 and 16, and
the lines below build it with ``-GNS=4,-GNC=8`` in their source list. The
block, the drivers, the model checker and the port checker take the same
values, and the C model and the plant are reset with them.

The test ``size_map`` checks that the bench parts and the model run at the
built size and that the port checker judged the outputs. It checks that the
registers of a sensor at or above NS and of a cluster at or above NC answer
DECERR to reads and writes, that the bits above the size read zero in SNS_EN,
CLASS_MAP, IRQ_EN and the MASK fields, and that stale sensors latch causes
and STATUS bits below NS only (DPC Interface Specification, section 2). It
also runs at the release size as ``dpc_size_map``.

The lines at NS = 4 and NC = 8 and the results of the last run are listed
below. Every line compared the outputs with the C model in every cycle and
found no mismatch.

=============================  ====  ====================================================
Line                           Seed  Result
=============================  ====  ====================================================
``dpc_ns4_nc8_regs``           401   Reset values, ranges and map, 3,562 checks
``dpc_ns4_nc8_size_map``       402   Map above the size, 881 cycles judged by the port
                                     checker
``dpc_ns4_nc8_droop_latency``  403   3 edges to the level and to the first blocked cycle
                                     at 256, 60 trials
``dpc_ns4_nc8_dp1``            404   Enabled clusters at most 0.844 from the mean
``dpc_ns4_nc8_pl1``            405   AVG_LONG 0.004% under PL1 (55.43 W, offered 72.05 W)
``dpc_ns4_nc8_pl2``            406   AVG_SHORT at most 0.93% over PL2 (48.07 W)
``dpc_ns4_nc8_drain``          407   Drain from 256 and from the safe demand to OFF
``dpc_ns4_nc8_random_1``       408   Sensors and telemetry driven directly, 300,627
                                     cycles, 2,806 writes and 22,857 reads compared
``dpc_ns4_nc8_random_2``       409   Sensors and telemetry from the plant, 300,520
                                     cycles, 2,795 writes and 16,795 reads compared
=============================  ====  ====================================================
=======
The two branches not reached are the saturation branches of two throttle
counters that only its assertions read (``quiet_r`` and ``since_step_r``),
which 70,000 cycles at level 256 did not reach.

One line is excluded. Verilator gives the reciprocal table of the class
split (``class_recip`` in ``mrm_dpc_pkg``) a single coverage point, placed
on its first item, the reciprocal of 1. It folds the whole case into one
expression and adds that expression's count to another counter than the one
the point reads, as its generated C++ shows, so the point stays at 0 in
every run although the table is read at every reciprocal step. A class of
one cluster with a share above 0 is reached (``c_class_of_one``, hit by
``dpc_split`` and ``dpc_dp4``), and ``dpc_split`` checks its levels against
the split rule.

9 Formal Proofs
========