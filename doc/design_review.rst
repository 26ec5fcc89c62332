.. =============================================================================
.. design_review.rst
.. Review findings against the plan and their fixes
.. =============================================================================

####################
Design Review Record
####################

1. Scope
========

The architecture plan was read against the customer requirements by reviewers
with no part in it, who worked concrete cases through the plan and kept only
faults they could show. A second reading of the fixed plan found three more
cases, and the fixes of those were read once more. The revisions after the
first build had a reading of their own, and one more case was found while the
revised build was tested. The revisions after release 1.0 were read by one
more reviewer. Runs at the ports found ten more faults before release 1.1,
and one more fault, which those runs showed, was repaired after it. Its
repair, which changes the plan, was read by one more reviewer. Each row
below names the failing case, its
severity, the fix now in the specification and the test, proof or make target
that covers it. Where a covering test still fails, a proof finds a
counterexample or a case has no test of its own, the row says so. The
failing tests stand in the known issues of the README.

The record holds findings 1 to 49, numbered across its tables. A test is
named as in its list, and a name with a part in braces stands for every
choice of that part (look_freeze_{dpd1,dpd4} names look_freeze_dpd1 and
look_freeze_dpd4).

2. First review
===============

Table 1 lists the findings of the first reading.

.. list-table:: Table 1. First review
   :header-rows: 1
   :widths: 4 36 12 28 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - An unsigned 8.12 accumulator at code 0 with a negative error wraps to
       255.7 and the code steps up, away from the rail. At code 255 the clamp
       255.5 + h wraps to 0.
     - Wrong result
     - The accumulator is the committed code plus a signed residual held
       within 0.5 + h, and the step is saturated before the add
       (Controller Specification, residual-form update).
     - Controller unit test ctrl_rails, loop_rail_bounds_dpd1 and
       loop_rail_beyond_dpd1, and the residual bound in the proof
       formal/steps/steps.sby
   * - 2
     - Adding mu times the error at a quantized code integrates a constant
       offset, so the code limit-cycles between two values at about two
       changes per 64 windows.
     - Target missed
     - The residual moves toward the error, res <- res + mu(e - res), whose
       fixed point is the unquantized optimum.
     - loop_optimum_c03_dpd1 and loop_optimum_c05_dpd1 (at most one code
       change per 64 accepted windows per axis)
   * - 3
     - A watchdog armed from the start and testing a level trips on every
       large start error and after every real plant shift, and rolls back to
       a last good that is still wrong, without end.
     - Hang
     - Armed in TRACK only after a save since the last identification, and
       disarmed after a trip until the next save.
     - Controller unit tests ctrl_wd_start and ctrl_wd_restore,
       defence_wd_far_start_dpd1 (no trip from a far start) and
       defence_wd_track_step_dpd1 (one rollback, re-identification, a new
       last good)
   * - 4
     - At N = 16 an overrun close is dropped by the correlation engine while
       the qualifier still accepts it, so the solver waits for a snapshot
       that never comes and the window counts twice.
     - Hang, wrong counters
     - The correlation engine reports the overrun and the qualifier's verdict
       becomes the single overrun outcome.
     - overrun_n16_dpd1r and overrun_n16_dpd4r (one outcome per window,
       checked against the model), and the proof
       formal/reject/reject_chain.sby, bounded at 48 cycles, whose cover run
       reaches an overrun close
   * - 5
     - A settle blank starting at the switch, skew or load event covers the
       wrong pairs, because the pairs arriving then were sampled up to 63
       cycles earlier.
     - Wrong result
     - Blank start events pass through the tx_en alignment delay.
     - elem_switch_delay_dpd4 (switches at tx_delay 63 with different r3
       per element, every window against the observation model), and
       boundary loads at tx_delay 4 in elem_bank_settle_dpd4
   * - 6
     - In the four-element build an element whose windows all fail never ends
       its dwell, and an element in lasting alarm wins every pick.
     - Hang
     - A dwell also ends after a count of closed or aborted windows, and each
       alarm event earns one priority pick only.
     - elem_starve_dpd4 (one element always rejected, one in lasting
       alarm, the others keep being served)
   * - 7
     - A multi-word limit written one word at a time is briefly a value the
       host never set, and long histogram or telemetry reads mix windows.
     - Data corruption
     - Wide registers are read and written atomically, and a telemetry hold
       freezes the snapshot and histogram copy with a missed-update count.
     - regs_wide_atomic_dpd1 (two-word limit written during windows) and
       regs_hist_tlm_dpd1 (histogram and telemetry reads with and without
       the hold)
   * - 8
     - A freeze during identification leaves a3 perturbed by delta for the
       whole freeze, and the perturbed code can still load later.
     - Wrong result
     - Freeze or disable abandons identification and commits the centre code,
       and only that restoring load is granted while frozen.
     - loop_freeze_ident_dpd1 (freeze at each identification step)
   * - 9
     - Start codes or bounds changed while disabled can leave the committed
       code out of bounds, and bounds closer than 2 delta leave no
       identification centre.
     - Wrong result
     - Enable is refused unless min <= start <= max and max - min >= 2 delta,
       and reloads codes, residuals and last good from the start codes.
     - loop_refused_enable_dpd1, and the bounds and step-limit proof
       formal/steps/steps.sby from any register sequence
   * - 10
     - A Jacobian job following the last identification solve after TX-off
       exceeds the hold bound.
     - Target missed
     - Superseded by finding 14. The hold bound includes one job.
     - loop_txoff_ident_dpd1 (hold bound checked) and the hold proof
       formal/hold/hold.sby
   * - 11
     - Load counts kept in the banks are written for every element at a grant,
       which breaks the rule that a bank is written only while the switch has
       settled on its element.
     - Proof fails
     - Load counts and DAC registers sit in the controller's output stage.
     - elem_bank_settle_dpd4 and the proof formal/bank/bank.sby. The proof
       first found the identification-centre load writing an unobserved
       bank, and the centre wait was then moved into the output stage.
   * - 12
     - The rejection target at N = 16,384 needs 33 M cycles per build, too
       long for the per-landing run.
     - Run too long
     - Each target test states its cycle count, the rejection target runs at
       N = 1,024, and long runs are split by seed.
     - make test-sim runs the rejection target at N = 1,024
       (defence_reject_2k_dpd1, 2.0 M cycles), and make nightly the longest
       runs (the fault sizes at N = 65,536, the far skew starts at
       N = 16,384 and the four-element stability runs at N = 16,384). The
       Verification Plan gives the cycle count of every test but those of
       its target tests with chosen settings and of the phi scale, block
       gain and look-ahead tests.

