..
   ==========================================================================
   design_review.rst : faults found in the plan and where they are covered
   ==========================================================================

=============================
Marmolada-VRM Design Review
=============================

1 Scope
=======

The plan was reviewed against the requirements by reviewers who had no part in
it. Each fault below was shown with a concrete case, and the Block
Specification carries its fix. A second reading of the plan added the cases
marked R. The last column names the test or run that covers the case, as a
name in the test list (``make test``) or a make target. A case whose test does
not exist yet, or fails, is also listed under known issues in the README.

2 Findings
==========

The findings, their severity, the fix and the covering test are listed below.

=====  ===========================================================  ========  ===========================================================  ==================================
No.    Failing case                                                 Severity  Fix                                                          Covered by
=====  ===========================================================  ========  ===========================================================  ==================================
DR1    A fast path on the raw error fires forever with the load     high      The fast path compares e, the error plus the droop, and is   ``top_ll_high_load_*``,
       line on at high load, and fires at once in soft start,                 blanked until the loop closes                                ``top_loop_fixed_*``
       driving every phase into overcurrent
DR2    A shed phase in ramp-out cannot turn back, and a re-add      high      RAMP_OUT turns back to RAMP_IN. After the enable falls the   ``phase_ctrl``,
       right after the enable falls measures a one-tick wake from             phase waits for ready low and OFF_MIN. Wake latency is       ``top_hint_rampout``
       a stale ready                                                          measured to the low-to-high edge of ready
DR3    A hint time below its lead wraps in 48 bits and never        high      Signed 48-bit time differences. Hints already past fire at   ``hint_sched``,
       fires, and the time base wrap reverses the sort                        once. Pushes over 2^46 ahead are refused. The time base      ``top_hint_wrap``, ``top_hint_edge``
                                                                              can be loaded while the table is empty
DR4    A hint marked acted at fire time misses T after a slower     medium    The outcome is decided at T unless already late at fire      ``hint_sched``,
       frequency or a re-rank                                                                                                              ``top_hint_late``
DR5    A full event log drops the outcomes of hints                 medium    One reserved log entry per live hint. Only RELEASED and      ``hint_sched``,
                                                                              CANCEL_MISS can be dropped, and are counted                  ``top_hint_log``
DR6    Pulse skipping never engages because LOW for the whole off   medium    Skip mode drives LOW only until the zero cross, then TRI     ``dpwm``,
       time forces continuous conduction                                                                                                   ``top_light_skip_*``
DR7    Writing the active bank word by word runs an unstable mixed  medium    Shadow set and one commit at an update boundary, bumpless    ``comp``,
       set of coefficients                                                    on the active bank. P saturates                              ``top_coef_commit_*``
DR8    IMON at 10 MS/s cannot end the pulse that crossed the limit  high      IMON at up to 45 MS/s per phase and the compare within 5     ``protect``, ``dpwm``,
       at 1 MHz                                                               cycles of the strobe                                         ``top_overload_1mhz``,
                                                                                                                                           ``top_overload_400khz``
DR9    A balance loop on measured currents cannot remove a gain     high      Gain error and offset are injected before calibration, and   ``top_sharing_120``,
       error left after calibration                                           the testbench calibrates through the registers               ``top_sharing_240``
R1     The fast path drives a truncated phase HIGH again after      high      Truncation wins over the override for the rest of the        ``dpwm``,
       every minimum off time, so the current climbs past the                 period, and a period that starts with the phase over its     ``top_fast_path_oc``
       limit                                                                  limit is skipped
R2     Open-loop soft start sinks a pre-charged output through the  high      Soft start always uses diode emulation and skips every       ``top_precharge_start``,
       low-side switches, and overcharges a lightly loaded output             pulse while the error sample shows Vout at or above Vref.    ``top_skip_soft_start``
       in discontinuous conduction                                            The drift after the loop closes in discontinuous             (fails, known issue)
                                                                              conduction is still open (README, known issues)
R3     Rounding of the sharing target biases every trim the same    medium    The mean of the accumulators of the ON phases is removed at  ``phase_balance``
       way, so the trims drift together to their limit                        every balance update
R4     The bank change rule loads the whole output into the         high      Each bank holds its DC gain g. The change sets both P        ``comp``,
       integrator and rebuilds P, counting the proportional term              values to g x e, the error history to e, and the integrator  ``top_bank_steady_error``
       twice when the error is not zero                                       to u - g x e
R5     One shared calibration multiplier cannot meet the            high      Overcurrent is compared on the raw code against a per-phase  ``protect``,
       overcurrent latency when all eight channels strobe                     raw limit, one comparator per phase                          ``top_imon_same_cycle``
       together
=====  ===========================================================  ========  ===========================================================  ==================================
