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
layout reports in that order, and ``make gls`` runs the gate-level tests.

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
whose source latency is the estimated insertion delay of the clock tree (180
to 210 ps in the routed block), so that a path from a port sees the same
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

The DPC's synthesis reads ``syn/mrm_dpc_top.sdc``, which holds the same
clock and port rules with its asynchronous alert input in place of the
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