3. Second review
================

Table 2 lists the findings of the second reading of the plan against the
requirements.

.. list-table:: Table 2. Second review
   :header-rows: 1
   :widths: 4 36 12 28 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 13
     - A plant change between the plus and minus measurements of one axis
       gives a wrong-sign Jacobian column that passes the conditioning test.
       ADAPT then drives the code to its bound, and the watchdog, armed only
       in TRACK, never trips.
     - Wrong result
     - In ADAPT the watchdog compares the metric with the first ADAPT
       result's metric times 2^g, and also trips after adapt_limit updates
       without TRACK. Repeated trips without a save park the element.
     - Controller unit test ctrl_wd_adapt (a wrong-sign column trips the
       ADAPT test), loop_steps_no_park_dpd1 and loop_steps_park_dpd1
   * - 14
     - A Jacobian job deferred by HOLD either blocks HOLD beyond its bound or,
       counted idle, lets the element switch so that K returns for an element
       no longer observed and is discarded.
     - Hang
     - The job runs in HOLD as in RUN, and HOLD and every switch wait for it.
       Freeze or disable cancels it.
     - loop_txoff_ident_dpd1 (K written before HOLD), the hold proof
       formal/hold/hold.sby with one job in its bound, and the four-element
       tests ident_txoff_solve_dpd4 (TX-off during element 0's last
       identification solve) and ident_txoff_job_dpd4 (TX-off with the job
       running and a switch pending). Both check that K is written before
       HOLD, the hold bound, and that obs_sel moves only after the K write.
   * - 15
     - A 6 dB receiver step 20 pairs before the close of a 1,024-pair window
       moves the last segment's power ratio by only 0.54 dB, inside the
       gain-step tolerance, and shifts r3 by about 1.5 codes.
     - Target missed
     - The solver rejects a poor fit, when the least-squares residual exceeds
       a programmable fraction of Py, computed without division.
     - Solver unit test solver_poor_fit, defence_reject_2k_dpd1 and
       defence_gain_step_16k_dpd1. The two defence tests fail, because
       steps lasting one pair and some 20-pair steps are still accepted
       (known issue).

