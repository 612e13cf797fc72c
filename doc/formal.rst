..
   ==========================================================================
   formal.rst : formal proofs of the units and their sizes
   ==========================================================================

==============================
Marmolada-VRM Formal Proofs
==============================

1 Proofs
========

Six units of the regulator, and the phase drive path through three of them,
are proved with SymbiYosys on the properties that simulation reaches least
reliably. Five groups of DPC units are proved in the same way (sections 8
to 12). Each
proof has a wrapper that instantiates the unit, constrains its inputs with
assumptions and holds every property twice. The proof reads a single clocked expression per property, and the simulator checks
the same property written as concurrent SVA in a random-stimulus testbench
built on the same wrapper. The unit assertions inside ``ifndef SYNTHESIS`` are
left out of the proofs and stay in the simulations.

Every proof is complete, so none of them is bounded. The proofs, their sizes
and the run times measured on 8 cores are listed below. The times were taken
while other jobs shared the machine. The default run starts all proofs in
parallel and took 2 minutes 21 seconds before the DPC proofs were added. The
DPC times were taken later in a run of the DPC proofs alone on two cores
(``taskset``) of the same machine under a heavy load of other jobs, and are
the process times of each proof. That run took 65 seconds. The whole default
run, pinned to two cores in the same way, took 8 minutes 29 seconds with
8 minutes 37 seconds of processor time. Half of that processor time, 4
minutes 19 seconds, is the least that two free cores would take, and no run
on two free cores was made. In that run the event log proofs took 493
seconds of their 600-second limit.

====================  ======================  ====================================  ================  ========
Proof                 Unit                    Size                                  Method            Time (s)
====================  ======================  ====================================  ================  ========
div_srt4_w6           ``mrm_div_srt4``        DVD_W = DVS_W = Q_W = 6               k-induction, 12   12
div_srt4_w8_q5        ``mrm_div_srt4``        DVD_W = 8, DVS_W = 4, Q_W = 5         k-induction, 11   12
div_srt4_w7_d3        ``mrm_div_srt4``        DVD_W = 7, DVS_W = 3, Q_W = 4         k-induction, 11   12
axil_slave            ``mrm_axil_slave``      Block size, free stub delay           PDR               4
dpwm_chan             ``mrm_dpwm_chan``       Block size, MIN_ON and MIN_OFF free   k-induction, 3    3
hint_queue_t16        ``mrm_hint_queue``      16 entries, 16-bit time base          k-induction, 2    101
hint_queue_t48        ``mrm_hint_queue``      16 entries, 48-bit time base          k-induction, 2    1027
hint_sched            ``mrm_hint_sched``      Block size                            k-induction, 4    25
hint_log_small        ``mrm_hint_sched``      4 entries, 4 events, 16-bit time      k-induction, 4    10
hint_log_block        ``mrm_hint_sched``      Block size                            k-induction, 4    137
phase_drive           ``mrm_phase_ctrl``,     Block size, eight phases              k-induction, 2    5
                      ``mrm_protect``,
                      ``mrm_dpwm_chan``
protect_cause         ``mrm_protect``         Block size, 40 phase and 5 rail       k-induction, 2    3
                                              causes
dpc_pattern_w4        ``mrm_dpc_pattern``     W = 4, four clusters                  k-induction, 2    12
dpc_pattern_w5        ``mrm_dpc_pattern``     W = 5, four clusters                  k-induction, 2    18
dpc_pattern_w6        ``mrm_dpc_pattern``     W = 6, four clusters                  k-induction, 2    57
dpc_pattern_w4_nc16   ``mrm_dpc_pattern``     W = 4, 16 clusters                    k-induction, 2    27
dpc_pattern_w7        ``mrm_dpc_pattern``     W = 7, four clusters                  k-induction, 2    258
dpc_release           ``mrm_dpc_throttle``    Block widths, two clusters            k-induction, 2    8
dpc_blocked           ``mrm_dpc_throttle``,   64-bit counts, two clusters, one      k-induction, 2    4
                      ``mrm_dpc_regfile``     sensor
dpc_regfile           ``mrm_dpc_regfile``     NS = 8, NC = 16                       k-induction, 2    3
dpc_tlm               ``mrm_dpc_tlm``,        Block widths, two clusters            k-induction, 2    1
                      ``mrm_dpc_cap``
====================  ======================  ====================================  ================  ========

