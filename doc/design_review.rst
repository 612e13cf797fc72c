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
       low-side switches, and overcharges a lightly loaded output             pulse while the output is at or above its target. The        ``top_skip_soft_start``
       in discontinuous conduction                                            closed-ramp soft start of section 3 removed the drift
R3     Rounding of the sharing target biases every trim the same    medium    The mean of the accumulators of the ON phases is removed at  ``phase_balance``
       way, so the trims drift together to their limit                        every balance update
R4     The bank change rule loads the whole output into the         high      Each bank holds its DC gain g. The change sets both P        ``comp``,
       integrator and rebuilds P, counting the proportional term              values to g x e, the error history to e, and the integrator  ``top_bank_steady_error``
       twice when the error is not zero                                       to u - g x e
R5     One shared calibration multiplier cannot meet the            high      Overcurrent is compared on the raw code against a per-phase  ``protect``,
       overcurrent latency when all eight channels strobe                     raw limit, one comparator per phase                          ``top_imon_same_cycle``
       together
=====  ===========================================================  ========  ===========================================================  ==================================

3 Revised Start-up, Anti-windup and DPWM
========================================

The soft start, the anti-windup in current limit, the integrator precision
and the slot bias correction of the DPWM were revised after the block was
built. Each revised section of the Block Specification was read against the
requirements by a reviewer who had no part in it, the compensator section in
two rounds. SR1 to SR5 are the faults found in the revised plan, SR6 to SR18
those found in the specification, DP1 to DP3 those in the slot bias
correction (the lower-severity findings of that review are folded into its
rows), and R6 a rule that the random mode-change test found undefined. Some
covering tests still fail for one- and two-phase starts. Their figures are
listed under known issues in the README.

The findings, their severity, the fix and the covering test are listed below.

=====  ===========================================================  ========  ===========================================================  ==================================
No.    Failing case                                                 Severity  Fix                                                          Covered by
=====  ===========================================================  ========  ===========================================================  ==================================
SR1    A pre-biased output inside the window closes the loop        high      Below Vref the hand-over preset takes the larger of the      ``top_startup_*_0v7``,
       before the ramp has built any duty, so a preset that                   ramp's u and the u of the measured output (D = Vout / Vin),  ``model_ref``
       continues the applied duty gives D = 0 and the output                  from the raw sample and the VREF reciprocal
       collapses under load
SR2    With skipping off, diode emulation ends while the duty is a  high      A second preset at the end of the closed ramp raises u to    ``top_startup_*``,
       discontinuous-conduction duty, and the output sags                     the measured output when skipping is off                     ``model_ref``
SR3    Phases that join during an overload are bank changes that    high      A re-initialization moves I only within its freeze limits    ``top_overload_step``,
       move I past its freeze, and a join at the hand-over loads              and P takes the rest. At the hand-over the loop is not yet   ``comp``,
       an undefined u                                                         closed, so the preset stands                                 ``model_ref``
SR4    With two loop states UV trips at a 0 V start and diode       high      Five loop states. UV counts and diode emulation ends only    ``top_startup_*_0v0``,
       emulation ends at the close                                            in CLOSED                                                    ``top_fault_uv``
SR5    The truncation freeze had no defined input, so the C model   medium    Protection registers the truncation flag in the cycle a      ``top_ovl_recovery_*``,
       could not match                                                        sample is accepted                                           ``comp``,
                                                                                                                                           ``model_ref``
SR6    A truncation pulse comes once per truncated period, so the   high      A per-phase truncation run flag, set by a truncation and     ``top_ovl_recovery_*``
       freeze acted on one update in 10 to 25 and the integrator              cleared by a period without one
       still wound up
SR7    A bank change carried the transient of P into I, past the    high      Same fix as SR3                                              ``comp``,
       fast-path and clamp freezes                                                                                                         ``model_ref``
SR8    Under current limit the closed ramp ended with the output    high      The target holds while the output lags it by more than a     ``top_startup_*``,
       far below its target, and UV and the fast path armed                   band or a phase is limited, and the ramp ends only with the  ``top_skip_soft_start``
                                                                              output inside the band
SR9    A 0.9 V pre-bias latches OV before the start                 high      OV restarts in OFF and uses the pre-bias level plus 10 mV,   ``top_startup_*_0v9``,
                                                                              capped at 510, until CLOSED                                  ``protect``