4. Review of the second review's fixes
======================================

The fixes of findings 13 to 15 were read once more against the requirements
by a reviewer with no part in them. Table 3 lists the findings.

.. list-table:: Table 3. Review of the second review's fixes
   :header-rows: 1
   :widths: 4 36 12 28 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 16
     - With the optimum beyond a bound the error never becomes small, so the
       ADAPT limit trips, rollback returns to the start and the element parks
       far from its best code.
     - Wrong result
     - An axis held at a bound with its error pointing outward counts as
       converged while the metric is below the ADAPT watchdog threshold, and
       a status bit reports it.
     - loop_rail_bounds_dpd1 and loop_rail_beyond_dpd1 (TRACK at the
       bound, no trip) and ctrl_rails. wd_wrong_sign_max_dpd1 and
       wd_wrong_sign_min_dpd1 turn the I column of finding 13 with the centre
       16 codes inside code_max_i and code_min_i, and the watchdog trips once
       with the code at the bound. wd_wrong_sign_max_delta8_dpd1 does the same
       at the reset delta of 8 and fails: the element enters TRACK at the
       bound 12 codes from the fit optimum without a trip (a known failure).
   * - 17
     - A start close to the optimum gives a small ADAPT reference, and a plant
       change before TRACK trips the level test although the error shrinks.
     - Behaviour stated
     - Kept as intended, because r3 grew past its reference. trip_limit = 0
       disables parking for fast-moving plants.
     - loop_adapt_step_dpd1 (one rollback, re-identification,
       convergence) and loop_steps_no_park_dpd1 (trip_limit = 0 never
       parks)
   * - 18
     - After the last identification solve completes in HOLD, ADAPT commits
       the centre before it has loaded, and a freeze then strands a3 off by
       delta. A rollback during the drain never loads either.
     - Wrong result
     - IDENTIFY ends only when the centre has loaded, and restoring loads are
       granted while frozen or disabled.
     - loop_freeze_ident_drain_dpd1 and loop_freeze_trip_drain_dpd1 (the
       DAC holds the centre or the last good during the freeze)
   * - 19
     - A sampling skew puts every window above the poor-fit limit, so the
       skew search, averaging accepted results only, never finishes.
     - Hang
     - The skew search also averages poor-fit windows, the controller never
       uses them, and the residual fraction is reported.
     - skew_poor_fit_dpd1 (a search 10 codes from its best code, with the
       poor-fit limit set for the aligned residual, converges with no DAC
       change)
   * - 20
     - The hold proof with busy as a free input lets busy rise again after
       every clear, so HOLD is never reached.
     - Proof fails
     - The proof takes the solve and job start pulses as inputs and assumes at
       most one solve and then one job after hold entry. The same assumptions
       are asserted in simulation.
     - The hold proof formal/hold/hold.sby with the start-pulse
       assumptions, and formal/hold/hold_cover.sby, which reaches a drain
       with one solve and one job. The same assumptions are assertions of
       the sequencer checker in every top-level test.

5. Review of the revisions after the first build
================================================

The revisions after the first build (reset values as the operating
configuration, the filtered convergence judgement, the phi scale, the
short-block gain test and the poor-fit reference) were read against the
requirements by one reviewer with no part in them. Table 4 lists the
findings.