The number after k-induction is the induction depth. The three divider proofs
share their time, and the two event log proofs run side by side. The 48-bit
table proof and the pattern proof at W = 7 are left out of the default run
for their length and run with ``FORMAL_ALL=1``. The time of the latter was
taken at a lowered priority beside the other jobs.

2 Divider
=========

The divider sizes cover a square divider, a dividend wider than the quotient
with a narrow divisor (the shape of the block divider), and a divisor of three
bits that is padded for the digit table. Operands, starts and resets are free
in every cycle. The reference divides exactly in a wider word. The properties
are listed below.

==================  ====================================================================
Property            Shows
==================  ====================================================================
a_done_latency      Done comes exactly ceil((Q_W + 2) / 2) + 4 cycles after every
                    accepted start, and at no other time
a_busy_window       Busy is high from the cycle after the start to the cycle before done,
                    so a start while busy is never accepted
a_result            The quotient, remainder, rounded quotient and both flags equal the
                    exact results of the Block Specification, section 6.1, including
                    the saturated results
==================  ====================================================================

3 Bus Slave
===========

The master side of the bus is free and keeps to no handshake rule, since the
slave must keep its own rules whatever the master does. A register file stub
answers each request once, after any number of cycles. The properties are
listed below.

==================  ====================================================================
Property            Shows
==================  ====================================================================
a_write_single      At most one write is open, and a B handshake only ends an open write
a_write_request     The register file gets one request per write, with the accepted
                    address, data and strobes
a_write_response    B is valid only for an answered write and carries its response
a_write_progress    The request leaves in the cycle after the handshake that completes
                    the write, and B is valid in the cycle after the answer
a_read_single       At most one read is open, and an R handshake only ends an open read
a_read_request      The register file gets one request per read, with its address
a_read_response     R is valid only for an answered read and carries its data
a_read_progress     The request leaves in the cycle after the address handshake, and R is
                    valid in the cycle after the answer
a_b_hold            A stalled B keeps its valid and response
a_r_hold            A stalled R keeps its valid, data and response
a_reset_idle        Every ready and every valid is low while reset is low
==================  ====================================================================

4 DPWM Phase
============

Every input of the phase is free, with MIN_ON and MIN_OFF held steady over
their whole 8-bit range, and the on-counts free over 10 bits. A pulse length
is counted in cycles of the phase output. The properties are listed below.

==================  ====================================================================
Property            Shows
==================  ====================================================================
a_min_on            No HIGH pulse is shorter than MIN_ON unless drive was withdrawn or
                    reset was applied in the cycle that ended it
a_min_off           No phase goes HIGH less than MIN_OFF cycles after it left HIGH
a_oc_period         A phase never goes HIGH while its overcurrent hold is high, and a
                    period that was truncated, or skipped at its start for overcurrent,
                    has no further HIGH before the next period start
a_helper            The run counters and overcurrent flag of the phase match the ones kept
                    by the wrapper, and an ended pulse is not resumed
==================  ====================================================================

The helper makes the properties inductive and is proved with them. A reset
counts as a fresh start, so the first pulse after it is not held back by a
pulse that the reset cut.

5 Hint Table
============

5.1 Table
---------

The table proof drives the operations in the order in which the scheduler
issues them, and watches two tags chosen freely for the run. The properties
are listed below.

==================  ====================================================================
Property            Shows
==================  ====================================================================
a_sorted            Live entries are packed at the head, and each is at or after the one
                    ahead of it by signed time difference
a_count             The live count equals the number of valid entries and changes by
                    exactly one at each insert and each removal
a_watch             A watched hint is in the table exactly once from its insert to its
                    removal, with its time, end and ranks unchanged, and leaves only
                    by its own cancel or flush event, or by retirement once it is fired
                    and its end has passed
a_order             Two watched hints are in time order, with equal times in arrival order
a_helper            Every time lies in the window, tags are unique, the compare and find
                    results and the time-left flags match the table when they are used,
                    and the table is empty after a reset
==================  ====================================================================

The proof assumes that every time stored in the table lies less than 2^47
ticks after a base chosen freely for the run. Pushes more than 2^46 ticks ahead
are refused, a push whose end has passed is not stored, and a hint leaves the
table at T + D (Block Specification, sections 10.1 and 10.2), so the live
hints span little more than 2^46 + 2^24 ticks. The 16-bit build takes its
package with TIME_W set to 16 and LEAD_W to 8, and changes nothing else.

5.2 Scheduler
-------------