SR10   A pre-bias above Vref under heavy load reaches the setpoint  medium    Hand-over at the first sample inside the window, with the    ``top_startup_8ph_0v9``
       with no inductor current                                               continuing-duty preset above Vref, so the loop builds
                                                                              current on the way down
SR11   A short rail stop left stale state and a non-zero duty       medium    An interrupted update gives D = 0 and writes nothing, and    ``comp``,
                                                                              OFF clears the state even after the loop has moved to WAIT   ``model_ref``,
                                                                                                                                           ``top_rail_sample``
SR12   Phases in WAIT and OFF drove LOW and sank a pre-biased       medium    Diode emulation in every state but CLOSED                    ``top_startup_*_0v9``,
       output                                                                                                                              ``dpwm``
SR13   VREF written during soft start, and a preset from the        medium    The hand-over needs a valid reciprocal, VREF must not        ``model_ref``
       filtered error that lags the sample                                    change in soft start, and the presets take the raw sample
SR14   Soft start could hang (SS_STEP zero, a target that holds     medium    SS_STEP zero acts as one, tstep is at least one, and the     ``model_ref``,
       forever, an output held above the window)                              rail cause SS_TIMEOUT stops a soft start that does not end   ``protect``
                                                                              in time
SR15   With DUTY_MIN zero the integrator never froze low, so it     medium    An update is low when onepu is zero or less or, in skip      ``top_random_11``,
       wound down at no load in skip mode                                     mode, when every pulse would be skipped                      ``top_random_12``,
                                                                                                                                           ``top_light_skip_*``
SR16   A truncation freeze on any phase held the integrator while   medium    T is set only when every full-weight phase is limited        ``top_count_change_oc``
       one phase sat at a low limit and the others could take the
       load
SR17   The precision bound did not hold for every coefficient set   low       The bound is stated for the recursion's impulse-response     ``comp``
                                                                              sum, and the comp bench measures u and D against the twin
SR18   The 1 A sink limit cannot hold in forced conduction at       low       The limit applies to an output held above its target, with   ``top_startup_*``
       light load                                                             diode emulation in soft start
DP1    A phase that misses its period start integrates the slot     high      The integration of a phase holds from an offset that starts  ``dpwm``
       bias error with nothing to close the loop and winds up                 no period until its next period start
DP2    The slot bias correction shifted the common duty for up to   medium    Only the difference from the mean of the switching slots is  ``dpwm``,
       a period after each duty step                                          integrated                                                   ``top_spread_nobal``
DP3    Stale latched duties after the fast path, after a clear and  medium    The integration holds in each case until the phase's next    ``dpwm``,
       in ramp-in or ramp-out wound the correction                            period start, and in RAMP_IN and RAMP_OUT                    ``top_hint_rampout``
R6     A count that a hint kept above N_CFG fell one phase a        medium    The count falls to the configured limit at once, and the     ``top_random_2``,
       DWELL, and N_MIN above the usable count had no defined                 usable count bounds N_MIN                                    ``top_random_4``,
       outcome                                                                                                                             ``top_random_1``
=====  ===========================================================  ========  ===========================================================  ==================================

4 Light-Load Pulse Rules and Slope Trigger
==========================================

After release 1.0 the DCM pulse rules and the slope trigger of the fast path
were revised and reviewed again, because the built block ratcheted one phase
to 63 A on minimum pulses, overshot up to 31 mV after a pre-biased start in
skip mode and cycled the fast path after a load release. The findings of that
review are listed below. The carry replaces the skip-mode case of the low flag
of SR15, and the start-up tests now apply the sink limit of SR18 only in diode
emulation and bound the output instead once emulation is released.

=====  ===========================================================  ========  ===========================================================  ==================================
No.    Failing case                                                 Severity  Fix                                                          Covered by
=====  ===========================================================  ========  ===========================================================  ==================================
LR1    Read with the port's sign (Vout minus Vref), the slope       medium    e is positive when the output is low, as the Block           ``top_fp_step_*``,
       trigger would arm only above the setpoint and stay off in              Specification states. The block already used that sign       ``top_fp_release_*``,
       every real undershoot                                                                                                               ``comp``, ``model_ref``
