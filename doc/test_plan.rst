..
   ==========================================================================
   test_plan.rst : features, tests, cover points and coverage goals
   ==========================================================================

=======================
Marmolada-VRM Test Plan
=======================

1 Verification Environment
==========================

Marmolada-VRM is verified at two levels. A unit bench drives one unit and
compares every output, cycle by cycle or transaction by transaction, with a
model written from the Block Specification. The top-level testbench runs
``mrm_top`` in closed loop against a switched eight-phase buck plant written
in C, programs the block through an AXI4-Lite master with random timing and
compares every compensator, feedforward, droop and sharing result with the C
reference model over DPI. Its checkers hold the invariants of the block in
every cycle of every test: minimum on and off times, no switching before
ready, carrier spacing, the latencies of section 12 of the Block
Specification and exactly one outcome for every hint. A test passes when it
reports no failed check and at least one passed check.

The testbenches are listed below.

====================  ====================================  ======================================
Testbench             Unit                                  Reference
====================  ====================================  ======================================
``tb_div_srt4``       Divider core in six widths,           Exact integer quotient, remainder,
                      exhaustive up to 12 bits              rounding and flags
``tb_div_arb``        Divider clients                       Integer model of both divisions and of
                                                            Vin undervoltage
``tb_sense_imon``     IMON calibration, averages, total     Model of sections 4.1 to 4.3
``tb_sense_volt``     Error and Vin filters                 C reference model over DPI
``tb_comp``           Compensator                           C reference model and its
                                                            double-precision twin
``tb_comp_flag``      Output-rule flag and closed-ramp end  Reference of section 5.5.1 in the
                                                            bench
``tb_phase_est``      Load estimate                         64-bit model of section 8.4
``tb_phase_ctrl``     Phase state machines and count        Directed cases with ready models
``tb_phase_balance``  Current balance                       C reference model over DPI
``tb_dpwm``           DPWM                                  Cycle-accurate model of one phase per
                                                            channel
``tb_hint_sched``     Hint scheduler and table              Sorted-table model of section 10
``tb_protect``        Protection and causes                 Cycle model of section 11
``tb_regfile``        Status, telemetry and VINUV_CFG       Field tables of the Interface
                                                            Specification
``tb``                Whole block in closed loop            C plant, C reference model and
                                                            checkers
``sim_*``             Divider, bus slave, DPWM channel,     Properties of the formal proofs as
                      hint table and scheduler              concurrent SVA, random stimulus
====================  ====================================  ======================================

Each test is one line of the test list, with its name, top, sources, seed
and plusargs. ``make test`` runs the list in the simulator, and ``make
test-verilator`` and ``make coverage`` run it in Verilator. Every run gets
the seed of its line twice, as the seed of the simulator and as ``+SEED``,
which seeds the private generators of the top-level bench and the divider
benches. The C reference model has its own test program (``model_ref``),
which checks the model against hand-computed values and is not part of the
coverage.

2 Features
==========

2.1 Registers and bus
---------------------

The bus and register features of the Interface Specification are covered as
below.

==============================  ==================================  ================================
Feature                         Tests                               Cover points
==============================  ==================================  ================================
Map, reset values, read-back    ``top_regs_1`` to ``top_regs_3``,   ``cg_bus.cp_rresp``
                                ``regfile``
Status and telemetry fields     ``regfile``
DECERR, SLVERR, byte strobes    ``top_regs_1`` to ``top_regs_3``,   ``cg_bus.cp_bresp``
                                ``top_hint_edge``
Back-pressure, parallel paths   ``top_regs_1`` to ``top_regs_3``
Reset in mid-traffic            ``top_reset_traffic``,              ``c_bus_reset_traffic``,
                                ``top_random_init``,                ``c_bus_first_cycle``
                                ``top_regs_1``
Causes and interrupt            ``top_regs_1`` to ``top_regs_3``,   ``c_irq``
                                ``top_fault_oc``
Time base, load and capture     ``top_regs_1`` to ``top_regs_3``,   ``c_time_load``
                                ``top_hint_wrap``
==============================  ==================================  ================================

2.2 Sense front end
-------------------

The sense features of section 4 of the Block Specification are covered as
below.

==============================  ==================================  ================================
Feature                         Tests                               Cover points
==============================  ==================================  ================================
Calibration, round robin        ``sense_imon``,                     ``cg_cal.cp_phase``,
                                ``top_imon_same_cycle``,            ``c_imon_all``
                                ``top_sharing_120``
Averages and zero cross         ``sense_imon``,                     ``c_zero_cross``
                                ``top_light_skip_1``
Total current                   ``sense_imon``,
                                ``top_static_acc_1`` to
                                ``top_static_acc_8``
Error and Vin filters           ``sense_volt``,
                                ``top_vin_step_1``, ``top_regs_1``
==============================  ==================================  ================================

2.3 Compensator
---------------

The compensator features of section 5 of the Block Specification are covered
as below. ``comp`` runs random updates with rail cycling, stale FF, dropped
samples and bank requests against the C reference model. It also stops the
rail in each of the 24 cycles from the accept of an SS_OPEN update, a
hand-over update and a CLOSED update, restarts it after 1 or 6 cycles, and
checks that the loop stays in WAIT until a sample meets the WAIT rule, that
the next soft start begins at the first ramp step, and that D and the
reported u and I read zero from the cycle after the first OFF cycle, with an
interrupted update giving zero for all three. One more case stops the rail
from CLOSED between updates and sends no sample for 4,000 cycles after the
restart, in which D must stay zero.

==============================  ==================================  ================================
Feature                         Tests                               Cover points
==============================  ==================================  ================================
Update cadence, drops           ``comp``, ``top_regs_1``            ``c_sample_drop``
Loop error and droop            ``comp``, ``top_static_acc_4`` to   ``c_droop``
                                ``top_static_acc_8``,
                                ``top_ll_high_load_1``,
                                ``top_fp_exit_*``
Droop filter                    ``model_ref``, ``comp``,            ``c_droop``
                                ``top_fp_release_*_ll1_k*``
Control law, anti-windup        ``comp``, ``top_coef_commit_1``     ``c_integ_freeze``,
                                                                    ``c_p_saturated``,
                                                                    ``c_integ_saturated``
Duty, feedforward, clamps       ``comp``, ``top_vin_step_1``,       ``c_duty_clamp_high``,
                                ``top_vin_step_2``                  ``c_duty_clamp_low``
Output-rule flag, closed-ramp   ``comp_flag``, ``model_ref``,
end                             ``top_rl3_prebias_*``,
                                ``top_ss_noload``,
                                ``top_light_skip_*``