The scheduler proof checks at block size that the scheduler issues the table
operations in the way that the table proof assumes. The register file holds
one push at a time with steady operands, and sends a cancel only while no push
or cancel is open. The properties are listed below.

==================  ====================================================================
Property            Shows
==================  ====================================================================
a_one_op            At most one table operation is issued per cycle
a_insert            An insert comes in the cycle after its compare, with the same time,
                    with a tag that is not live and with the table not full
a_drop              A drop comes in the cycle after its find
a_ready             Flush, fire, mark and retire are issued only when the table offers
                    them
a_helper            The push stages match the open push, and the compare and the find
                    come one cycle ahead of their insert and drop
==================  ====================================================================

5.3 Event Log
-------------

The event log proof joins the scheduler with its table and shows the reserve
rule of the Block Specification, section 10.3, from the outside. It watches
one tag chosen freely for the run and follows one logged event, also chosen
freely, from the log input to its pop. The register file is constrained as in
section 5.2, and every pushed time lies less than half the time base after a
base chosen freely for the run, as argued in section 5.1. The time base, the
leads, the rank states, the pops and the configuration are free, so hints
fire, act, are cancelled, flushed and retired in any order, and the log fills
up to its reserve.

A stored hint owes its outcome from the answer of its push (OK) until an
ACTED, ACTED_LATE, CANCELLED or RELEASED event of its tag is logged. A
RELEASED event is the outcome of a hint that still owes one, and an extra
event otherwise. The properties are listed below.

==================  ====================================================================
Property            Shows
==================  ====================================================================
a_once              ACTED, ACTED_LATE and CANCELLED come only for a hint that owes its
                    outcome, and such a hint logs no EXPIRED or CANCEL_MISS, so no
                    outcome is logged twice
a_kept              The outcome of a hint that owes it is written into the log and never
                    dropped
a_drop              Only RELEASED and CANCEL_MISS events are dropped
a_drop_count        HINT_DROPS counts every dropped event, saturates at 65535, and
                    restarts from the drop of its own cycle when it is cleared
a_owed              While a hint owes its outcome the table holds exactly one entry of its
                    tag without a logged outcome, and none otherwise, so no hint leaves
                    the table without its outcome
a_fifo              The log never holds more events than its depth, and the followed
                    event reaches the head unchanged once the events ahead of it are
                    popped
a_helper            The table is packed, sorted and within the window with unique tags and
                    a true count, the compare and find results and the push stages match
                    the open operation, the logged events plus the hints without a
                    logged outcome never exceed the log depth, and the followed event
                    sits in its slot
==================  ====================================================================

The small proof takes its package with HINT_DEPTH and EVLOG_DEPTH set to 4,
TIME_W to 16, WAKE_LAT_W to 7 and HINT_FAR_BIT to 14, and changes nothing
else. A log of four events fills within a few pushes, which is where a lost or
repeated outcome would show. The block proof uses the package as it is.

6 Phase Drive
=============

The phase drive proof joins the synchronizer of ready and fault, the phase
controller, protection and one DPWM channel per phase, connected as in the
top level. The master counter, slots and on-counts of the DPWM, the ranks, the
load estimate, the loop state, the sense samples, the cause clears and the
whole configuration are free in every cycle. A drive condition is taken from
the cycle before the output, because the output comes from a flop. The
switching set, the ON state and the period starts that protection reads come
from the phase controller and the channels. The input rules of both
protection proofs are listed below, and the simulations stop when their
stimulus breaks one.

* The loop state holds one of its five encodings.
* A sample is accepted (``i_accept``) only when none was accepted in the 23
  cycles before (Block Specification, section 5.1).
* The soft-start timeout comes only in the cycle after an accept in WAIT,
  SS_OPEN or SS_CLOSED (section 5.5).

The properties are listed below.

==================  ====================================================================
Property            Shows
==================  ====================================================================
a_tri_ready         A phase output is HIGH or LOW only when the synchronized ready of that
                    phase was high in the cycle before
a_tri_drive         A phase output is HIGH or LOW only when, in the cycle before, the
                    phase was enabled and ready with no phase cause latched, and the rail
                    ran or OV was latched
a_rise              A phase goes HIGH from LOW or TRI only when, in the cycle before, it
                    was enabled and ready with no phase cause latched and the rail ran
a_rail_run          The rail runs exactly while RAIL_EN is set, no rail cause is latched,
                    the Vin undervoltage flag is low and the usable set is not empty
==================  ====================================================================