LR2    After a 240 A to 120 A release the output falls about 2.7    high      The slope is the first difference of the raw error sample,   ``top_fp_release_*``,
       LSB per sample through the setpoint, the slope trigger                 armed only after e has stayed inside SETTLE_BAND for         ``top_edge_c_*``,
       fires there and all phases HIGH add 180 A in 200 ns, so the            SETTLE_COUNT updates. A sample outside the band disarms it.  ``top_edge_e_*``, ``comp``,
       path cycles. Droop steps add to the first difference with              The level trigger stays armed                                ``model_ref``
       the load line on
LR3    In skip mode a phase added at 130 A (4 phases, 400 kHz) had  high      The output rule applies only while every switching phase     ``top_skip_add_130a``,
       been TRI, counted as DCM, and was skipped at its slot by               ended its previous period in DCM, with SKIP_MARGIN of at     ``top_skip_two_400khz``,
       the ripple of the others, which carried 43 A each. Two                 least one LSB. RAMP_IN phases are exempt, and a skipped      ``dpwm``, ``model_ref``
       phases at 5 A each lock out the same way                               phase holds its balance integrator for that period
LR4    The output rule and the carry met in one period in no        medium    A skip on the output rule clears the carry. A carry that     ``top_lr4_8ph_1mhz_prebias``,
       defined order, and a carried pulse of the whole collected              reaches MIN_ON fires a pulse of exactly MIN_ON and keeps     ``model_ref``, ``dpwm``
       width (48 counts, 8 phases, 1 MHz) delivered about 39 mV,              the remainder. The carry clears at the release of
       because the DCM charge of a pulse grows with its width                 emulation, removal of the phase and rail off, and the C
       squared                                                                model carries it bit for bit
=====  ===========================================================  ========  ===========================================================  ==================================

The built rule biased the regulated output at light load in skip mode, as
the known issues of the README give. A revision that confined the output rule
to the closed ramp was written into sections 5.5 and 9.9 and read against the
requirements by a reviewer with no part in it before any RTL was changed. The
reviewer showed the faults below, so the revision was not adopted. The rule
stays as reviewed, with a SKIP_MARGIN reset value of two ADC codes, which
removes the bias at 8 phases and 5 A per phase but not at light load.

=====  ===========================================================  ========  ===========================================================  ==================================
No.    Failing case                                                 Severity  Fix                                                          Covered by
=====  ===========================================================  ========  ===========================================================  ==================================
LR5    With the rule only on the closed ramp, a soft start in skip  medium    Revision not adopted. The rule keeps acting in CLOSED in     ``top_startup_8ph_*``,
       mode at 400 kHz and 5 A per phase hands over to CLOSED                 skip mode. A margin above the ripple and noise was proposed  ``top_lr4_8ph_1mhz_prebias``
       while the integrator still holds the preset of continuous              instead, and two codes were adopted
       conduction, and 8 phases then deliver about 8.8 A each
       against 5 A, the output rising at about 7.6 mV/us with
       nothing to bound it but the loop
LR6    With the rule only on the closed ramp, SKIP_EN written from  medium    Revision not adopted, for the reason of LR5                  ``top_random_*``
       0 to 1 in CLOSED at 40 A on 8 phases starts diode emulation
       at the duty of continuous conduction, and the output rises
       at about 7.6 mV/us
=====  ===========================================================  ========  ===========================================================  ==================================

5 Droop-Response and Power-Capping Controller
=============================================

The plan of the DPC was reviewed against the requirements, before its RTL, by
a reviewer who had no part in it. PC1 to PC5 are its findings, and the DPC
Block Specification carries their fixes. PC6 was found while the DPC
reference model was written from the specification: a latency that the plan
stated cannot be met by the pattern it chose. The covering tests are DPC lines
of the test list, described in the DPC Test Plan.

The findings, their severity, the fix and the covering test are listed below.

=====  ===========================================================  ========  ===========================================================  ==================================
No.    Failing case                                                 Severity  Fix                                                          Covered by
=====  ===========================================================  ========  ===========================================================  ==================================
PC1    Per-cluster sigma-delta accumulators lose their stagger:     high      Enables come from one shared free-running counter, cluster   ``dpc_dp1``,
       after class 0 sits at level 64 and class 1 at 0 for T                  c enabled when (bitrev8(n) + c x 256 / NC) mod 256 >= L,     ``dpc_unit_throttle``,
       cycles (T = 2 mod 4), a common level of 192 enables 8, 8,              with no per-cluster state                                    ``dpc_random_*``
       0, 0 clusters per cycle, a 90 MHz current train