Loop states, soft start         ``comp``, ``top_loop_fixed_1`` to   ``c_loop_soft_start``,
                                ``top_loop_fixed_3``,               ``c_loop_closed``,
                                ``top_precharge_start``,            ``c_loop_stop_closed``,
                                ``top_skip_soft_start``,            ``c_ss_skip``
                                ``top_restart_*``
Fast path                       ``comp``, ``top_nohint_step``,      ``c_fast_entry``
                                ``top_shed_fast``,
                                ``top_fp_release_*``
Precision against the twin      ``comp``
Coefficient banks, shift of     ``comp``, ``model_ref``,            ``c_bank_change_closed``,
the DC part of P                ``top_bank_switch_1``,              ``c_commit_active``,
                                ``top_coef_commit_1``,              ``cg_bank.cp_bank``
                                ``top_bank_steady_error``
==============================  ==================================  ================================

2.4 Divider
-----------

The divider features of section 6 of the Block Specification are covered as
below.

==============================  ==================================  ================================
Feature                         Tests                               Cover points
==============================  ==================================  ================================
Quotient, remainder, flags      ``div_srt4``
Clients and order               ``div_arb``, ``top_vin_step_1``,    ``c_ff_update``,
                                ``top_sharing_240``                 ``c_share_update``
Vin undervoltage                ``div_arb``,                        ``c_ff_stale``,
                                ``top_vin_uv_division``,            ``c_vin_uv_mid_divide``
                                ``top_fault_vin_uv``
==============================  ==================================  ================================

2.5 Phase manager
-----------------

The phase-manager features of section 8 of the Block Specification are
covered as below.

==============================  ==================================  ================================
Feature                         Tests                               Cover points
==============================  ==================================  ================================
Ranks and target count          ``phase_ctrl``, ``top_respace_1``,  ``cg_count.cp_switching``
                                ``top_hint_step``
Wake and ramp-in                ``phase_ctrl``,                     ``c_wake``, ``c_wake_to_on``,
                                ``top_loop_fixed_1``,               ``c_wake_to_ramp_in``,
                                ``top_hint_step``,                  ``c_ramp_in_done``,
                                ``top_fault_wake_timeout``          ``c_wake_dropped``,
                                                                    ``c_wake_saturated``
Ramp-out and turn back          ``phase_ctrl``,                     ``c_ramp_out``, ``c_turn_back``,
                                ``top_hint_rampout``,               ``c_ramp_in_to_out``,
                                ``top_ramp_in_fault``,              ``c_ramp_out_done``
                                ``top_ramp_out_fault``
Unusable phase, rail stop       ``phase_ctrl``,                     ``c_unusable_on``,
                                ``top_fault_stage``,                ``c_hold_in_ramp``
                                ``top_fault_no_phase``,
                                ``top_fault_ov``
Counts and banks                ``phase_ctrl``,                     ``cg_bank.cp_bank``
                                ``top_auto_count``,
                                ``top_bank_switch_1``
Load estimate                   ``phase_est``, ``top_auto_count``
Adding and shedding             ``phase_ctrl``,                     ``c_add_several``, ``c_shed``
                                ``top_auto_count``,
                                ``top_auto_count_2``,
                                ``top_shed_fast``,
                                ``top_shed_fast_path``,
                                ``top_auto_entry``,
                                ``top_hint_order``
Current balance                 ``phase_balance``,                  ``c_trim_limit``
                                ``top_sharing_120``,
                                ``top_sharing_240``
Ramp steps, balance loop off    ``top_ramp_nobal_*``, ``dpwm``,     ``c_ramp_out``,
                                ``model_ref``                       ``c_ramp_in_done``
Balance settings at the edges   ``top_edge_f_1mhz``,
of their ranges                 ``top_edge_f_400khz``,
                                ``top_edge_g_1mhz``,
                                ``top_edge_g_400khz``
==============================  ==================================  ================================

2.6 DPWM
--------

The DPWM features of section 9 of the Block Specification are covered as
below. ``tb_dpwm`` also counts its own scenario items (period starts, dither
carries, skipped and truncated periods, withdrawn drive) and fails when one
of them is not seen.

==============================  ==================================  ================================
Feature                         Tests                               Cover points
==============================  ==================================  ================================
Master counter and slots        ``dpwm``, ``top_respace_1``,        ``c_respace``,
                                ``top_bank_switch_1``               ``c_period_change``
Period start                    ``dpwm``, ``top_respace_1``,
                                ``top_loop_fixed_2``
On-count and dither             ``dpwm``, ``top_static_acc_1`` to
                                ``top_static_acc_8``
Ramp step in the on-count       ``dpwm``, ``model_ref``,
                                ``top_ramp_nobal_*``
Skip mode                       ``dpwm``, ``top_light_skip_1``,     ``c_skip_tri``
                                ``top_light_skip_2``,
                                ``top_skip_soft_start``
Short-pulse carry in skip mode  ``dpwm``, ``model_ref``,            ``c_output_skip``
and forced conduction, output   ``top_skip_two_400khz``,
rule                            ``top_skip_add_130a``,
                                ``top_lr4_8ph_1mhz_prebias``,
                                ``top_startup_*``,
                                ``top_fp_release_*``,
                                ``top_edge_c_*``, ``top_rl3_*``
Truncation                      ``dpwm``, ``top_oc_truncate_1``,    ``c_truncated``, ``c_oc_skip``
                                ``top_overload_1mhz``
Fast-path override              ``dpwm``, ``top_fast_path_oc``,     ``c_fast_override``
                                ``top_nohint_step``
Priorities, withdrawn drive     ``dpwm``, ``top_fault_ov``,         ``c_force_low``,
                                ``top_fault_ready_lost``            ``c_pulse_withdrawn``
==============================  ==================================  ================================

2.7 Hint scheduler
------------------

The hint features of section 10 of the Block Specification are covered as
below.

==============================  ==================================  ================================
Feature                         Tests                               Cover points
==============================  ==================================  ================================
Push checks and table           ``hint_sched``, ``top_hint_edge``,  ``cg_hint.cp_push``,
                                ``top_hint_log``                    ``c_hint_full``
Firing and pre-activation       ``hint_sched``, ``top_hint_step``,  ``c_prearm``, ``c_hold``
                                ``top_hint_order``,
                                ``top_hint_late``,
                                ``top_hint_wrap``
Cancel, flush and the log       ``hint_sched``, ``top_hint_edge``,  ``cg_hint.cp_outcome``,
                                ``top_hint_log``                    ``c_hint_drop``,
                                                                    ``c_hint_flush``
==============================  ==================================  ================================

2.8 Protection
--------------

The protection features of section 11 of the Block Specification are covered
as below.