.. list-table:: Table 4. Review of the revisions
   :header-rows: 1
   :widths: 4 36 12 28 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 21
     - With guard_off = 16, window n closes, n + 1 opens on the next pair
       and a burst end, load blank or freeze falls 30 pairs into it. n + 1
       aborts before its first block completes, so a look-ahead taken from
       the next window never completes. The verdict of n waits for ever, its
       snapshot stays held, every later close is an overrun, and a DPD-4
       switch never drains.
     - Hang
     - The look-ahead is formed from the in-service pairs after every close,
       whether or not a window opens, and ends at the first cycle without
       service (out-of-service pair, blank, freeze or HOLD). It is compared
       when it holds at least 16 pairs and skipped otherwise. The hold bound
       adds the logarithm latency.
     - look_{burst_end,load_blank,freeze}_{dpd1,dpd4} (8, 30 and 50 pairs
       after a close) and the hold proof formal/hold/hold.sby
   * - 22
     - A filter weight sized for 2 LSB of noise at N = 1,024 keeps a
       converged N = 16,384 element in ADAPT, with zero hysteresis, for 20
       or more updates, so an optimum near a half code toggles the code
       twice within a few windows.
     - Target missed (stability)
     - The filter weight and the least number of updates before TRACK entry
       use k_eff = max(0, k - max(0, L - 10)), with L the window exponent of
       the result. At the reset value k = 6 an element needs 4 updates at
       N = 16,384 and 64 at N = 1,024.
     - Unit tests ctrl_filter and ctrl_reset_clean, loop_optimum_c03_dpd1
       and loop_optimum_c05_dpd1 (at most one code change in 64 windows),
       and operating_stable_16k_{m15,m12,m9}_{dpd1,dpd4} (the four-element
       runs in make nightly)
   * - 23
     - A poor-fit reference seeded from the first ADAPT windows, judged by
       the absolute limit alone, accepts a 10-pair -6 dB dip at N = 1,024
       during seeding, so a faulty window moves a code and raises the
       reference. It recurs after every identification, rollback and
       reseed.
     - Wrong result (rejection)
     - The reference is seeded from the identification windows, which move
       no code, and while a reseed collects the controller applies no
       update of that element.
     - Solver unit tests solver_ref_seed, solver_ref_reseed and
       solver_ref_clear, controller unit test ctrl_seeding, and
       reject2_seeding_dpd1 and reject2_seeding_dpd4 (faults in the seeding
       windows after identification, rollback and reseed). No seeding result
       is applied, but both seeding tests fail, because a dip in an
       identification window is still summed into the Jacobian (known
       issue).
   * - 24
     - SKEW mode at rho2 = 0.8: consecutive 64-pair block ratios differ by
       about 0.49 dB rms, so at N = 16,384 nearly every window fails the
       block test, the skew search never collects its results and the
       element never identifies.
     - Hang
     - A block-test failure is handled like a poor fit. The solver solves
       the window with status BLOCK_STEP and its own counter, the
       controller never uses it, and the skew search takes its rho2.
     - block_step_{1k,64k}_{dpd1,dpd4} (status BLOCK_STEP, solved) and
       reject2_skew_far_{1k,16k}_{dpd1,dpd4}, converging with the block
       test at its reset tolerance (N = 16,384 in make nightly)
   * - 25
     - DPD-4: the dwell's last accepted result arrives after window m has
       opened, the framer stops after m, so m has no successor and no
       look-ahead, and a persistent step in its last pairs is applied.
     - Target missed (rejection, DPD-4)
     - Covered by the fix of finding 21. The look-ahead needs no new window
       and runs on during a switch drain.
     - step_dwell_end_dpd4

6. Changes found during the build
=================================

The accuracy tests of the revised build found one more case, which changed
the phi scale rule of the revisions. Table 5 lists it. It has not had a
reading by a reviewer with no part in it.

.. list-table:: Table 5. Changes found during the build
   :header-rows: 1
   :widths: 4 36 12 28 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 26
     - At 0.10 of full scale rms, the first window after an abort, a gap or
       a switch opens with p = 0, as the revisions gave it. Its r3 errs by
       1.0 to 1.5 LSB-equivalent (6 to 51 at 0.05 of full scale), and the
       window is accepted and applied.
     - Wrong result
     - Each element kept the peak of its own most recent closed window, and
       a window of that element opened with the phi scale of that peak
       whatever happened since. The fixes of findings 30 and 42 replaced
       this rule, and a window takes its scale from its own first block, so
       an abort, a gap or a switch leaves no window at p = 0.
     - phi_scale_{005,010,025,035}_{dpd1,dpd4}, phi_sat_reject_dpd1,
       phi_sat_reject_dpd4 and
       operating_accuracy_{4k,64k}_{fs005,fs010,fs025,fs035}_{dpd1,dpd4}.
       The accuracy runs at 0.05 of full scale, and at 0.10 with
       N = 4,096, fail (known issue).