PC2    Writing the enable to 0 while a severity-3 droop holds       high      Disable drains the applied levels through hold and release   ``dpc_drain``
       every cluster at 256 dropped every level to 0 in one                   with the droop path armed, and the block is fail-open only
       cycle, with the droop path already off                                 once every level is 0. Reset alone is an immediate
                                                                              fail-open
PC3    A write of the averaging exponent rescaled the average by    high      Averages keep a fixed 20 fraction bits, so k changes only    ``dpc_dp3``,
       2^dk: from 12 to 16 the long average read 5 W instead of               the time constant                                            ``dpc_unit_cap``
       80 W and left the load uncapped for about 93 ms
PC4    The class mapping in per-cluster levels had a dead zone      high      The demand counts cluster-levels, class c spans n x CEIL,    ``dpc_dp4``,
       for every empty class and a loop gain that varied 16:1                 its share is split as q or q + 1 with q from a 1/n table on  ``dpc_unit_cap``,
       with class size, and moving 8 clusters into class 0 at D               the shared multiplier, and spans and DMAX are adopted at     ``dpc_model_ref``
       = 300 stopped all 16 clusters at once                                  the next update
PC5    A 32-bit blocked-cycle counter saturates after 11.9 s of     medium    A 64-bit modular counter read through a high-word snapshot   ``dpc_dp5``,
       full block, so a monitor reading once a second sees zero               at the low-word read                                         ``dpc_snapshot``
       throttling on a cluster still stopped
PC6    The plan promised the first blocked cycle within 512 / L     low       The specification states 768 / L, the bound over every       ``dpc_unit_throttle``,
       cycles of a level change. A run of L codes in bit-reversed             level and cluster offset (at most 2.8 x 256 / L), and the    ``dpc_droop_latency``
       order can straddle aligned blocks, so cluster 1 at L = 37              level-256 latency of three edges is unchanged
       to 45 waits up to 14 cycles where 512 / L is 11.4 to 13.8
=====  ===========================================================  ========  ===========================================================  ==================================

6 Release, Droop Filter and Output Rule
=======================================

After release 1.1 the plan was revised again, because the built block came
back 20 mV low after a 240 to 120 A release at 1 MHz and tripped OV on the
pulse of the fast path, entered the fast path 37 to 47 times after a release
with the load line on, and biased the output by 0.5 to 0.75 mV in skip mode.
The revisions carry short on-counts in forced conduction as well, pass the
droop current through a low-pass filter, take the output-rule flag from a
signal that does not follow ripple and noise and end the closed ramp on that
flag, and move only the DC part of P at a bank change. One reviewer with no
part in them read the requirements and the revised plan. The findings are
listed below. Sections 7 to 9 give the findings of the review of the revised
Block Specification sections that followed, before their RTL.

=====  ===========================================================  ========  ===========================================================  ==================================
No.    Failing case                                                 Severity  Fix                                                          Covered by
=====  ===========================================================  ========  ===========================================================  ==================================
RL1    Read with the port's sign (Vout minus Vref), the plan's      low       e is the setpoint minus the output, the setpoint being Vref  ``top_static_acc_4`` to ``_8``
       "error sample plus the droop" moves the output 40 mV the               less the droop, as the Block Specification already stated    (load line on, 200 and 240 A),
       wrong way at 200 A, and the fast-path exit fires at once                                                                            ``top_fp_exit_400khz_ll1``,
                                                                                                                                           ``top_fp_exit_1mhz_ll1``
RL2    Setting P's history to g x e at a bank change froze the      medium    The P and e histories are kept, both P taps move by          ``comp`` (changes 0 to 10 updates
       transient part of P into the integrator: a lead of b0 = 3g             (g_new - g_old) x e[n] and the integrator by the opposite    after a step, every bank pair),
       and b1 = -2g with a change one update after a step of 20               amount within its freeze rules, and a change to the same g   ``model_ref``, ``top_bank_*``
       codes kept 40g too much in u, about 15 mV for tens of us               moves nothing