==============================  ==================================  ================================
Feature                         Tests                               Cover points
==============================  ==================================  ================================
Phase overcurrent               ``protect``, ``top_fault_oc``,      ``c_cause_overcurrent``
                                ``top_oc_truncate_1``,
                                ``top_count_change_oc``
Power-stage causes              ``protect``, ``top_fault_stage``,   ``c_cause_stage_fault``,
                                ``top_fault_ready_lost``,           ``c_cause_ready_lost``,
                                ``top_fault_wake_timeout``,         ``c_cause_wake_timeout``,
                                ``top_fault_ready_stuck``,          ``c_cause_ready_stuck``
                                ``top_fault_stuck_clear_*``
Rail causes, long runs          ``protect``, ``top_fault_ov``,      ``c_cause_ov``, ``c_cause_uv``,
                                ``top_fault_uv``,                   ``c_cause_vin_uv``,
                                ``top_fault_vin_uv``,               ``c_cause_no_phase``,
                                ``top_fault_no_phase``              ``c_rail_trip``
Overvoltage hold                ``protect``, ``top_fault_ov``       ``c_force_low``
==============================  ==================================  ================================

A phase in OFF_WAIT reports ready stuck in every cycle from STUCK_TIMEOUT
on until synchronized ready is low, so a clear of READY_STUCK has no effect
while the stage still holds ready (Block Specification, sections 8.2 and
11.3). The tests below clear it that way with STUCK_TIMEOUT 1000, OFF_MIN
200, WAKE_TIMEOUT 3000, IRQ_EN 0x01F1F and an error sample every 40 cycles.
From the write until ready falls, a monitor on the cause register checks in
every cycle that the cause is set, the report is made, the usable set is
unchanged and ``o_irq`` is high. Reads of PHASE_CAUSE, PHASE_STATUS and
STATUS after the write must show the cause set, the phase not usable and the
usable mask and target count unchanged. ``o_irq`` must fall when the
READY_STUCK enable is cleared in IRQ_EN and rise when it is set again. The
last report must come in the first cycle with synchronized ready low, two
cycles after ready is first sampled low at the port. A restart must reach
CLOSED within SS_TIMEOUT x 256 samples of RAIL_EN (SS_TIMEOUT 16), and a
phase woken again must be ON within WAKE_TIMEOUT and ten periods.

The edge test places the clear by the cycle in which it takes effect, which
is the cycle whose edge it shares with a report, so a clear that meets no
report reads clear in the next cycle. The interval from the write request to
that cycle is measured once on a clear made with ready low, and every later
clear that meets no report must take the same interval. The tests and their
checks are listed below.

================================  ==================================================================
Test                              Case and checks
================================  ==================================================================
``top_fault_stuck_clear_1``       Eight phases, and the stage of phase 0 holds ready after RAIL_EN
                                  is cleared. READY_STUCK latches after STUCK_TIMEOUT, a clear
                                  leaves it set and ``o_irq`` high, and the phase stays out of the
                                  usable set, in OFF_WAIT. RAIL_EN then starts the rail on the
                                  other seven, re-spaced, and the phase is never enabled or driven
                                  while ready is held. Once ready falls the report ends, a second
                                  clear returns the phase to the usable set and it is woken to ON
``top_fault_stuck_clear_2``       The same with phase 7
``top_fault_stuck_clear_3``       The same with phase 4
``top_fault_stuck_clear_one``     Phase 5 alone. A clear leaves READY_STUCK set and the target
                                  count zero, and RAIL_EN latches NO_PHASE and leaves the loop
                                  OFF. After ready falls and both causes are cleared the rail
                                  starts on phase 5
``top_fault_stuck_clear_edge``    Four phases, and phase 3 is shed with its stage holding ready
                                  while the other three switch. The clear takes effect at offsets
                                  of -24, -2, -1, 0, 1, 2 and 24 cycles from the first cycle with
                                  synchronized ready low. Up to offset 0 READY_STUCK must stay
                                  set, and from offset 1 it must read clear in the cycle after the
                                  clear takes effect. A cause left set is cleared with ready low,
                                  and the phase is woken to ON after every offset
================================  ==================================================================

3 Run-time Modes
================

The run-time modes of the requirements are covered as below. The mode
covergroup is sampled at every master wrap while the loop is CLOSED, so each
of its bins is hit only when that mode has run in closed loop.

==============================  ==================================  ================================
Mode                            Tests                               Cover points
==============================  ==================================  ================================
One to eight phases             ``top_loop_fixed_1`` to             ``cg_count.cp_switching``
                                ``top_loop_fixed_3``,
                                ``top_static_acc_7``,
                                ``top_auto_count``
1 MHz, 400 kHz and between      ``top_respace_1``,                  ``cg_mode.cp_period``
                                ``top_hint_late``,
                                ``top_overload_400khz``
Four coefficient banks          ``top_bank_switch_1``,              ``cg_mode.cp_bank``,
                                ``top_auto_count``                  ``cg_bank.cp_bank``
Fixed and automatic count       ``top_loop_fixed_1``,               ``cg_mode.cp_auto``
                                ``top_auto_count``
Pulse skipping                  ``top_light_skip_1``,               ``cg_mode.cp_skip``,
                                ``top_light_skip_2``                ``c_skip_tri``
Load line on and off            ``top_static_acc_1`` to             ``cg_mode.cp_load_line``,
                                ``top_static_acc_8``,               ``c_droop``
                                ``top_ll_high_load_1``
Hint prefetch on and off        ``top_hint_step``,                  ``cg_mode.cp_prefetch``,
                                ``top_hint_edge``,                  ``c_hint_flush``
                                ``top_regs_1``
==============================  ==================================  ================================

4 Invariants
============

The invariants of the requirements are checked in every cycle of every
top-level test by the checkers bound into ``mrm_top``
(``mrm_top_checker``, ``mrm_dpwm_checker`` and ``mrm_sense_checker``), and
in the unit benches and proofs named below.

==============================  ==================================  ================================
Invariant                       Checks and tests                    Cover points
==============================  ==================================  ================================
Compensator, FF and droop       Model comparison of every update    ``c_ff_update``, ``c_droop``,
equal the C model               in ``mrm_top_checker``, ``comp``,   ``c_bank_change_closed``
                                ``sense_volt``, ``div_arb``
Integrator and duty saturate    ``a_duty_limits``, ``a_no_wrap``,   ``c_integ_saturated``,
and never wrap                  ``comp``                            ``c_p_saturated``,
                                                                    ``c_duty_clamp_high``,
                                                                    ``c_duty_clamp_low``
Hints act in time order,        Outcome checks of every hint test,  ``cg_hint.cp_outcome``,
exactly once, or are late or    ``hint_sched``, ``formal_hintq``,   ``c_prearm``
expired                         ``formal_hints``,
                                ``top_hint_order``
