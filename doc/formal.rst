..
   ==========================================================================
   formal.rst : formal proofs of the units and their sizes
   ==========================================================================

==============================
Marmolada-VRM Formal Proofs
==============================

1 Proofs
========

Five units are proved with SymbiYosys on the properties that simulation
reaches least reliably. Each proof has a wrapper that instantiates the unit,
constrains its inputs with assumptions and holds every property twice. The
proof reads a single clocked expression per property, and the simulator checks
the same property written as concurrent SVA in a random-stimulus testbench
built on the same wrapper. The unit assertions inside ``ifndef SYNTHESIS`` are
left out of the proofs and stay in the simulations.

Every proof is complete, so none of them is bounded. The proofs, their sizes
and the run times measured on 8 cores are listed below. The times were taken
while other jobs shared the machine. The default run starts all proofs in
parallel and took 1 minute 43 seconds.

==============  ==================  ====================================  ================  ========
Proof           Unit                Size                                  Method            Time (s)
==============  ==================  ====================================  ================  ========
div_srt4_w6     ``mrm_div_srt4``    DVD_W = DVS_W = Q_W = 6               k-induction, 12   12
div_srt4_w8_q5  ``mrm_div_srt4``    DVD_W = 8, DVS_W = 4, Q_W = 5         k-induction, 11   12
div_srt4_w7_d3  ``mrm_div_srt4``    DVD_W = 7, DVS_W = 3, Q_W = 4         k-induction, 11   12
axil_slave      ``mrm_axil_slave``  Block size, free stub delay           PDR               4
dpwm_chan       ``mrm_dpwm_chan``   Block size, MIN_ON and MIN_OFF free   k-induction, 3    3
hint_queue_t16  ``mrm_hint_queue``  16 entries, 16-bit time base          k-induction, 2    101
hint_queue_t48  ``mrm_hint_queue``  16 entries, 48-bit time base          k-induction, 2    1027
hint_sched      ``mrm_hint_sched``  Block size                            k-induction, 4    25
==============  ==================  ====================================  ================  ========

The number after k-induction is the induction depth. The three divider proofs
share their time. The 48-bit table proof is left out of the default run for
its length and runs with ``FORMAL_ALL=1``.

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

6 Running
=========

``dv/formal/run.sh`` runs every proof file in parallel and prints one line per
proof and ``N passed, N failed`` last. A proof passes only with a PASS status
and at least one assertion in its model, so a proof that fails, errors, is
undecided or exceeds its time limit (600 seconds by default) is counted as
failed. The simulation tops are ``sim_div_srt4``, ``sim_axil_slave``,
``sim_dpwm_chan``, ``sim_hint_queue`` and ``sim_hint_sched``. Each prints the
attempts and failures of every property and ends with ``N passed, N failed``.
A property with no attempt fails.

7 Limits
========

The table proof at 48 bits takes 17 minutes, so the default run proves the
table with a 16-bit time base. The helpers read internal registers of the
units and must follow them when the RTL changes. The window of the table is
argued in section 5.1 from the specification and is not proved, and the
scheduler proof covers the order of the table operations but not their
times. The divider is proved at small sizes only, and the block size is
checked in simulation. The DPWM proof covers one phase, not the master
counter and slot offsets of ``mrm_dpwm``.