While OV is latched the rail does not run, but the overvoltage hold keeps an
enabled and ready phase LOW, after MIN_ON if it is HIGH (Block Specification,
sections 9.7 and 11.3). a_tri_drive therefore accepts a latched OV in place
of a running rail, and a_rise shows that the hold never starts a pulse. The
simulation fails unless some phase is driven under the hold.

7 Protection Causes
===================

The protection proof drives every input of the unit freely under the input
rules of section 6, including the write-one-to-clear strobes of every cause,
the switching set and the ON state, and checks the 40 phase causes and the 5
rail causes at once. The wrapper derives the event of each cause as the
Block Specification, section 11.2, defines it. The events are listed below.

=================  ====================================================================
Cause              Event in the wrapper
=================  ====================================================================
OVERCURRENT        Its own count of truncated periods reaching OC_COUNT (section 11.1)
STAGE_FAULT        Synchronized fault line high on a populated phase
READY_LOST         Report input
WAKE_TIMEOUT       Report input
READY_STUCK        Report input
OV                 Its own run of samples above the OV threshold of the loop state,
                   restarted by a sample in OFF, reaching OV_COUNT
UV                 The run compare of the unit
VIN_UV             Its own Vin undervoltage flag from VINUV_TH and VINUV_HYST
NO_PHASE           No populated phase free of latched causes
SS_TIMEOUT         Timeout input
=================  ====================================================================

A rail event counts only while RAIL_EN is set. The properties, each over every
cause, are listed below.

==================  ====================================================================
Property            Shows
==================  ====================================================================
a_hold              A set cause stays set in every cycle without a clear of it
a_keep              A cause whose event comes in the cycle of its clear is set after it
a_latch             A cause is set in the cycle after each of its events
a_clear             A cause is set only by its event or by being set and not cleared, so a
                    clear without an event clears it
a_trunc_flag        The truncation flag equals the one kept by the wrapper from the run
                    flags and the ON state at each accept (Block Specification, section
                    5.3)
a_helper            The overcurrent counts, the truncation run flags, the OV run, the
                    pre-bias threshold, the Vin flag and the usable set match the ones
                    kept by the wrapper
==================  ====================================================================

8 DPC Issue Enables
===================

The pattern proof runs ``mrm_dpc_pattern`` with four clusters on a copy of
the DPC package in which the pattern width W is 4, 5 or 6 bits, the level
has W + 1 bits and LEVEL_MAX is 2^W. Nothing else in the package changes.
The levels are free in every cycle up to 2^W, and so is the reset after the
first cycle. The wrapper keeps the level loaded with each enable, the
enables of the 2^W - 1 cycles before, and the number of those cycles that
were loaded at the same level from an unbroken count. The properties are
listed below.

==================  ====================================================================
Property            Shows
==================  ====================================================================
a_window            At a constant level L, every 2^W consecutive cycles of a cluster
                    hold exactly 2^W - L enabled cycles
a_limit             Level 2^W never enables, and level 0 always does
a_pattern           Every enable equals the formula of the DPC Block Specification,
                    section 7.4, taken with the counter and bit reversal of the
                    wrapper
a_spread            In a cycle in which every cluster has the same level L, the number
                    of enabled clusters is within one of NC x (2^W - L) / 2^W
a_helper            The counter of the unit equals the one of the wrapper, and every
                    enable of the run follows the formula
==================  ====================================================================

Four clusters are proved at W = 4, 5 and 6, and at W = 7 with
``FORMAL_ALL=1``. The 16 clusters of the block are proved at W = 4, where
the cluster offset is one step of the pattern. The block width of 8 bits is
left to the simulation of ``sim_dpc_pattern``, which runs 16 and 2 clusters.

9 DPC Release
=============

The release proof runs ``mrm_dpc_throttle`` with two clusters at the widths
of the block (16-bit HOLD and RELEASE.INTERVAL, 9-bit levels). The
configuration may change in every cycle within the field ranges that the
register file enforces, and the severities, cap levels and alert are free.
The wrapper forms the target from the state output by the rules of the DPC
Block Specification, section 7.2, and counts the edges since the last attack
(a cycle with the target at or above the level) and since the last fall. The
properties are listed below.

==================  ====================================================================
Property            Shows
==================  ====================================================================
a_rise              A target at or above the level is the level after the next edge
a_not_below         The level is never below the target of the cycle before
a_step              A fall lowers the level L to max(L - RELEASE.STEP, T), so by no more
                    than RELEASE.STEP and never below the target T