No switching before ready       ``a_tri_exit``, ``dpwm``            ``c_wake_to_on``,
                                                                    ``c_pulse_withdrawn``
Minimum on and off times        ``a_min_on``, ``a_min_off``,        ``c_truncated``,
                                ``dpwm``, ``formal_dpwm``           ``c_fast_override``
Carriers spaced 360/N after     ``a_slot_offset``, ``dpwm``,        ``c_respace``,
every add or shed               ``top_respace_1``,                  ``cg_count.cp_switching``
                                ``top_auto_count``
Latencies of section 12 of the  ``a_duty_latency``,                 ``c_fast_entry``,
Block Specification             ``a_fast_latency``,                 ``c_oc_skip``
                                ``a_oc_latency``, the sense
                                checker, ``protect``
==============================  ==================================  ================================

5 Corner Cases
==============

The corner cases named in the requirements, and the reset cases, are
covered by the tests below.

==================================================  ==============================  ========================
Case                                                Tests                           Cover points
==================================================  ==============================  ========================
A hint already past, or inside its lead time        ``top_hint_edge``,              ``cg_hint.cp_push``
                                                    ``hint_sched``
A cancel after the pre-activation has fired         ``top_hint_edge``,              ``cg_hint.cp_outcome``
                                                    ``hint_sched``
A shed decision during the fast path                ``top_shed_fast``,              ``c_fast_entry``,
                                                    ``top_shed_fast_path``          ``c_shed``
A phase-count change with one phase in overcurrent  ``top_count_change_oc``         ``c_cause_overcurrent``
Vin crossing undervoltage during a division         ``top_vin_uv_division``,        ``c_vin_uv_mid_divide``
                                                    ``div_arb``
Reset in mid-traffic and access at release          ``top_reset_traffic``,          ``c_bus_reset_traffic``,
                                                    ``top_regs_1``                  ``c_bus_first_cycle``
Every flop from a random value                      ``top_random_init``
A READY_STUCK clear a cycle from its last report    ``top_fault_stuck_clear_edge``  ``c_cause_ready_stuck``
Rail restart with an SS_OPEN update in flight       ``top_restart_open``
Rail restart with the hand-over update in flight    ``top_restart_handover``
Rail restart with a CLOSED update in flight         ``top_restart_closed``
Rail restart with the phases ON in WAIT             ``top_restart_no_sample``
==================================================  ==============================  ========================

The rail restart tests run two phases at SS_STEP 256, take over the error port
and send one sample every 60 cycles. The first three repeat one update 20
times and stop the rail so that the loop turns OFF in a different cycle each
time, from the accept cycle of the update to 19 cycles after it, one past the
latency limit of the duty (Block Specification, section 5.1). RAIL_EN is set
again 5 cycles after it clears, and no sample is sent for the next 1500
cycles. STATUS must then read WAIT with no phase switching, the phases must be
in OFF_WAIT with their enables low and every phase output must be TRI. DUTY,
COMP_U and COMP_I must read 0 at the start and at the end of that window,
whether the update was interrupted, accepted in OFF or given before the stop.

``top_restart_no_sample`` stops the rail from CLOSED between two updates, with
DUTY above half of Vout / Vin, and sets RAIL_EN again as soon as the loop is
OFF. No sample is sent until both phases read ON in PHASE_STATUS and 8 master
periods have passed. STATUS must then read WAIT, DUTY, COMP_U and COMP_I must
read 0, and every phase output must be TRI from 3 cycles after the stop up to
the accept cycle of the sample that starts the open ramp, so no phase goes
HIGH in WAIT. The DPWM checker takes the duty register as zero after every
OFF cycle in which no duty is given, and so checks the on-counts of the
phases ON in WAIT against D = 0.

In all four tests the duty register, u, I and ``o_ss_skip`` are also read
inside the block in every cycle from the first OFF cycle until samples are
sent again (Block Specification, section 5.5). The expected values are listed
below.

============================================  ==================================  ==============
Cycle                                         D, u and I                          ``o_ss_skip``
============================================  ==================================  ==============
First OFF cycle without a duty                Held from the cycle before          Low
First OFF cycle with the duty of an update    Duty and reports of that update in  Low
                                              the C reference model
Every later cycle                             Zero                                Low
============================================  ==================================  ==============

After the restart the soft start must match the first start after reset
update for update, from the open-ramp duty at r = SS_STEP through the
hand-over to CLOSED, and the C reference model checks every update. The
CLOSED updates are taken with raw errors of -1 to -4 in the output-rule
window.

6 Design-Review Findings
========================

Every finding of the Design Review is covered by the tests and cover points
below. The Design Review gives the failing case and the fix of each.

=====  ==========================================  ====================================  ================================
No.    Fix                                         Tests                                 Cover points
=====  ==========================================  ====================================  ================================
DR1    Fast path on e, blanked until the loop      ``top_ll_high_load_1``,               ``c_fast_entry``, ``c_droop``
       closes                                      ``top_loop_fixed_1``, ``comp``
DR2    RAMP_OUT turns back, wake measured to the   ``phase_ctrl``,                       ``c_turn_back``,
       rising edge of ready                        ``top_hint_rampout``                  ``c_wake_to_ramp_in``
DR3    Signed time differences, far pushes         ``hint_sched``, ``top_hint_wrap``,    ``cg_hint.cp_push``,
       refused, time base loaded while empty       ``top_hint_edge``, ``formal_hints``   ``c_time_load``
DR4    Outcome decided at T                        ``hint_sched``, ``top_hint_late``     ``cg_hint.cp_outcome``
DR5    One reserved log entry per live hint        ``hint_sched``, ``top_hint_log``      ``cg_hint.cp_push``,
                                                                                         ``c_hint_drop``
DR6    Skip mode goes TRI after the zero cross     ``dpwm``, ``top_light_skip_1``,       ``c_skip_tri``,
                                                   ``top_light_skip_2``                  ``c_zero_cross``
DR7    Shadow set, one commit, bumpless            ``comp``, ``top_coef_commit_1``,      ``c_commit_active``,
                                                   ``top_coef_commit_2``                 ``c_p_saturated``
DR8    IMON at 45 MS/s, compare within 5 cycles    ``protect``, ``dpwm``,                ``c_truncated``, ``c_oc_skip``
                                                   ``top_overload_1mhz``,
                                                   ``top_overload_400khz``
DR9    Calibration through the registers           ``top_sharing_120``,                  ``cg_cal.cp_phase``,
                                                   ``top_sharing_240``                   ``c_trim_limit``