7. Review of the revisions after release 1.0
============================================

The revisions after release 1.0 (TRACK drive, growth tests on the filtered
error, the phi scale range and the short-fault tests of the qualifier) were
read against the requirements by one reviewer with no part in them. Table 6
lists the findings.

.. list-table:: Table 6. Review of the revisions after release 1.0
   :header-rows: 1
   :widths: 4 36 12 28 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 27
     - N = 1,024, -12 dBFS, optimum 0.5 code beyond code_max, centre 4
       codes inside. The ADAPT reference is one window's error, 4.5 + n
       with n about 2 LSB rms. With n = -3.5 the reference is 1.0 while f
       at the bound stays near -3 for about 54 windows, the held test
       fails, the watchdog trips, and after trip_limit such trips a working
       element parks. A held test on the sign of one window's e needs eight
       outward windows in a row, about 150 updates at -15 dBFS.
     - Hang (parking), target missed
     - The entry reference and the initial f come from the identification.
       The mean r3 of its 4M windows gives the centre error e_c = -K r3_c,
       whose noise is below delta/4 at the reset M. Held is judged on the
       sign of f and on ``|f|`` against ``|e_c|`` with a margin of delta/4, and
       only where e_c points to the same bound.
     - bound_beyond_1k_{d1,d5,d20}_m15_{s1,s2,s3,s4,s5,s6,s7,s8}_dpd1,
       bound_beyond_16k_{d1,d5,d20}_m15_dpd1,
       bound_beyond_1k_m15_{s1,s2}_dpd4 and bound_beyond_16k_m15_dpd4
       (nightly)
   * - 28
     - A growth floor whose square scales by 2^-(L-10) falls to 0.09 LSB at
       N = 65,536, while keff keeps the noise of f near 0.2 LSB at every N.
       An element entering ADAPT at its optimum after a rollback exceeds it
       in most windows, trips at once and parks.
     - Hang at N >= 16,384
     - floor_f is constant in codes while keff > 0, and its square scales
       by 2^-(L-10-k) only where keff is 0.
     - rollback_optimum_16k_{dpd1,dpd4}, rollback_optimum_64k_{dpd1,dpd4}
       (nightly), and at N = 1,024
       rollback_optimum_1k_{s1,s2,s3,s4}_dpd1 and
       rollback_optimum_1k_m15_{s1,s2,s3,s4}_dpd1
   * - 29
     - The wrong-sign I column of the plan with a correct Q column 15 codes
       from the centre: the element's error falls from 15.5 to 12 codes as
       Q converges and I walks to code_max, so an element-level held test
       passes, and the element enters TRACK 12 codes off and saves there.
     - Wrong result (bad last good)
     - The held test is per axis, each axis against its own ``|e_c|``, and
       needs e_c to point to the bound. The growth test keeps the element
       magnitude. A settle count per axis keeps TRACK entry and the save
       out of the interval in which f passes through zero after a move.
       A confirming identification at every bound arrival was not adopted.
     - wd_wrong_sign_q15_{1k,16k}_{dpd1,dpd4},
       wd_wrong_sign_q15_64k_{dpd1,dpd4} (nightly),
       wd_wrong_sign_max_delta8_dpd1, wd_wrong_sign_1k_dpd1,
       wd_exclusion_1k_{dpd1,dpd4} and wd_reverse_adapt_1k_dpd1
   * - 30
     - The phi scale predicted from the previous window's peak with no
       headroom. A window's peak moves about 0.7 dB between windows and one
       step of p is 2 dB of peak power, so near an octave boundary about a
       quarter of clean windows saturate. With one window per burst and p
       reset at gaps, or bursts alternating between -12 and -18 dBFS, every
       window is refused, and in DPD-4 every switch resets p.
     - Hang (starvation), lost windows
     - p is set from a block level with the expected peak-to-mean at the
       window's N and two octaves of headroom, and the block is the
       window's own first block (finding 42). The correlation engine's
       phi_low refuses a peak below the prediction by more than the
       headroom plus one step.
     - phi_bursts_{dpd1,dpd4}, phi_switch_dpd4, phi_low_reject_{dpd1,dpd4},
       phi_sat_reject_{dpd1,dpd4} and
       operating_accuracy_{4k,64k}_{fs005,fs010,fs0032}_{dpd1,dpd4}
   * - 31
     - N = 1,024. An element in TRACK whose I column reverses after a beam
       change: the TRACK loop walks the code to code_max, 8 codes off. The
       one-window TRACK test stays under its floor, the axis counts as held
       and TRACK saves code_max as last good, which every later rollback
       restores.
     - Wrong result (bad last good)
     - The TRACK watchdog also judges ``|f|`` against the larger of floor_f and
       the f of the last save run times 2^g, and an axis at its bound in
       TRACK is held only while that test passes.
     - track_reversal_{1k,16k}_{dpd1,dpd4}