a_timing            The first fall comes exactly HOLD + RELEASE.INTERVAL edges after the
                    last attack and each further one RELEASE.INTERVAL edges after the
                    fall before, while the target stays below the level
a_helper            The hold and interval counters of each cluster follow the counts of
                    the wrapper
==================  ====================================================================

a_timing is checked while HOLD and RELEASE.INTERVAL keep the values that they
had at the last attack. After a change of either, it is checked again from
the next attack, and the other properties hold throughout.

10 DPC Blocked Counts
=====================

The blocked-count proof joins ``mrm_dpc_throttle`` and ``mrm_dpc_regfile``
with two clusters and one sensor and keeps the 64-bit counts of the block.
The configuration of the throttle, its severities and cap levels, and the
reads and writes of the register file are free. The register file is driven
at its request port, since the bus slave has its own proof (section 3). The
wrapper counts the blocked cycles from ``o_issue_en`` two cycles behind the
port (DPC Block Specification, section 7.5). The properties are listed below.

==================  ====================================================================
Property            Shows
==================  ====================================================================
a_count             The count of the unit equals the one of the wrapper in every cycle
a_low               A BLOCKED_LO[c] read returns the low word of the count in the cycle
                    of the read
a_pair              A BLOCKED_HI[c] read returns the high word that, with the last
                    BLOCKED_LO[c] read answered before it, gives the count at that low
                    read, or 0 when no low read came since reset
a_helper            The carry flag of the low word is high exactly when the low word is
                    all ones, and each snapshot holds the high word of its last low read
==================  ====================================================================

The induction starts from any state, so the proof covers the carry out of
the low word and the wrap of the whole count, which would need 2^32 and 2^64
blocked cycles from reset.

11 DPC Registers
================

The register proof runs ``mrm_dpc_regfile`` at NS = 8 and NC = 16. Writes to
any address with any data and strobes, reads, cause sets and status inputs
are free in every cycle. The properties are listed below.

==================  ====================================================================
Property            Shows
==================  ====================================================================
a_keep              A write answered SLVERR or DECERR leaves every configuration field
                    and IRQ_EN as they were, clears no cause and no PEAK_CURR, so the
                    causes change only by the sets of the same cycle
a_order             TH1 >= TH2 >= TH3 holds in every cycle
a_thresh            A THRESH write whose thresholds, after the byte strobes are merged,
                    keep that order is answered OKAY and loads them, and any other is
                    refused with SLVERR
==================  ====================================================================

12 DPC Telemetry
================

The telemetry proof joins ``mrm_dpc_tlm`` and ``mrm_dpc_cap`` with two
clusters at the widths of the block. Strobes, their values, the telemetry
timeout, the peak clears and the configuration of the power cap are free in
every cycle. The wrapper keeps its own model of the capture, launch and
holding rules of the DPC Block Specification, sections 5.1 and 5.2, with a
sequence of SEQ_LEN edges, and follows one captured sample chosen freely for
the run. The properties are listed below.

==================  ====================================================================
Property            Shows
==================  ====================================================================
a_launch            Strobe and split-only launches come exactly when the rules give
                    them, and a strobe launch carries the voltage, current and interval
                    of the sample that the rules pick
a_overrun           The overrun pulse comes exactly when a strobe finds the holding
                    register full while the sequence is busy, and OVERRUNS counts it
                    up to 65535
a_update            The sequence is busy exactly when the model is, and UPDATES counts
                    every committed strobe update
a_watch             The followed sample leaves the port or the holding register once,
                    either by a launch that carries it or by an overrun without a
                    launch, within SEQ_LEN + 1 cycles. While its update runs the operand
                    copy holds it, and UPDATES counts it at the commit
a_helper            The interval count, port register, holding register and sequence step
                    of the units match the model
==================  ====================================================================

A sample is therefore used by exactly one update or counted as one overrun,
never both, and is never lost.

13 Running
==========