R1     Truncation wins over the override           ``dpwm``, ``top_fast_path_oc``        ``c_fast_override``,
                                                                                         ``c_truncated``
R2     Soft start in diode emulation, skipping     ``top_precharge_start``,              ``c_ss_skip``
       while Vout is at or above its target        ``top_skip_soft_start``
R3     Mean of the accumulators removed            ``phase_balance``                     ``c_trim_limit``
R4     Bank change from the DC gain g              ``comp``, ``top_bank_steady_error``   ``c_bank_change_closed``
R5     Raw overcurrent compare per phase           ``protect``, ``top_imon_same_cycle``  ``c_imon_all``
=====  ==========================================  ====================================  ================================

The findings of the revised start-up, anti-windup and DPWM (Design Review,
section 3) are covered by the tests below. Tests marked (part) fail for some
cases and are listed under known issues in the README.

=====  ==========================================  ==========================================
No.    Fix                                         Tests
=====  ==========================================  ==========================================
SR1    Hand-over preset from the measured output   ``top_startup_*_0v7`` (part), ``model_ref``
SR2    Second preset at the release of emulation   ``top_startup_*`` (part), ``model_ref``
SR3    Re-initialization within the freeze limits  ``top_overload_step``, ``comp``,
                                                   ``model_ref``
SR4    Five loop states, UV and emulation on       ``top_startup_*_0v0`` (part),
       CLOSED                                      ``top_fault_uv``
SR5    Registered truncation flag                  ``top_ovl_recovery_*``, ``comp``,
                                                   ``formal_protect``
SR6    Truncation run flag                         ``top_ovl_recovery_*``, ``formal_protect``
SR7    Same as SR3                                 ``comp``, ``model_ref``
SR8    Target hold and end band                    ``top_startup_*`` (part),
                                                   ``top_skip_soft_start``
SR9    OV threshold from the pre-bias level        ``top_startup_*_0v9`` (part), ``protect``,
                                                   ``formal_protect``
SR10   Hand-over at the first in-window sample     ``top_startup_8ph_0v9``
SR11   Interrupted update gives D = 0              ``comp``, ``model_ref``, ``top_rail_sample``
SR12   Diode emulation outside CLOSED              ``top_startup_*_0v9`` (part), ``dpwm``
SR13   Reciprocal valid at the hand-over, raw      ``model_ref``, ``div_arb``
       sample for the presets
SR14   Soft-start timeout                          ``comp``, ``protect``, ``formal_protect``
SR15   Low flag at onepu <= 0 (the skip-mode case  ``top_random_12``, ``top_light_skip_1``,
       was dropped with the carry of LR4)          ``model_ref``
SR16   Freeze only with every ON phase limited     ``top_count_change_oc``
SR17   Precision stated for the recursion          ``comp``, ``model_ref``
SR18   Sink limit in diode emulation, output band  ``top_startup_*`` (part)
       after its release
DP1    Integration held after a missed start       ``dpwm``
DP2    Differential integration                    ``dpwm``, ``top_spread_nobal``
DP3    Integration held after the fast path, a     ``dpwm``, ``top_hint_rampout``
       clear and in the ramps
R6     Count falls to the configured maximum       ``top_random_2``, ``top_random_4``,
                                                   ``top_random_1``
=====  ==========================================  ==========================================

The findings of the light-load pulse rules and the fast-path slope trigger
(Design Review, section 4) are covered by the tests below. The DPWM checker
compares every period start of every top-level test with the period table of
the C model, carry, output rule, ramp step and halved first ramp-in start
included, so every skip-mode test also covers LR3 and LR4, and every test
that adds or sheds a phase covers the ramp steps. The channel shows the Dp of
a start only at the start, so the checker pairs every Dp of the last 18
cycles with the ramp steps of the cycles 2 to 13 before the start, around
the 4 to 11 cycles from which the Block Specification (section 9.3) takes
the inputs.

=====  ==========================================  ==========================================
No.    Fix                                         Tests
=====  ==========================================  ==========================================
LR1    The slope trigger takes the sign of e       ``top_fp_step_*``, ``top_fp_release_*``
                                                   (the step after the releases), ``comp``,
                                                   ``model_ref``
LR2    Slope from the raw sample, armed by the     ``top_fp_release_*``, ``top_edge_c_*``,
       settle count                                ``top_edge_e_*``, ``comp``, ``model_ref``
LR3    Output rule only with every phase in DCM,   ``top_skip_add_130a``,
       RAMP_IN exempt, balance held on a skip      ``top_skip_two_400khz``, ``dpwm``,
                                                   ``model_ref``
LR4    Carry fires exactly MIN_ON, output rule     ``top_lr4_8ph_1mhz_prebias``,
       clears it                                   ``model_ref`` (duty sweep), ``dpwm``
=====  ==========================================  ==========================================

The findings of the release, droop-filter and output-rule revisions (Design
Review, section 5) are covered by the tests below.

=====  ==========================================  ==========================================
No.    Fix                                         Tests
=====  ==========================================  ==========================================
RL1    e is the setpoint minus the output, the     ``top_static_acc_4`` to
       setpoint being Vref less the droop          ``top_static_acc_6`` (240 A) and
                                                   ``top_static_acc_8`` (200 A) with the load
                                                   line on, ``top_fp_exit_1mhz_ll1``,
                                                   ``top_fp_exit_400khz_ll1``
RL2    A bank change shifts only the DC part of    ``comp``, ``model_ref`` (changes 0 to 10
       P, histories kept                           updates after an error step, bit for bit),
                                                   ``top_bank_switch_*``,
                                                   ``top_bank_steady_error``
RL3    The closed ramp ends on the output-rule     ``top_rl3_prebias_400khz``,
       flag                                        ``top_rl3_prebias_1mhz``, ``top_ss_noload``,
                                                   ``model_ref``
RL4    Smallest droop-filter time constant with    ``top_fp_release_400khz_ll1_k7_*``,
       the fast path and the load line on          ``top_fp_release_1mhz_ll1_k8_*``,
                                                   ``top_fp_release_800khz_ll1_k7``
=====  ==========================================  ==========================================

7 Requirement Targets
=====================

Each target of the requirements is measured by the test below. A target is
never rewritten from a result.

============================================  ========================  ============================
Target                                        Limit                     Measured by
============================================  ========================  ============================
Static accuracy, 5 to 240 A, 10.8 to 13.2 V   within 0.5 mV of the      ``top_static_acc_1`` to
                                              setpoint                  ``top_static_acc_8``
Current sharing above 50% load                within 3% of the mean     ``top_sharing_120``,
                                                                        ``top_sharing_240``
Hinted step 40 to 200 A at 1 A/ns             at most 30 mV undershoot  ``top_hint_step``,
                                                                        ``top_hint_step_2``
