..
   ==========================================================================
   implementation.rst : constraints, synthesis, layout and netlist checks
   ==========================================================================

==================================
Marmolada-VRM Implementation
==================================

1 Design
========

The block is synthesized for the ASAP7 kit at its slow corner and laid out
whole, with no hierarchy kept, by the stock OpenROAD flow scripts for ASAP7.
One clock of 360 MHz (2.78 ns) serves every register. The routed netlist is
proved equal to the RTL, and the synthesized netlist is simulated against the
C plant. ``make pnr`` runs synthesis, layout, the proof and the check of the
layout reports in that order, and ``make gls`` runs the gate-level tests. The
DPC is taken through the same steps by ``make pnr-dpc`` and ``make gls-dpc``
(section 8).

2 Constraints
=============

Synthesis and layout read the same constraint file, ``syn/mrm_top.sdc``, in
picoseconds. Its values are listed below.

=============================  ================  ==========================================
Constraint                     Value             Applies to
=============================  ================  ==========================================
Clock period                   2780 ps           ``i_clk`` and the virtual port clock
Clock uncertainty, setup       50 ps             Both clocks
Clock uncertainty, hold        10 ps             Both clocks
Clock latency before the tree  190 ps            ``i_clk``, ideal, replaced by the tree
Port clock source latency      190 ps            Virtual clock of every port delay
Maximum input delay            834 ps            Every input but ``i_clk``
Minimum input delay            50 ps             Every input but ``i_clk``
Maximum output delay           834 ps            Every output
Minimum output delay           50 ps             Every output
False path                     from the port     ``i_phase_ready``, ``i_phase_fault``
=============================  ================  ==========================================

The port delays are 30% of the period. They are counted from a virtual clock
whose source latency is the estimated insertion delay of the clock tree,
which lies between the insertion delays of the routed tree at the slow and
fast corners, so that a path from a port sees the same
clock arrival at its register as a register path does. Counted from the
ideal clock at the pin, the 50 ps minimum input delay fell short of the tree
by about 150 ps and every path from an input was padded for hold. The hold
uncertainty is 10 ps because a hold check launches and captures on one edge,
so the period jitter that the 50 ps setup figure covers does not apply, and
the routed tree carries its own skew. With 50 ps for hold as well, the hold
repair padded about 7,400 short register paths at the fast corner. The README
gives the hold buffer counts before and after. The power-stage status inputs are
asynchronous and enter through two-flop synchronizers, so they carry delays
only to satisfy the port rule and are excluded from timing.

The DPC's synthesis and layout read ``syn/mrm_dpc_top.sdc``, which holds the
same clock and port rules with its asynchronous alert input in place of the
power-stage status.

3 Synthesis
===========

Synthesis maps the RTL onto the RVT cells of the SS libraries and leaves out
the same cells that the flow's platform leaves out (the x1p and xp sizes, scan
flip-flops and clock gates). Every register keeps the polarity of the RTL, so
the equivalence proof can pair the registers. The synthesis run also writes its
inner stages, which guide the proof of Section 6. The same inputs give the same
netlist at any number of threads.

4 Layout
========

The layout settings are in ``syn/config.mk``. They use only the variables of
the OpenROAD flow scripts, and the flow reads the synthesized netlist in place
of its own synthesis. The settings are listed below. What the table leaves out
is the platform's default, among them routing on M2 to M7 and pins on M4 and
M5.

==========================  ============================================
Setting                     Value
==========================  ============================================
Platform                    ASAP7, RVT cells
Timing corners              WC (SS, 0.63 V, 100 C), BC (FF, 0.77 V, 25 C)
Core utilization            50%
Aspect ratio                1
Core margin                 2 um
Placement density           0.60
Hold margin                 10 ps
Final hook                  ``syn/pnr_figures.tcl``
==========================  ============================================

Every stage of the flow reads the libraries of both corners and times the
design at each. The final hook writes the setup and hold slack
of each corner, the cell counts and areas and the count of unrouted nets to
``6_figures.rpt`` in the reports folder. The flow ends with the GDS merge.

Each ``make pnr`` removes the earlier layout and runs every stage again. The
stages write the same database for the same netlist, so a rerun on unchanged
RTL reproduces the figures.

5 Layout Checks
===============

``syn/check_layout.py`` reads the reports of the finished layout and is the
last step of ``make pnr``. It prints the figures and fails in the cases below.

===========================================  =======================================
Case                                         Report
===========================================  =======================================
A report is missing                          Any of the three below
A section or figure is missing               ``6_figures.rpt``, ``6_finish.rpt``
A line is not understood                     Any of the three below
A signal net is unrouted                     ``6_figures.rpt``
The router left a DRC violation              ``5_route_drc.rpt``
Setup or hold slack is negative at WC or BC  ``6_figures.rpt``, ``6_finish.rpt``
A slew, capacitance or fanout limit fails    ``6_finish.rpt``
===========================================  =======================================

It also prints the number of hold buffers, the cells that the hold repair
inserted, counted by the name that the repair gives them.

6 Equivalence
=============

The routed netlist (``6_final.v``, without tap and fill cells) is proved
equal to the RTL as written, with the RTL as the reference. The proof lets
registers be merged, copied or moved, and it asks that the netlist from any
start state behave as the RTL after its reset. An unknown value of the
reference is not taken as a don't-care. The proof passes only when the checker
finds the two designs equal. A difference, a run without an answer (its budget
is 30 minutes) or a refused input fails it. ``make equiv`` repeats the proof
on the last layout.

7 Gate-Level Tests
==================

The netlist runs with the kit's cell models, without their specify blocks, so
every flip-flop starts unknown. Three tests are run, as listed below.