RL3    A closed ramp that ends in a bounded time whatever the       high      The closed ramp ends at the first update, after its target   ``top_rl3_prebias_400khz``,
       output hands an output 50 mV above its setpoint at 1 A to              reached the setpoint, whose output-rule flag is clear, and   ``top_rl3_prebias_1mhz``,
       forced conduction, which sinks 140 to 200 uC through one               an output above the margin waits in the closed ramp while    ``top_ss_noload``,
       phase and rings into the level trigger                                 the load discharges it                                       ``comp_flag``
RL4    LL_K of 0 stays legal with the load line and the fast path   low       The Block Specification gives the smallest filter time       ``top_fp_release_400khz_ll1_k7_*``,
       on, the setting measured to cycle: one fast-path pulse                 constant for the fast path with the load line on (195 us at  ``top_fp_release_1mhz_ll1_k8_*``,
       moves the total current about 270 A, a droop step of 54                0.2 mOhm) and the recommended LL_K (7 at 400 kHz, 8 at 1     ``top_fp_release_800khz_ll1_k7``,
       codes at k = 0, and k counts master periods                            MHz), which is also the smallest k that meets it             ``top_fp_release_*_ll1_[1-4]``
                                                                                                                                           (LL_K 0, probes)
=====  ===========================================================  ========  ===========================================================  ==================================

The RL3 lines and the 1 MHz load-line lines fail and are listed under known
issues in the README, with their figures.

7 Droop Filter and Bank Shift
=============================

The load-line droop filter and the bank change that shifts only the DC part
of P were specified after release 1.1 and reviewed by one reviewer with no
part in them, who read the requirements and the revised sections of the
Block Specification and the Interface Specification. The findings are listed
below.

=====  ===========================================================  ========  ===========================================================  ==================================
No.    Failing case                                                 Severity  Fix                                                          Covered by
=====  ===========================================================  ========  ===========================================================  ==================================
DB1    At 0.2 mOhm the recommended LL_K of 6 at 400 kHz and 7 at 1  medium    The bound sums the sampled excursion, 2^k >= RLL x S / 1     ``top_fp_release_*_ll1_k7_*``,
       MHz moved the droop by 1.21 mV and 1.15 mV for one fast-               mV, which needs 195 us at 400 kHz and 150 us at 1 MHz, and   ``top_fp_release_*_ll1_k8_*``,
       path pulse, past the 1 mV of the settle band, because the              the recommended LL_K is 7 at 400 kHz and 8 at 1 MHz          ``comp``
       bound counted the pulse by its charge while the filter sees
       it as samples, the first at the full 270 A
DB2    A shadow write after COEF_COMMIT and before the boundary     medium    A commit takes all seven shadow values in the cycle of its   ``comp``
       left open whether the committed bank, and the g of the                 write, and later shadow writes change only the shadow set
       shift, took the shadow set of the commit or of the boundary
DB3    A BANK_MAP write that changes the bank of the present count  medium    The phase manager raises a bank change for it, as for a      Phase-manager assertion
       had no stated rule, so the coefficients could change mid-              count change, and the shift follows at the boundary          ``a_bank_change`` in every
       update with no shift                                                                                                                top-level run. No directed test
                                                                                                                                           writes BANK_MAP while closed
DB4    A bank change during the hand-over update could leave P at   low       Only closed updates read the coefficients, and the hand-     ``comp``
       the old bank's DC part under the new bank                              over preset sets P and both histories to zero, so no DC
                                                                              part remains to shift
DB5    DUTY_MIN above DUTY_MAX makes an update both high and low,   low       None. The clamp order (DUTY_MAX wins) and both flags are     ``comp``
       and the clamp order was not in the reviewed text                       defined bit for bit, and the shift is then withheld in both
                                                                              directions
=====  ===========================================================  ========  ===========================================================  ==================================

8 DPWM Carry and Phase Ramps
============================

The short-pulse carry in forced conduction and the ramp step that moves the
current of a joining or leaving phase were specified after release 1.1 and
reviewed by one reviewer with no part in them, who read the requirements and
the revised sections of the Block Specification. The findings are listed
below.