The same step without a hint                  reported only             ``top_nohint_step``
Error strobe to duty register                 at most 20 cycles         every top-level test
Error strobe to fast path                     at most 6 cycles          every top-level test
IMON strobe to truncation                     at most 5 cycles          ``protect``,
                                                                        ``top_overload_1mhz``,
                                                                        ``top_imon_same_cycle``
Overload recovery, 15 to 100 us, then 120 A   at most 20 mV, no OV      ``top_ovl_recovery_*``,
                                                                        ``top_overload_step``
Start-up from 0, 0.7 and 0.9 V                see section 7.1           ``top_startup_*``,
                                                                        ``top_lr4_8ph_1mhz_prebias``
u and duty against the twin, 100,000 updates  within 2 LSB              ``comp``
Divider identity, exhaustive at 10 bits       q x d + r = a, r < d      ``div_srt4``
Compensator, FF and droop against the model   equal on every update     every top-level test,
                                                                        ``comp``
Line and branch coverage of the RTL           at least 90% each         ``make coverage``
============================================  ========================  ============================

7.1 Start-up
------------

Each ``top_startup_*`` line runs 16 starts of one phase count and pre-bias:
400 kHz and 1 MHz, skipping on and off, 5 A and 30 A per phase and 10.8 V and
13.2 V, with a resistive load that draws the per-phase current at Vref. Every
start prints its peak output, its peak phase current and its settling time.
A start passes when all the conditions below hold.

==========================================  ==============================================
Check                                       Limit
==========================================  ==============================================
Peak output                                 at most 10 mV over the larger of the setpoint
                                            and the pre-bias
Phase current in diode emulation            no phase below -1 A while Vout is above its
                                            target
Output after emulation is released with     within 10 mV of the target
skipping off
Truncations and causes during soft start    none
Phase current                               below the 60 A limit written to every phase
Settling and static accuracy                within 3 mV for 50 us by 1 ms, then mean
                                            error within 0.5 mV over 200 us
==========================================  ==============================================

The sink check applies only while diode emulation is on (soft start, and
skip mode). In forced conduction at light load the valley current of a phase
is negative in normal operation. At 5 A on one phase at 400 kHz and 12 V the
ripple is about 17.6 A peak to peak, so the valley lies near -3.8 A. Once
emulation is released with skipping off, the test therefore bounds the
output instead of the current.

Every start programs SS_STEP by the rule of section 5.5 of the Block
Specification. The open ramp raises the output by VREF x SS_STEP / 65536 at
every error sample, so at a 10 MHz ADC the charge current of the 4 mF output
capacitance is 0.458 A per unit of SS_STEP (29.3 A at the reset value 64).
That current and the load, with half the ripple of each phase at Vref, must
stay below the 60 A limit of the N phases that start:

``SS_STEP x 0.458 A + N x (I_ph + dI / 2) < N x 60 A``

The test takes the largest SS_STEP that meets the rule and at most 32. Above
about 43 the band of the closed-ramp end, B = max(16 x tstep, 1024), exceeds
8 mV (11.75 mV at the reset value 64), and with skipping off diode emulation
can then be released with the output more than the 10 mV limit from its
target. The values that the rule and the cap give are listed below.

======  =======  ==========  ==========================  =========  =======
Phases  P        Per phase   Half ripple (10.8, 13.2 V)  Rule       SS_STEP
======  =======  ==========  ==========================  =========  =======
1       900      30 A        8.72 A, 8.84 A              46         32
1       360      30 A        3.49 A, 3.54 A              57         32
Any     Any      5 A         3.49 A to 8.84 A            above 64   32
2, 8    Any      30 A        3.49 A to 8.84 A            above 64   32
======  =======  ==========  ==========================  =========  =======

At the reset SS_STEP of 64 every eight-phase start with skipping off missed
that limit on the merged 1.2 design: the output was 11.1 to 12.0 mV from its
target after the release from 0 V, 11.8 mV from 0.7 V and up to 26.9 mV from
0.9 V (``top_startup_8ph_*`` run once with the cap at 64). This is a
weakness of the reset value, not of the cap.

Each start loads bank 0, the bank of its phase count, with the coefficients
that the design routine of the C model gives for that phase count, period
and Vin. The Block Specification names no other set for a start.

``top_lr4_8ph_1mhz_prebias`` runs the start of LR4 alone (8 phases, 1 MHz,
13.2 V, 5 A per phase, skip mode, pre-biased at 0.7 V).

7.2 Light-load and fast-path tests
----------------------------------

The tests added for the light-load pulse rules and the slope trigger are
listed below.

==============================  ================================================  ==============================
Test                            Stimulus                                          Pass condition
==============================  ================================================  ==============================
``top_skip_two_400khz``         Two phases at 5 A each in skip mode, 400 kHz      Each phase pulses in each of
                                                                                  ten windows of 20 us
``top_skip_add_130a``           Four populated phases at 400 kHz with 10% DCR     Every phase within 3% of the
                                spread, three switching in skip mode from 5 A,    mean of four after the add
                                load raised at 1 A/us to 130 A, fourth phase      and 200 us of balancing
                                added there
``top_fp_release_*``            Eight phases at 13.2 V, 400 kHz, 800 kHz or       No fast-path entry and no OV
                                1 MHz, load line on or off, both triggers on      in 300 us after either
                                (FP_ENTRY 2560, FP_EXIT 640, FP_SLOPE 192,        release, and no entry while
                                FP_MAX_ON 2, FP_HOLDOFF 32, the smallest          the load ramps at 5 A/us and
                                SETTLE_COUNT of the frequency), OV_TH at its      waits 200 us, after which the
                                reset value (section 7.2.1). Releases 240 to      slope trigger must be armed.
                                120 A and 240 to 40 A at 1 A/ns, each from a      The step enters on the slope
                                settled 240 A, then a 40 to 200 A step at 1 A/ns  trigger within two samples,
                                                                                  and ``o_fast`` rises within 6
                                                                                  cycles of the strobe of that
                                                                                  sample. The overshoot of every
                                                                                  release is printed
``top_fp_step_*``               As ``top_fp_release_*`` with the load line off,   As ``top_fp_release_*``
                                one seed, the load brought to 40 A at 5 A/us
                                instead of the fast release, so that the step is
                                measured apart from that release
``top_edge_c_*``                Eight phases at 13.2 V, 400 kHz or 1 MHz, both    At each steady load, Vout
                                triggers on as in ``top_fp_release_*``, balance   ripple within 5 mV p-p, trims
                                at BAL_KP 1024, BAL_KI 10240, BAL_LIM 32. Load    within BAL_LIM / sqrt(2) rms
                                steady at 120 A, a step to 240 A, steady, a       and no fast-path entry. Vout
                                release to 120 A, steady, both edges at 1 A/ns    within 3 mV for 50 us by
                                                                                  300 us after each edge, no
                                                                                  fault. No entry and no OV
                                                                                  after the release, whose
                                                                                  overshoot is printed