The lesser note of the same reading was folded into the qualifier: at
N = 65,536 the gap-run and block-level tests see 64 times as many pairs as at
N = 1,024, so the clean refusal allowance of one in 200 holds at every N, and
the two limits widen with L, because a fault of fixed size harms r3 as
1/sqrt(N). It is covered by the clean-window runs of the short-fault tests
(reject4_clean tests).

8. Faults found at the ports before release 1.1
===============================================

Runs at the ports of both builds, with the registers at their reset values
unless the case says otherwise, found ten faults in the revised RTL and its
constraints before release 1.1. Table 7 lists them with their repairs. The
repairs of findings 34, 38 and 41 change the specification and have not had
a reading by a reviewer with no part in them.

.. list-table:: Table 7. Faults found at the ports before release 1.1
   :header-rows: 1
   :widths: 4 36 12 28 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 32
     - A read frame of a low word alone, then a frame of its high word, then
       that high word again. The slave had fetched and loaded the word after
       each frame's last word, and the latch moved on that load although the
       host never clocked a bit of it, so the second high-word read returned
       the live value and a high word of another register returned a stale
       copy.
     - Wrong result
     - The latch moves at the first SCLK rising edge of the low word's slot,
       when the host clocks its first bit. A fetched word that is never
       clocked moves nothing.
     - regs_high_latch_{dpd1,dpd4}
   * - 33
     - Reduced build. A 1,024-pair or 256-pair window followed by 16-pair
       windows with GUARD_OFF 0 or 1. The look-ahead of a window ended with
       the next window's close, whose tail event then overwrote the first
       window's in the one-entry tail register, so one verdict took the
       wrong tail and the next window never had a verdict. The sequencer
       stayed in DRAIN.
     - Hang, wrong result
     - Tail events queue two deep in the qualifier, the bound that the
       Qualifier Specification states, and the checker asserts that no tail
       event is dropped.
     - tail_short_dpd1r
   * - 34
     - Two-window bursts at 0.35 of full scale, a 600-cycle gap and a burst
       at 0.10. The loud level clamped p at 0, the prediction lay above the
       fixed phi_low threshold's reach, and about one first quiet window in
       six was accepted and solved four steps below its own scale, 0.36 to
       1.62 LSB-equivalent off.
     - Wrong result
     - The front end carries the clamp margin of the prediction (0 to 2
       steps) with each window, and phi_low compares the peak with
       2^(9 + m), so the refusal follows the prediction.
     - phi_drop_first_{dpd1,dpd4}
   * - 35
     - Nisida-DPD-4 with POOR_FIT_RESEED 1. After any poor fit, the held
       status made the reference's result-write block replace the clear
       pulse of every valid element with its write, so re-enabling an
       element left its old reference in place.
     - Wrong result
     - The reseed of a poor-fit run adds to the clear pulse, which always
       clears.
     - solver_ref_clear_poor, solver_ref_clear_poor_one and
       ref_clear_poor_fit_dpd4
   * - 36
     - A write of COMMAND.SKEW_SEARCH with assertions on. The register
       checker required every change of regs_cfg to follow a write, and the
       self-clearing command pulse fell back by itself.
     - Checker fault
     - The self-clearing pulses have properties of their own and are left
       out of that property.
     - regs_skew_command_{dpd1,dpd4}
   * - 37
     - SKEW_AVG_LOG2 lowered by two during a search. The averages were cut
       to 16 bits, so a point summed over more results wrapped and the
       search stepped away from the better code.
     - Wrong result
     - A(p) and its comparisons keep the 23 bits of the sums.
     - skew_avg_lower_dpd1
   * - 38
     - IDENT_AVG_LOG2 lowered while a point had taken more results than the
       new M. The point ran on until its 8-bit count wrapped, and the column
       was scaled for another M than its sums.
     - Hang (stalled identification), wrong result
     - Each element samples the exponent at every identification start and
       uses that value for the point ends, the column scale and the centre
       mean.
     - ctrl_ident_avg and ident_avg_write_{dpd1,dpd4}
   * - 39
     - TRACK_HYST lowered while an element tracked with a residual inside
       the old band. The controller checker compared the residual with the
       live field in every cycle and fired, though the design met the rule
       at its next update.
     - Checker fault
     - The checkers bound each residual by the hysteresis of the update that
       formed it.
     - ctrl_track_hyst and track_hyst_lower_{dpd1,dpd4}
   * - 40
     - The SPI inputs were false paths into their synchronizers, so no
       layout report bounded the wire from a pin to its first flop. A MOSI
       path 2.5 ns longer than SCLK would take each bit one slot late at
       20 MHz.
     - Timing escape
     - Each SPI input is bounded to its first synchronizer flop by the
       input pad and synchronizer items of the interface budget, out of the
       clocked timing, and the report check fails on a miss.
     - make pnr
   * - 41
     - Two-window bursts at 0.10 of full scale, a 600-cycle gap and a burst
       at 0.05, N = 4,096. The first quiet window's peak \|phi\| lay just
       above 2^9 at the loud burst's scale, so 14 and 16 of 16 such windows
       were accepted and solved three steps below their own scale, up to
       6.6 LSB-equivalent off.
     - Wrong result
     - The qualifier forms the scale of the window's own mean level with the
       front end's formula and refuses the window with CAUSE_PHI_SCALE when
       that scale lies two or more steps above its p. With p from the
       window's own first block (finding 42) the test refuses a window
       whose level falls after that block.
     - phi_drop_first_005_{dpd1,dpd4}, phi_drop_first_006_{dpd1,dpd4} and
       phi_drop_first_008_{dpd1,dpd4}. phi_drop_first_006_dpd1 and
       phi_drop_first_008_dpd1 fail the 0.12 LSB-equivalent stated at 0.10
       of full scale (known issue).