=====  ===========================================================  ========  ===========================================================  ==================================
No.    Failing case                                                 Severity  Fix                                                          Covered by
=====  ===========================================================  ========  ===========================================================  ==================================
DW1    A phase that joins starts at zero current with the whole     medium    The first period start of a phase in RAMP_IN after it        ``dpwm``, ``top_ramp_nobal_*``,
       on-count, so its mean stays half a ripple above the linear             joined takes half of Dp x P, so its ripple starts centred    ``top_bank_switch_*``
       ramp (17.6 A of ripple at 400 kHz) and ends past its share.            on zero. The target is stated for continuous conduction
       At 400 kHz the target failed for every share below 50 A
DW2    A phase that joins in slot 0 has its first on-count          low       A phase takes its own step whenever it is in the switching   ``dpwm``, ``top_ramp_nobal_*``
       computed before the wrap, outside the switching set of the             set of the phase manager. Only the counts behind the step
       master period, so it took six ramp steps instead of seven              of the ON phases use the master period's set
DW3    The on-count inputs were bounded in age but not timed, so a  medium    A turn counter names the phase whose inputs are taken, and   ``dpwm``
       model could take another duty than the design, and the                 a start in cycle s uses those of the latest turn at or
       slot bias integrators, which are exact per cycle, would                before s - 4. Balance trims change 26 cycles after the
       then differ for good                                                   sharing quotient
DW4    A period held by the overcurrent hold seemed to release the  low       None. The DPWM already pulses the truncated flag for a       ``dpwm``, ``protect``
       truncation freeze of the integrator                                    period skipped for overcurrent, and the Block
                                                                              Specification now says so where the freeze is defined
DW5    With DUTY_MAX above (P - MIN_OFF) / P the on-count limit     low       The Block Specification states the bound that the settings   Not covered by a test
       binds without a high flag, and the integrator winds up                 must keep. No register check was added
DW6    MIN_ON + MIN_OFF above the period gives pulses that break    low       The Block Specification states that the sum must not         Not covered by a test
       the minimum on time or the on-count limit                              exceed the smallest period, and what happens if it does
=====  ===========================================================  ========  ===========================================================  ==================================

9 Output-Rule Flag and Closed-Ramp End
======================================

The output-rule flag taken from a window mean of e against a margin that
follows the load pulse, the end of the closed ramp on that flag, and the
findings on the second preset were specified after release 1.1 and reviewed by
one reviewer with no part in them, who read the requirements and the revised
sections of the Block Specification and the Interface Specification. The
findings are listed below.

=====  ===========================================================  ========  ===========================================================  ==================================
No.    Failing case                                                 Severity  Fix                                                          Covered by
=====  ===========================================================  ========  ===========================================================  ==================================
OF1    The revision of section 9.9 kept the forced-conduction row   medium    The start-up sections were rebased on the carry revision of  ``dpwm``, ``comp_flag``
       that raises short on-counts to MIN_ON, which the carry                 9.9, and only the output-rule bullet changed
       revision removes, so a model could not follow both
OF2    The register and format tables predated the droop-filter     low       The tables were rebased on that revision. SKIP_K is u8 and   ``top_regs_*``, ``comp_flag``
       revision, so a merge would drop LL_K or leave two reset                takes every value
       values for SKIP_MARGIN
OF3    The hand-over with the open ramp at its end did not require  low       None. RV is valid through SS_OPEN unless VREF is written     Not covered by a test
       RV valid, although its preset uses RV                                  during soft start, which is not allowed, and the preset
                                                                              then uses the RV last accepted
OF4    SS_TIMEOUT written below the present count never fires in    low       The count is u24 and saturates. SS_TIMEOUT must not be       ``comp`` (timeouts), a write below
       that soft start, and the width of the count was not given              written during soft start, like VREF and SS_STEP             the count is not tested
OF5    The rise figures of the flag did not state the starting      low       The figures count from an output on its target with the      ``comp_flag``
       window, so a step of one pulse at 0.3 A took 4 to 7 updates            window at zero, and give the light-load step its own figure
       against the two stated
=====  ===========================================================  ========  ===========================================================  ==================================

10 Ready-Stuck Report
=====================