``top_edge_e_*``                As ``top_edge_c_*`` with the level trigger off    As ``top_edge_c_*`` without
                                (FP_ENTRY 0xFFFF, FP_EXIT 0), BAL_KI 0 and        the release checks
                                BAL_LIM 64
``top_fp_exit_*``               Eight phases at 13.2 V, 1 MHz or 400 kHz, load    One entry, at which Vout lies
                                line on (0.2 mOhm), level trigger alone           below the setpoint of the
                                (FP_ENTRY 2560, FP_EXIT 1280, FP_MAX_ON 4). A     droop. The pulse ends by
                                40 to 200 A step at 1 A/ns                        FP_EXIT, with e below it,
                                                                                  before FP_MAX_ON updates
``top_rl3_prebias_*``           One phase at 13.2 V, 400 kHz or 1 MHz, skipping   Soft start done before
                                off, a resistive load of 1 A at Vref, the         SS_TIMEOUT. No phase below
                                output pre-biased at 0.8 V, both fast-path        -1 A in diode emulation while
                                triggers on as in ``top_fp_release_*``, watched   Vout is over its target, and
                                for 300 us after soft start is done               after emulation is released
                                                                                  no phase current below the
                                                                                  normal valley (load less half
                                                                                  the ripple) by more than 1 A.
                                                                                  No fast-path entry, no OV
``top_ss_noload``               One and eight phases at 400 kHz and 12 V,         Soft start done before
                                skipping off and on, from 0 V at no load, with    SS_TIMEOUT (1638.4 us), no
                                the reset SKIP_MARGIN                             cause
``top_ramp_nobal_*``            Eight phases at 120 A, balance loop off, 1 MHz    Over each period of a ramp,
                                and 400 kHz at 12 V and 400 kHz at 13.2 V. The    the mean current of the phase
                                configured count goes from 8 to 7, then back to   within 0.25 x I0 of the mean
                                8 after 300 us, so that phase 7 ramps out and     of the linear ramp
                                in                                                (Block Specification,
                                                                                  section 8.6)
==============================  ================================================  ==============================

At 0.2 mOhm, section 5.10 of the Block Specification bounds the droop-filter
time constant by RLL x S x T / 1 mV, where S is the sum of the sampled
excursion of one fast-path pulse: 195 us at 400 kHz, 157.5 us at 800 kHz and
150 us at 1 MHz. At both ends of the range the recommended LL_K is the
smallest that meets it, 7 at 400 kHz (320 us) and 8 at 1 MHz (256 us), so the
lines at the recommended LL_K (``top_fp_release_400khz_ll1_k7_*``,
``top_fp_release_1mhz_ll1_k8_*``) are also the lines at the smallest setting.
``top_fp_release_800khz_ll1_k7`` runs P = 450, where LL_K 7 gives 160 us
against a bound of 157.5 us, the closest that a power of two comes to the
stated minimum in the range. The lines with the load line on and LL_K 0
(``top_fp_release_*_ll1_1`` to ``_4``) run below that minimum and are kept
as known issues.

The ramps of ``top_ramp_nobal_*`` are measured in whole periods P from the
phase's first period start in RAMP_OUT or RAMP_IN, with the per-period mean
of its current from the plant. For the ramp out, I0 is the mean over its last
period before that start and the linear ramp falls to zero over 8 periods.
For the ramp in, I0 is the mean per-phase current of the eight phases over
the eighth period and the linear ramp rises from zero over 7 periods.

Every fast-path entry in a release or step window is printed with the four
updates before it and two after it, giving e, the droop, the setpoint, Vout,
the total phase current and the load current. The summary line of a window
gives Vout against the setpoint of the loop and against the load line at the
load current, so that an entry that the droop makes can be told from a real
undershoot.

7.2.1 Release overshoot and OV threshold
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A release leaves the inductors carrying more current than the load. While
each phase discharges with a mean voltage V_L across it, the total current
falls at N x V_L / L, and the excess charge of a release of dI is
dI^2 L / (2 N V_L), less dI x t / 2 for a load edge of duration t. With the
plant (L = 100 nH per phase, C = 4 mF, ESR 0.1 mOhm, N = 8) and every phase held
LOW at once, V_L is Vout, the total current falls at 60 A/us and a 200 A
release at 1 A/ns leaves 313 uC, or 78 mV on C. The ESR adds about 1 mV at the
peak.

With the short-pulse carry in forced conduction (Block Specification, section
9.9) an on-count below MIN_ON is carried and the period stays LOW, so the
duty can reach zero and every phase is held LOW once the loop has cut its
on-counts. The first sample after the edge reaches the on-counts only after
up to 0.2 us (sample interval, duty latency and on-count lead), and a period
that starts in that time keeps the on-count of the full load. ``model_ref``
runs the plant at a fixed, dithered on-count that holds 240 A at Vin =
13.2 V and then drops every on-count of a later period start to zero, at once
or 0.2 us after the edge. For comparison it also drops them to MIN_ON
(11 counts), the floor of release 1.1. It gives the peaks below, above Vref.

=========  ==========  =========  =======  =============  =======  =============
Frequency  Load line   Release    All LOW  All LOW after  MIN_ON   MIN_ON after
                                  (mV)     0.2 us (mV)    (mV)     0.2 us (mV)
=========  ==========  =========  =======  =============  =======  =============
400 kHz    off         to 120 A   26.2     35.2           33.9     42.6
400 kHz    off         to 40 A    70.6     84.5           89.3     102.5
400 kHz    on          to 120 A   -19.6    -10.8          -11.2    -2.7
400 kHz    on          to 40 A    26.9     40.6           47.7     60.5
1 MHz      off         to 120 A   27.8     35.0           56.6     63.0
1 MHz      off         to 40 A    73.1     84.3           139.4    148.1
1 MHz      on          to 120 A   -19.3    -12.1          14.1     20.4
1 MHz      on          to 40 A    28.2     39.4           103.7    112.0
=========  ==========  =========  =======  =============  =======  =============

With every phase LOW at once the plant lies below the 78 mV of the linear
estimate, because V_L rises with Vout and with the DCR drop, and the 0.2 us
at the full-load on-count add 7 to 14 mV. With the load line on, the output starts 48 mV below
Vref at 240 A. The MIN_ON columns agree within 3.5 mV with the figures from
which release 1.1 raised OV_TH to between 125 mV and 170 mV over the 240 to
40 A release. With the carry the largest peak, 84.5 mV, lies 15.5 mV below
the reset OV threshold (OV_TH 200, 100 mV, OV_COUNT 4), so every release line
now runs at the reset threshold, and ``model_ref`` fails if a peak of the
second column reaches it. A line that trips OV at the reset threshold is
therefore a failure of the controller, which then sits more than 15 mV above
what the plant allows.