``dv/formal/run.sh`` runs every proof file in parallel and prints one line per
proof and ``N passed, N failed`` last. A proof passes only with a PASS status
and at least one assertion in its model, so a proof that fails, errors, is
undecided or exceeds its time limit (600 seconds by default) is counted as
failed. The simulation tops are ``sim_div_srt4``, ``sim_axil_slave``,
``sim_dpwm_chan``, ``sim_hint_queue``, ``sim_hint_sched``, ``sim_hint_log``,
``sim_phase_drive`` and ``sim_protect_cause``, and for the DPC
``sim_dpc_pattern``, ``sim_dpc_release``, ``sim_dpc_blocked``,
``sim_dpc_regfile`` and ``sim_dpc_tlm``. Each prints the attempts and
failures of every property and ends with ``N passed, N failed``. A property
with no attempt fails, and ``sim_protect_cause`` also fails when a cause never
meets its clear in the cycle of an event. The event log and drive tops run at
block size. The DPC tops keep the widths of the block, with the pattern at 8
bits for 16 and 2 clusters, the register file at full size and the other
units with two to four clusters. Their unit assertions run with them. ``sim_dpc_blocked`` moves the counts of the unit
and of the wrapper to just below a carry of the low word and of the whole
count, which the simulation could not reach otherwise.

14 Controls
===========

Every DPC proof has at least one control, a one-line fault that must make
it fail. ``dv/formal/controls.sh`` (``make formal-controls``) copies the
RTL, applies each fault of ``dv/formal/controls.tsv`` to the copy, leaves the
helpers out and proves with a base case of 24 steps, 48 for the telemetry
proof. A
control is met when the proof ends with the status of its row: FAIL for a
counterexample from reset, UNKNOWN for a fault that only an induction step
can reach. A PASS, an error or a time-out misses it. The controls and their
results are listed below.

==============  ==================================================  ========  ==============
Proof           Fault                                               Status    Broken at
==============  ==================================================  ========  ==============
dpc_pattern_w4  An enable compares with ``>`` in place of ``>=``    FAIL      a_pattern,
                                                                              step 3
dpc_release     The interval reload is one cycle short              FAIL      a_timing,
                                                                              step 5
dpc_release     A fall lowers the level by one more than            FAIL      a_step, step 5
                RELEASE.STEP
dpc_release     A target at or one above the level is no attack     FAIL      a_rise,
                                                                              a_not_below,
                                                                              step 4
dpc_blocked     The count takes enabled cycles in place of blocked  FAIL      a_count, step 4
                ones
dpc_blocked     The carry flag of the low word rises one count      UNKNOWN   a_pair,
                late                                                          induction
dpc_regfile     Every write clears the causes named by its data     FAIL      a_keep, step 4
dpc_regfile     THRESH compares TH1 with TH3 in place of TH2 with   FAIL      a_order,
                TH3                                                           a_thresh,
                                                                              step 3
dpc_tlm         A strobe that arrives while the held strobe is      FAIL      a_overrun,
                launched is dropped                                           step 37
==============  ==================================================  ========  ==============

The late carry flag gives a wrong high word only after 2^32 blocked cycles,
so no trace from reset within reach shows it, and the induction step finds
it instead. The telemetry fault needs a full sequence and a strobe held
through it, so its trace is longer than the others. The controls took 89
seconds on two cores of the loaded machine.

15 Limits
=========

The table proof at 48 bits takes 17 minutes, so the default run proves the
table with a 16-bit time base. The helpers read internal registers of the
units and must follow them when the RTL changes. The window of the table is
argued in section 5.1 from the specification and is not proved, and the
scheduler proof covers the order of the table operations but not their
times. The divider is proved at small sizes only, and the block size is
checked in simulation. The DPWM proof covers one phase, not the master
counter and slot offsets of ``mrm_dpwm``, and the phase drive proof leaves
them free as well.

The event log proof shows that no outcome is lost, dropped or logged twice,
but not that it comes at T, because a hint may wait in the table for any
time. The protection proof takes the UV run from the sample counter of the
unit and checks how it latches, not the rule that a sample outside CLOSED
restarts it. The loop state may change in any cycle, so the OV threshold is
also proved for orders of states that the compensator never takes. The
wrappers of the phase drive and protection proofs connect every port of
``mrm_protect`` by name and must take the ports that the unit gains.

The DPC pattern is proved at widths of 4 to 7 bits and checked at 8 bits in
simulation only. A proof at 8 bits was stopped undecided when its induction
step had run 35 minutes at a lowered priority beside other jobs. The release, blocked-count and telemetry proofs run two
clusters and the register proof the full map. The release timing is not
checked from a change of HOLD or RELEASE.INTERVAL until the next attack. The
blocked-count proof drives the register file without the bus slave, and the
energy snapshot, which follows the same rule, is not proved. The telemetry
proof reads the operand copy of the update sequence, not the power, averages
and demands computed from it, which the C model comparison of the DPC tests
covers. The field ranges that the release proof assumes are those that the
register file keeps, which its own assertions check in the DPC tests.