After release 1.2 a stage that kept ready high after its enable fell hung the
rail: READY_STUCK was reported once per entry to OFF_WAIT, and a clear while
ready was still high returned a phase to the usable set that could never
leave OFF_WAIT. The revised section 8.2 of the Block Specification holds the
report while its condition lasts. One reviewer with no part in it read the
requirements and the first revision (RS), and a second reviewer read the
revision that answered those findings (RT), both before the RTL. The findings
are listed below.

=====  ===========================================================  ========  ===========================================================  ==================================
No.    Failing case                                                 Severity  Fix                                                          Covered by
=====  ===========================================================  ========  ===========================================================  ==================================
RS1    A report repeated once in the cycle after a clear leaves     high      The report is held in every cycle while ready stays high     ``phase_ctrl``,
       the phase usable for a cycle, which re-ranks the others,               past STUCK_TIMEOUT, so a clear meets a set and the usable    ``top_fault_stuck_clear_1`` to
       ends a wake that a hint timed and starts a ramp-out, and               set never changes                                            ``_3``
       repeated clears keep a phase from ever reaching ON
RS2    A report made whenever a phase becomes usable with ready     medium    The held report is made only in OFF_WAIT, from               ``phase_ctrl``,
       high flags a healthy stage whose other cause was cleared               STUCK_TIMEOUT ticks after the enable fell, until ready is    ``top_fault_ready_stuck``
       before its ready fell                                                  seen low
RS3    With one populated phase a clear ends the empty usable set   medium    The held report keeps the cause set, so the usable set       ``top_fault_stuck_clear_one``
       for a cycle and may restart the rail                                   stays empty and the rail stays stopped
RS4    Whether a cause that latches again after its clear raises a  medium    None needed. The interrupt is a level, so a held cause       ``top_fault_stuck_clear_1`` to
       new interrupt was not given, and a handler could be                    keeps it high until its enable in IRQ_EN is cleared, and     ``_3``
       re-entered at its own rate                                             the text says so
RS5    A phase that enters OFF_WAIT from OFF with no enable fall    high      The text states that a phase in OFF stays in OFF when it     ``phase_ctrl``
       would wait for ever under one reading                                  becomes unusable or the rail stops, as the design already
                                                                              did
RS6    A STUCK_TIMEOUT of zero, or shorter than the fall of ready,  medium    The text states that zero reports as soon as the enable has  ``phase_ctrl`` (zero), a short
       faults every shed                                                      fallen and that the value must exceed the fall time of       value is not tested
                                                                              ready. No register check was added
RS7    The first text said "those few cycles", "ready" for          low       Rewritten around the held report                             Not a behaviour
       synchronized ready, and gave the trigger twice
RT1    A held READY_STUCK cannot be cleared, so software can only   medium    None. The cause behaves as STAGE_FAULT does while its line   ``top_fault_stuck_clear_1`` to
       mask its interrupt, which also hides a second phase that               is high, PHASE_STATUS shows the synchronized ready of each   ``_3``
       sticks                                                                 phase, and the cause stays latched after ready falls until
                                                                              it is cleared, as every cause does
RT2    Whether a phase already in OFF_WAIT enters it again, and     medium    The text states that OFF_WAIT keeps its count and its        ``phase_ctrl``
       restarts its count, when it becomes unusable or the rail               record of ready seen low, as the design already did
       stops was not given, and one reading reopens the window of
       RS1
RT3    A write of STUCK_TIMEOUT during a held report had three      medium    The text states that the count saturates and is compared     Not covered by a test
       readings, one of which ends the report for ever                        with the present value in every cycle, as the design
                                                                              already did
RT4    A cleared cause of a lower-index phase that is still in      high      None in this revision. It follows the rank rule of section   Not covered by a test
       OFF_WAIT re-ranks the switching phases by index, so in                 8.1 for any cleared phase cause and is listed as a weakness
       automatic mode a healthy phase ramps out while the returned            in the README
       one wakes
RT5    Whether a clear in the first cycle with ready low wins was   low       The text states that the report is last made in that cycle,  ``phase_ctrl``,
       not given                                                              so a clear then leaves the cause set and a later one clears  ``top_fault_stuck_clear_edge``
                                                                              it
RT6    Ready that is low for one cycle and then high again lets     low       None. The fault is still reported with a latched cause,      ``top_fault_wake_timeout``
       the phase reach OFF, and the stuck stage is later reported             under WAKE_TIMEOUT, and is listed as a weakness in the
       as a wake timeout                                                      README