7.3 Overcurrent strobe count
----------------------------

``top_imon_same_cycle`` sets the limit of phase 7 at its own average, so
whether a strobe lands over the limit depends on where the plant samples the
ripple, which the noise and the slot bias correction move. The expected
number of truncations is therefore the number of strobes whose plant sample
is over the limit while the phase has been HIGH for MIN_ON, and every one of
them must end the pulse within 5 cycles. At least one such strobe must occur.

8 Coverage
==========

8.1 Measurement
---------------

The simulator counts no coverage, so coverage is measured in Verilator 5.052.
``make test-verilator`` and ``make coverage`` share one build per testbench
of the test list, made with line, branch and user coverage on and with the
testbench files left out of line and branch coverage. Verilator skips a
build whose sources and options have not changed. ``make coverage`` runs
every line of the list from those builds and merges the data of the runs
that pass. A run that fails is left out of the figures, because nothing it
reached was shown to work, so a known issue lowers the figures instead of
failing the step.

Lines and branches are counted per source position of ``rtl/*.sv`` and
merged over instances, parameter sets and runs. A line is a source line
inside a block that Verilator counts, and it is hit when one of those blocks
ran. A branch is one arm of an ``if``, ``else``, ``case`` item or
conditional operator, an implied ``else`` included, and it is hit when that
arm ran. The report also gives the share of Verilator's own points that were
hit, before exclusions.

The top-level bench is built without inlining its functions and tasks. With
the nested test tasks inlined, one file of its model alone compiled for more
than 15 minutes, against about one minute for the whole build without.
Its check counts differ slightly from those of the simulator, because one
seed does not give the same stimulus in both simulators. Every line passes
in both with the same known issues.

8.2 Goals
---------

The coverage step passes when all the conditions below hold.

* Every run of the test list passes or is a known issue, and every passing
  run of a testbench leaves its data file.
* At least 90% of the lines and 90% of the branches of ``rtl/*.sv`` are hit,
  after exclusions.
* Every cover point named in this plan is hit, and every cover point of the
  testbenches is named in this plan. A ``cover property`` is hit when it
  matched at least once, and a covergroup coverpoint when each of its bins
  was sampled at least once.

The step fails when a run, a data file, an RTL module, an exclusion's line
or a section of the report is missing, or when a line of the data cannot be
parsed.

8.3 Cover Points
----------------

The cover points of the top-level testbench are ``cover property``
statements and covergroups in ``dv/tb/mrm_cover.sv``, which is bound into
``mrm_top``. The compensator bench holds ``c_duty_clamp_high``,
``c_duty_clamp_low``, ``c_integ_freeze``, ``c_p_saturated`` and
``c_integ_saturated``, because the closed loop against the plant never
drives the duty into its limits. The phase-control bench holds
``c_ramp_in_to_out``, ``c_hold_in_ramp`` and ``c_wake_saturated``.
Verilator counts, under ``--coverage-user``, the matches of cover properties
on a boolean expression (with ``$past``, ``$rose`` and ``$fell``) and the
bins of covergroups with plain crosses, so every cover point is written in
one of those forms.

8.4 Exclusions
--------------

Exclusions are listed in ``dv/coverage/exclusions.txt``, each by file and
line range, the text of one line, a pattern or a region, with its reason. An
entry whose line or text is no longer found fails the step. A line that is merely not
hit is never excluded. The report of the coverage step gives, for every
entry, the count of excluded branch points that were hit anyway. The
entries fall into the groups below.

========================  ==================================  ====================================
Group                     Entries                             Reason
========================  ==================================  ====================================
Never synthesized         Every ``ifndef SYNTHESIS``          Assertions and their helpers, and a
                          section, ``cfg_reset_value``        constant function evaluated once at
                                                              elaboration
Arms ending in a return   ``sat_u`` and ``round_half`` in     Verilator 5.052 counts such an arm
                          the compensator, ``section_of`` in  only after its return, so it never
                          the register file                   counts. The saturating arms are
                                                              cover points of the compensator
                                                              bench, and the other arms run in
                                                              every update or read
Unreachable               Divider state recovery, full-case   No input of the block reaches them,
                          default of the read sections,       for the reason given in each entry
                          balance error below its minimum,
                          EST_K below 6
========================  ==================================  ====================================

8.5 Results
-----------

The figures below were measured by ``make coverage`` with the exclusions
applied, on the release 1.2.1 RTL. Lines and branches are counted once per source
position.

==============================  ==============  =======
Figure                          Hit             Share
==============================  ==============  =======
Lines                           2776 of 2786    99.6%
Branches                        1203 of 1217    98.8%
Cover points                    76 of 76        100.0%
==============================  ==============  =======

Of Verilator's own line and branch points in ``rtl/``, both blocks
included, 1848 of 1883 (98.1%) were hit before exclusions on the release
1.1 RTL, and that count was not taken again. The runs of the
tests listed as known issues in the README fail, so their data is left out
of the figures above.

8.6 Branches Not Reached
------------------------

The 14 branches below are not hit by the test list and are not excluded.
Except for the timer, no test was found to reach them, and whether each can
be reached was not examined one by one.

==============================  ================================================
File and line                   Branch
==============================  ================================================
``mrm_comp.sv`` 256             Saturation of the error sum at its limit
``mrm_comp.sv`` 314             SS_STEP of zero taken as one
``mrm_comp_start.sv`` 60, 62    Clamp of the preset error above E_MAX and below
                                E_MIN
``mrm_comp_start.sv`` 118       SS_STEP of zero taken as one in the ramp
``mrm_comp_start.sv`` 276       Clamp of the starting target at E_MAX
``mrm_comp_start.sv`` 311       tstep of zero taken as one
``mrm_comp_start.sv`` 360       Clamp of the sharing quotient of the output-rule
                                margin at its largest value
``mrm_dpwm.sv`` 604, 606        Saturation of the slot bias accumulator
``mrm_phase_ctrl.sv`` 55        Saturation of a 32-bit tick timer, after 2^32
                                ticks (11.9 s), far beyond any test
``mrm_pkg.sv`` 251              Reciprocal table entry of one phase
``mrm_protect.sv`` 226          OV threshold clamped to its ceiling
``mrm_regfile_cfg.sv`` 226      Decode of the OC limit block in the write path
==============================  ================================================