=====================  ========================================================
Test                   Checks
=====================  ========================================================
``gls_loop_fixed_1``   ``top_loop_fixed_1`` with the seed and plusargs of the
                       test list, built with the define GATE_LEVEL: soft start,
                       Vout after the close and at 20 A, STATUS, FF against the
                       C model and Vref/Vin, and no fault cause
``gls_static_acc_1``   ``top_static_acc_1`` in the same way: mean Vout against the
                       setpoint at four loads
``gls_reset_x``        ``dv/gls/tb_gls_reset.sv``: some outputs are unknown before
                       the first edge, all take their reset values (Interface
                       Specification, section 2) from the first edge with
                       ``i_rst_n`` low, and ``o_pwm``, ``o_phase_en``,
                       ``o_irq`` and every AXI ready and valid stay known for
                       400 cycles after reset
=====================  ========================================================

Under GATE_LEVEL the testbench leaves out what reaches into the RTL: the
bound top-level checker, the cover points, the unit-probing tests and the
checks on the compensator updates and the sample-to-duty latency. Every check
made at the ports or through the plant stays. ``make gls`` takes the
synthesized netlist, and ``GLS_NETLIST`` names another one, such as the
routed netlist.

8 DPC
=====

8.1 Flow
--------

The DPC (``mrm_dpc_top`` at NS = 8 and NC = 16) is synthesized, laid out,
proved and simulated by the scripts of the regulator, which take the design
and its reports folder as arguments. The targets are listed below.

====================  =========================================================
Target                Steps
====================  =========================================================
``make synth-dpc``    Synthesis at the slow corner, with the stages that guide
                      the proof
``make pnr-dpc``      Synthesis, layout, the proof of the routed netlist and
                      ``syn/check_layout.py`` on ``build/pnr_dpc``
``make equiv-dpc``    The proof of the last routed netlist alone
``make gls-dpc``      Synthesis, then the gate-level tests of section 8.4
====================  =========================================================

8.2 Constraints and Layout Settings
-----------------------------------

The constraint file ``syn/mrm_dpc_top.sdc`` holds the values of the table in
section 2. Every data input, ``i_rst_n`` included, and every output has its
own minimum and maximum delay on the virtual port clock. The alert input
``i_alert`` is asynchronous and enters through a two-flop synchronizer, so it
carries delays only to satisfy the port rule and is excluded from timing. It
is the only timing exception.

The layout settings are in ``syn/config_dpc.mk`` and have the values of the
table in section 4, with ``mrm_dpc_top`` as the design and the same final
hook. The DPC closed timing on the first run with these settings, and its RTL
was not changed for the layout.

8.3 Layout Results
------------------

The figures of the routed DPC are listed below. Each was measured by the
target named beside it.

==============================  ==============================  ========================
Figure                          Measured                        Target that measured it
==============================  ==============================  ========================
Setup slack, WC                 +439.8 ps                       ``make pnr-dpc``
Hold slack, WC                  +56.7 ps                        ``make pnr-dpc``
Setup slack, BC                 +1367.8 ps                      ``make pnr-dpc``
Hold slack, BC                  +22.5 ps                        ``make pnr-dpc``
Hold buffers                    108                             ``make pnr-dpc``
Logic cells                     35,720                          ``make pnr-dpc``
Tap and fill cells              39,294                          ``make pnr-dpc``
Cell area                       4,737 um2                       ``make pnr-dpc``
Core and die area               9,110 um2, 9,928 um2            ``make pnr-dpc``
Core utilization                52.0%                           ``make pnr-dpc``
Signal nets                     37,144, none unrouted           ``make pnr-dpc``
Router DRC violations           0                               ``make pnr-dpc``
Slew, cap, fanout violations    0                               ``make pnr-dpc``
Routed netlist against RTL      equivalent (exit 0)             ``make equiv-dpc``
==============================  ==============================  ========================

The latest path at WC ends in the register of the new long power average,
through its carry chain, and the shortest at BC copies the energy count into
its register.

8.4 Gate-Level Tests
--------------------

The DPC testbench runs on the netlist with the define GATE_LEVEL, which only
instantiates the top without its parameters. Every check of the bench is made
at the ports, so the comparison of ``o_level``, ``o_issue_en`` and ``o_irq``
with the C model in every cycle, and of every register read, stays. The tests
and their results on the synthesized netlist are listed below.

=========================  ================================================  =============
Test                       Checks                                            Checks passed
=========================  ================================================  =============
``gls_dpc_droop_latency``  ``dpc_droop_latency`` with its seed: sample to    12,896
                           level and first blocked cycle in 60 trials
``gls_dpc_regs``           ``dpc_regs``: reset values, ranges, order,        3,832
                           strobes, read-only and unmapped accesses
``gls_dpc_icc``            ``dpc_icc``: the current limiter with a random    7,645
                           limit, hysteresis and step
``gls_dpc_random_1``       ``dpc_random_1``: random register writes and      385,035
                           reads while the block runs on the plant
``gls_dpc_reset_x``        ``dv/gls/tb_gls_dpc_reset.sv``: some outputs      833
                           unknown before the first edge, the fail-open
                           values (DPC Interface Specification, section 6)
                           from the first edge with ``i_rst_n`` low, every
                           control output and AXI ready and valid known
                           for 400 cycles after reset, and ``o_issue_en``,
                           ``o_level`` and ``o_irq`` still fail-open there
=========================  ================================================  =============

The counts of the four top-level tests equal those of their RTL runs. All five
tests also passed with the same counts on the routed netlist, named by
``GLS_DPC_NETLIST``.