RT7    The lower bound of STUCK_TIMEOUT has no number and zero is   low       None beyond RS6. The fall time of ready belongs to the       Not covered by a test
       accepted                                                               power stage and is not known to the block
RT8    The first wording of the interrupt sentence was wrong when   low       Reworded                                                     Not a behaviour
       another enabled cause is set, and "never returns to the
       usable set" was too strong
=====  ===========================================================  ========  ===========================================================  ==================================

11 Duty and Reports at a Rail Stop
==================================

The duty register was written only by updates, so after a rail stop and a
restart with no error sample, phases that returned to ON in WAIT were pulsed
with the CLOSED duty from before the stop, and the u report kept the value of
an interrupted update. The revised section 5.5 of the Block Specification
holds D, the reports and the skip flag at zero in OFF, and the copy of D
that the DPWM keeps for its on-count pipeline follows it. One reviewer with no
part in it read the requirements and the first revision (RD), and a second
reviewer read the revision that answered those findings (RE), both before
the RTL. The findings are listed below.

=====  ===========================================================  ========  ===========================================================  ==================================
No.    Failing case                                                 Severity  Fix                                                          Covered by
=====  ===========================================================  ========  ===========================================================  ==================================
RD1    DUTY, COMP_U and COMP_I kept values from before the stop in  medium    D, the reported u and I and the skip flag are set to zero    ``comp``, ``top_restart_*``
       OFF, and the cycle of the clear was undecided, so a                    at the end of every OFF cycle, an interrupted update
       register check could not be written                                    reports zero, and all of them appear in the cycle of the
                                                                              duty strobe
RD2    "A restart never applies a duty from before the stop"        low       The zeroing of RD1 leaves D from before the stop only in     ``top_restart_*``
       rested on a bound on how fast a phase returns that the                 the first OFF cycle, when every enable has already fallen
       section does not give
RD3    Back-to-back accepts in WAIT seemed to starve the clear, so  medium    None needed. A sample is accepted only with no update in     ``comp``, ``top_restart_*``
       that a new soft start could begin with the ramp of the last            flight, so the clear comes at the latest at the end of that
       one                                                                    accept cycle, and the text now says that the update reads
                                                                              the cleared variables
RD4    The rest of the clear was untimed, and whether the clear     low       The text states that the clear raises no duty strobe and     ``comp``, ``top_restart_*``
       raises a duty strobe or clears the skip flag was not given             that the skip flag is low in every OFF cycle
RD5    D = 0 in WAIT was not tied to the rule of the DPWM, so       low       The text ties it to the carry rows and to skip mode outside  ``top_restart_*``
       phases ON in WAIT could sink a pre-charged output or pulse             CLOSED, so those phases stay TRI
       it
RE1    The cycle in which D and the reports take a new value was    medium    D and the reports are added to that list, and they read      ``comp``, ``top_restart_*``
       not in the list of what appears with the duty strobe, so               zero from the cycle after the first OFF cycle
       "keeps its D" and the zeroing met at one edge
RE2    "OFF holds the fast path at zero" seemed to leave a fast     medium    None needed. The fast path runs only in CLOSED, and the      Not covered by a test of a stop
       path from before the stop forcing phases in WAIT                       first paragraph now says so and speaks of clearing the loop  during the fast path
                                                                              variables
RE3    Whether an update accepted in the cycle of the clear reads   low       The text states that it does, which the ramp of a first      ``comp``, ``top_restart_*``
       the cleared variables did not follow from the stated timing            open-ramp update, taken from zero, and the later reads of
                                                                              the other variables give
RE4    "Phases ON in WAIT stay TRI" ignored the overvoltage hold    low       Reworded to "unless protection holds them LOW"               Not covered by a test
RE5    Whether the skip flag of an update whose strobe falls in     low       The skip flag is low in every OFF cycle                      ``top_restart_*``, which never
       OFF is set was not given                                                                                                            stop with the flag set
RE6    An update accepted in the last OFF cycle was not classified  low       An update follows the rules of the loop state of its accept  ``model_ref``
                                                                              cycle, so it gives D = 0 and writes nothing back, and the
                                                                              soft-start count starts in WAIT
=====  ===========================================================  ========  ===========================================================  ==================================