9. Faults repaired after release 1.1
====================================

The phi_bursts runs at the ports of both builds failed at release 1.1, with
the repair of finding 41 in place. Table 8 lists the fault and its repair,
which changes the specification. Section 10 gives the reading of that
change.

.. list-table:: Table 8. Faults repaired after release 1.1
   :header-rows: 1
   :widths: 4 36 12 28 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 42
     - One-window bursts alternating between -12 and -18 dBFS. p came from
       the element's level before the window, so every window was three
       steps off its own scale, the louder ones saturating phi and the
       quieter ones refused by the own-level test. 1 of 24 closed windows
       was accepted at N = 4,096 and 4 of 40 at N = 1,024, with 23 and 15
       in a row refused.
     - Hang (starvation)
     - p is set from the window's own first block of 2^s pairs, and the
       correlation engine delays its multiplies by one block (64 cycles in
       the product builds), so every pair of the window is multiplied at
       that p (Front End Specification, section 9, and Correlation Engine
       Specification, section 5).
     - phi_bursts_{dpd1,dpd4} and phi_bursts_1k_{dpd1,dpd4}

10. Review of the scale-block revision
======================================

The repair of finding 42 (phi scale from the window's own first block, the
correlation engine's delay line, the later close report) was read against
the requirements. Finding 43 was found while the revision was specified,
findings 44 to 49 by one reviewer with no part in it. Table 9 lists them.

.. list-table:: Table 9. Review of the scale-block revision
   :header-rows: 1
   :widths: 4 36 12 28 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 43
     - Window n closes at cycle t and waits at the verdict join for its
       close report until t + 70. Window n + 1 opens at t + 1 and aborts
       (burst end, blank, halt or adc_valid gap) before that. Its end
       reached the join while n waited and was dropped, so n + 1 got no
       verdict.
     - Lost verdict
     - An aborted window's verdict is output 8 cycles after its abort also
       while a closed window waits, and so overtakes it. A closed window
       whose verdict falls in that cycle is output one cycle later
       (Qualifier Specification, section 10.3).
     - look_burst_end_{dpd1,dpd4}, look_load_blank_{dpd1,dpd4},
       look_freeze_{dpd1,dpd4}, verdict_collide_{dpd1,dpd4}, and
       formal/reject/reject_chain.sby, tasks upstream_pass and cover_pass
   * - 44
     - Window n + 1 aborts at t + 30. Its reject verdict reaches the solver
       at t + 38, before the snapshot of window n at t + 70. The Solver
       Specification stated that the snapshot is present before every later
       verdict, and its checker that a present snapshot is never older than
       the pending verdict.
     - Specification contradiction
     - The join discards the abort verdict when the snapshot arrives, as it
       does for any verdict without a snapshot. The Solver Specification
       (sections 3 and 9) and its checker allow a newer ABORT or HALT
       verdict.
     - look_burst_end_{dpd1,dpd4} and verdict_collide_{dpd1,dpd4} with the
       solver checker
   * - 45
     - The abort of n + 1 at t + 63 ends service. Its verdict takes t + 71,
       so the verdict of n comes at t + 72, one cycle past the drain bound
       of D + 7 that the Qualifier Specification stated.
     - Specification contradiction
     - The drain bound is D + 8 after the last closed pair. The hold bound
       keeps its margin.
     - verdict_collide_{dpd1,dpd4}
   * - 46
     - An abort verdict that overtakes window n captures n's statistics with
       the BLOCK_DEV_MAX of window n - 1, and VERDICT_SEQ reads s + 1
       before s.
     - Specification contradiction
     - The Interface Specification (section 6.10) states which window each
       word belongs to in that case.
     - look_burst_end_{dpd1,dpd4}, in which the observation model compares
       qual_stats in every cycle, across overtaking abort verdicts. No test
       reads the registers captured with such a verdict.
   * - 47
     - STARVE_LIMIT written equal to the starvation count leaves the count
       at the limit, so the bit is never set until a solved window. The
       order of a STARVE_LIMIT write and an outcome in one cycle, and of a
       solved window and a reject in one cycle, was not stated.
     - Lost event
     - The Interface Specification states the case of an equal limit and
       both same-cycle orders (section 6.13 and Table 25). The equal-limit
       case is not changed, because the rule that the bit is set when an
       outcome moves the count onto the limit is the one the host relies
       on.
     - starve_lowered_limit_{dpd1,dpd4}. The equal-limit case stands in the
       known issues.
   * - 48
     - BOUNDARY_LOAD set, a load granted just after window n's last pair,
       settle_cycles 64, then adc_valid alternating so that windows open
       and abort every second slot. The 64th window after the load opens
       before n's result, which comes later with the delayed close, so the
       stale test had disarmed and n's result, measured at the old codes,
       was applied after the load.
     - Wrong result
     - The stale test of the controller and the skew search disarms after
       127 windows instead of 64 (Controller Specification, stale test,
       and Skew Search Specification).
     - stale_after_aborts_{dpd1,dpd4}
   * - 49
     - At N = 16 an aborted window's verdict can never overtake a closed
       one, so the rejected-window proof at that size never meets the
       verdict order of finding 43.
     - Proof gap
     - The hand-off contract allows the overtaking order, and two tasks
       run the chain with 32-pair windows and a delay line of 4, where an
       abort overtakes.
     - formal/reject/reject_chain.sby, tasks upstream_pass and cover_pass
