.. =============================================================================
.. verification.rst
.. Nisida-DPD test plan and results
.. =============================================================================

##############################
Nisida-DPD Verification Plan
##############################

1. Method
=========

The block is verified at the top level against behavioral models of its
analog surroundings, with expected values taken from a reference model that
was written from the unit specifications alone. The testbench nsd_tb
instantiates nsd_dpd1 or nsd_dpd4, steps a plant model once per clock and
drives the registers through an SPI master model. Nothing in the testbench
reads the RTL to decide what is correct.

The observation path (front end, qualifier and correlation engine) has a
bit-accurate and cycle-accurate C model, nsd_model_obs, called over DPI. The
checker nsd_obs_checker is bound into nsd_core. In every clock it gives the
model the core's ADC inputs, tx_en, the sequencer's window enable, element
and settle event, the DAC load pulses, the solver's snapshot release and the
register configuration, and compares every field of the interfaces in
Table 1 with the model through immediate assertions. A difference is
reported with the unit, the field, the cycle and both values.

.. list-table:: Table 1. Interfaces compared with the model in every cycle
   :header-rows: 1
   :widths: 25 20 55

   * - Signal
     - Unit
     - Fields
   * - fe_bus
     - Front end
     - pair, abort, and for a pair or an abort every other field (clip and
       rail_hit with a pair only)
   * - fe_tail
     - Front end
     - valid, and ok, halt and tag with valid
   * - fe_status
     - Front end
     - DC estimates, window_open, tail_pending, next_seq
   * - fe_seq_busy, fe_regs_open
     - Front end
     - Both, in every cycle
   * - qual_seq_busy, corr_seq_busy
     - Qualifier, correlation engine
     - Both, in every cycle
   * - corr_close
     - Correlation engine
     - valid, and overrun and tag with valid
   * - corr_snap_valid, corr_snap
     - Correlation engine
     - Held flag, and the tag and the nine sums while held
   * - qual_verdict
     - Qualifier
     - valid, and accept, cause, cause_mask and tag with valid
   * - qual_stats
     - Qualifier
     - Every field, in every cycle out of reset

The testbench also asserts that a DAC code changes only in a cycle with its
dac_load pulse and that no output is unknown out of reset. A cycle watchdog
(plusarg +max_cycles) ends a hung test as a failure. At the end of every test
tx_en is lowered for 3,000 cycles, and the event counters are then read
through SPI and compared with the model's outcomes: CNT_WINDOWS and
CNT_OUTCOMES with the windows opened, CNT_ACCEPTS with the accepts, each
CNT_CAUSE with the verdicts of that primary cause, and the sum of
CNT_STATUS(0) to CNT_STATUS(3) and CNT_STATUS(6) with the accepts.

The loop checker of the solver, controller and sequencer (nsd_loop_checker)
is compiled into the same testbench and runs in every test. It also predicts
the seeding and reseed flags of every window result from its own copy of the
per-element poor-fit references, read at the solver's start and written at
the result, compares solver_resid_ref and solver_ref_valid with that copy,
checks that ctrl_solver_ref_clear pulses the cycle after an enable or an
identification start, with a trip, or after a hold-off restart, and compares
the filtered errors of every bank. The accuracy tests compare the magnitude
of the complex r3 error with a double-precision least-squares fit that forms
phi without rounding or phi scale, and refuse windows shorter than 4,096
pairs.

The plant contains the coefficient DACs with DNL at a programmable loop
rotation, the analog predistorter u = x + a3·x·\|x\|², a PA with drifting
third- and fifth-order AM-AM and AM-PM, the coupler switch, and ADCs with
noise, offset, clipping and sampling skew. Faults (receiver gain step, TX
gap, idle, constant envelope, DC jumps, overdrive) are scheduled in plant
cycles. The reference stream x is OFDM-like (256-point symbols, 200 loaded
subcarriers of 16-QAM, −12 dBFS rms), written by a seeded NumPy script at
test time and never committed. The plant and the hook for closed-loop tests
are described in dv/tb/README.rst.

2. Builds and Runs
==================

Every test runs on the builds of Table 2, chosen by defines of the testbench.

.. list-table:: Table 2. Testbench builds
   :header-rows: 1
   :widths: 15 35 50

   * - Build
     - Defines
     - Use
   * - dpd1
     - none
     - Nisida-DPD-1
   * - dpd4
     - NSD_TB_ELEMENTS=4
     - Nisida-DPD-4
   * - dpd1r, dpd4r
     - NSD_TB_LOG2N_LOW=4, and NSD_TB_ELEMENTS=4 for dpd4r
     - Reduced build, N = 16

make test runs every per-landing list of dv/tests twice, under the simulator
named in tools/ and under Verilator, from the same file lists and seeds with
assertions on, and then compares the two runs. A test that passes in one and
fails in the other fails make test, even when it is a known failure. Tests
marked nightly run in make nightly, under both simulators and with the same
comparison. Both runs start the core from a random state: the simulator sets
every register of nsd_core to a value drawn from the test's seed before the
first reset, and Verilator does the same through --x-initial unique and
+verilator+rand+reset+2.

A test that fails on a known difference stays in its list and is named in
dv/tests/known_failures.list with its expected failure: a pattern that the
reason of its TEST FAILED line must match in full, and the patterns of any
checker error lines that this failure raises. dv/run_tests.py counts such a
test as a known failure only when the simulator exits with the status of an
error, the log holds exactly that one TEST FAILED line, and every other
error, assertion, model mismatch, watchdog, fatal or crash line is the
testbench's own report of the same reason or matches one of the entry's error
patterns. Any other end of a listed test, a time-out or a missing result
among them, fails the run. A listed test that passes is reported and does not
fail the run. An entry without a pattern is an error of the list.

Every stimulus draw that the testbench makes comes from the seeded generator
of dv/model/nsd_random.c, so both simulators run the same stimulus. It keeps
one stream per user, seeded with the test's seed: the fault draws of the
tests, the frame phases of the SPI master and the edge jitter of the timed
SPI master. The SPI master starts every frame at a drawn phase of 0 to
12.4 ns against clk, except the first frame after a reset, which starts
4.1 ns after the first edge that accepts it.

dv/tests/vsim.sh builds one Verilator model per hardware build and testbench
top (dpd1, dpd4, dpd1r, dpd4r and the unit testbenches), with every test
group compiled in, with --timing and --assert, optimized C++ and no tracing,
and takes the simulator's arguments, so the same lists run unchanged. The
models are built once, before the runs. make coverage uses a second set of
models with line and user coverage (section 4), in the same cache.

The testbench's tasks and functions are kept out of line in these models
(-fno-inline-funcs). Inlined at every call site, as Verilator does by
default, the test program became one coroutine of about 400,000 lines of
C++. Verilator then took 15 to 35 minutes for one model and ended in an
internal fault for the dpd4r model and the dpd1 coverage model. Out of
line, a model takes about 30 s in Verilator and about 5 processor minutes
in the C++ compiler. Verilator reports the out-of-line functions that read
module variables as IMPURE, and that report is waived. Verilator's
time-outs are four times those of the lists, so that a loaded machine does
not fail a test.

3. Proofs
=========

make formal runs every proof file of Table 3 at the reduced size N = 16,
except two tasks of reject_chain.sby at N = 32, with arithmetic left free, and is part of the per-landing run. A proof that
fails, ends undecided or times out fails the target. The four controller
proofs instantiate the controller through one wrapper,
formal/common/nsd_ctrl_formal.sv, which leaves every controller input free
and brings out the internal state that the proofs read, with its file list
formal/common/nsd_ctrl_formal.f. Each property is also a concurrent assertion
of a bound checker (nsd_formal_props_sva, nsd_coef_ctrl_sva and
nsd_sequencer_sva) and runs in every top-level test under the simulator.
The results are those that the README gives for make formal. For this table
the cover runs of hold_cover.sby and reject_chain.sby were repeated alone
with the command of make formal.

.. list-table:: Table 3. Proofs
   :header-rows: 1
   :widths: 30 42 28

   * - Proof
     - Property
     - Method and result
   * - formal/hold/hold.sby
     - HOLD is reached within the stated bound after TX-off, with at most
       one solve and then one job after hold entry
     - PDR, proved
   * - formal/hold/hold_cover.sby
     - A drain with one solve and then one job after hold entry is
       reachable, so the assumptions of the hold proof leave that case open
     - Cover to depth 48, reached in 9 steps
   * - formal/steps/steps.sby
     - Code steps within the step limit and the bounds from any register
       sequence, residual within 0.5 + h
     - k-induction depth 6, proved for one and four elements
   * - formal/rollback/rollback.sby
     - A rollback restores the last-good codes exactly
     - k-induction depth 4, proved for one and four elements
   * - formal/reject/reject_chain.sby
     - A window solve starts only on a snapshot whose own verdict accepted
       it, and every window result comes from such a start, through the
       qualifier, the correlation engine and the solver. The chain is split
       at the snapshot hand-off. Its contract is that a verdict is for the
       next window in order or is the abort or halt reject of a later window
       while exactly one earlier closed window waits, whose verdict then
       follows, that a snapshot is captured before its own verdict and that
       a held snapshot stays until the solver releases it
     - Contract on the qualifier and the engine bounded at 40 cycles from
       reset (upstream task). At N = 16 no verdict can pass another, so the
       contract is also bounded at 48 cycles with 32-pair windows and a
       delay line of 4, where an aborted window's verdict can pass a closed
       one (upstream_pass task). Solver side proved by k-induction, depth 4,
       under the contract (downstream task). A cover run of the whole chain
       to depth 32 reaches a window result in 30 steps, and a cover run of
       the 32-pair build to depth 48 reaches the verdict of a passed window
       in 43 steps (cover_pass task)
   * - formal/reject/reject_ctrl.sby
     - Only solved results move the controller
     - k-induction depth 6
   * - formal/bank/bank.sby
     - A bank is written from a result only while the switch has settled on
       its element
     - k-induction depth 8 for results, and a bounded run to depth 24 for
       the identification centre load

4. Coverage and Cover Points
============================

make coverage builds the coverage models, runs on them the tests named in
dv/tests/coverage_tests.list, which are chosen from the per-landing lists for
breadth, reads their coverage data, adds the counts of every point over all
tests, instances and builds, and
reports line and branch coverage of the RTL per file and in total, with
every point that was not hit (build/coverage/report.txt). Line points are
Verilator's blocks of statements. Branch points are Verilator's branch points
and the arms of every if, else and case item. The target is 90 % of the
lines and 90 % of the branches. A point is left out only by a row of
dv/tests/coverage_exclusions.list, which names the file, the exact text of
the line and the reason, so a row follows its line when the RTL moves.
Verilator 5.052 counts no hit on an if or case arm that ends in a return
inside a function, so such arms (the phi scale's peak-to-mean table and the
clamps of the controller's move stage, among others) stay in the figures as
missed although the tests take them.

The report also lists every cover point with its hit count: the covergroup
bins and cover properties of the bound checkers, built with --coverage-user.
A cover point with no hit fails the target unless a row of the same file
allows it, with its reason. The observation checker holds the cover points of
Table 4, and nsd_plan_cov, bound into nsd_core, those of Table 5.

The last coverage run, make coverage within make ci with the 145 tests of
the list, covered 970 of 987 line points (98.3 %) and 1,710 of 1,748 branch
points (97.8 %) with no exclusion, and hit every cover point but the one
that dv/tests/coverage_exclusions.list allows. It ran on the RTL of release
1.1. Every test of the list passed under Verilator except track_all_4k_dpd4
and reject4_sizes_1k_dpd1, which fail under the simulator too (known
issues), and their coverage data is counted as well. The reduced
four-element build has no test in the list. Verilator 5.052 never counts an
if or case arm that ends in return inside a function, so such arms in
nsd_pkg.sv and nsd_ctrl_move.sv stay in the figures as missed. The saturation arms of f,
the centre mean, the Jacobian columns and the r3 and rho2 clamps are reached
by no test, and the unreachable case defaults of the solver are not
excluded.

.. list-table:: Table 4. Cover points of the observation path
   :header-rows: 1
   :widths: 35 65

   * - Cover point
     - Event
   * - verdict_cg.cause
     - A verdict with each primary cause, accept included
   * - verdict_cg.alone
     - A verdict with each cause as the only mask bit
   * - verdict_cg.element
     - A verdict of each element of the build
   * - verdict_cg.length
     - A verdict of each window length used (16, 32, 1,024, 2,048, 16,384)
   * - rail_cg
     - A pair with each rail hit
   * - several_causes
     - A verdict with more than one mask bit
   * - windows_back_to_back
     - A first pair in the cycle after a last pair
   * - clipped_first_pair
     - A window whose first pair is clipped
   * - abort_after_one_pair
     - An abort right after the first pair
   * - halt_of_open_window
     - An abort entry with cause HALT
   * - tail_with_last_pair, tail_with_abort
     - A tail event in the cycle of a last pair or an abort
   * - tail_halted, tail_rejected
     - A tail event cut by the window enable, or by an out-of-service slot
   * - overrun_close, release_and_capture
     - An overrun, and a capture in the cycle the old snapshot is released
   * - reset_in_open_window
     - Reset while a window is open
   * - window_16, window_1k, window_16k
     - A first pair of each length used by the directed tests
   * - dc_estimate_moved
     - A change of a DC estimate

.. list-table:: Table 5. Cover points of the loop, the sequencer and the DAC loads
   :header-rows: 1
   :widths: 35 65

   * - Cover point
     - Event
   * - result_cg.status
     - A solver result of each status: solved, ill-conditioned, out of
       range, poor fit, Jacobian accepted and Jacobian rejected
   * - result_cg.kind_element
     - A window result and a Jacobian job of each element (cross)
   * - event_cg
     - Each controller event: update, stale result, identification done and
       failed, convergence, rollback, alarm and load
   * - event_cg.update_element, event_cg.converge_element
     - An update and a convergence of each element (crosses)
   * - trip_cg
     - A watchdog rollback and a parking
   * - run_cg.step
     - Each run-state step: RUN to DRAIN, DRAIN to HOLD, DRAIN back to RUN
       and HOLD to RUN
   * - run_cg.frozen
     - A run-state step with and without the host freeze
   * - load_cg.source
     - A DAC load in a TX-off gap and at a commanded boundary
   * - load_cg.several
     - One element and several elements loaded in the same cycle
   * - switch_cg.element
     - A switch of the coupler to each element

5. Results
==========

make test-sim runs every list of dv/tests under the simulator on fixed seeds,
with the core's registers at random values before reset. Table 6 gives the
outcome of the lists in the last per-landing run (474 tests, 414 passing,
60 listed failures). Tests marked nightly run in make nightly and are not
counted here.

.. list-table:: Table 6. Test results under the simulator
   :header-rows: 1
   :widths: 25 15 15 45

   * - List
     - Tests
     - Passing
     - Failing, each listed in dv/tests/known_failures.list
   * - unit.list
     - 41
     - 41
     - none
   * - tests.list
     - 49
     - 49
     - none
   * - loop.list
     - 19
     - 19
     - none
   * - regs.list
     - 16
     - 16
     - none
   * - defence.list
     - 9
     - 6
     - defence_reject_2k_dpd1, defence_reject_2k_dpd4,
       defence_gain_step_16k_dpd1 (one-pair receiver steps accepted)
   * - targets.list
     - 12
     - 9
     - target_reject_2k_dpd1, target_reject_2k_dpd4,
       target_reject_2k_close_dpd1
   * - elem_targets.list
     - 3
     - 3
     - none
   * - upkeep.list
     - 2
     - 2
     - none
   * - obs2.list
     - 50
     - 44
     - accuracy at -30 dBFS and with the occupancy limits open
   * - operating.list
     - 123
     - 108
     - seven four-element convergence seeds near a half code, one
       Nisida-DPD-1 convergence seed of the sweep, accuracy at 0.05 of
       full scale, the four-element TRACK band, one -15 dBFS stability run
       at N = 1,024, four-element drift
   * - operating_nightly.list
     - 85 nightly
     - not counted
     - operating_stable_16k_m15_s3_dpd4 when last run
   * - reject2.list
     - 24, and 22 nightly
     - 17
     - twin differences one size below the caught size
   * - reject3.list
     - 4, and 2 nightly
     - 2
     - reject3_target_1k_dpd1, reject3_target_1k_dpd4 (accepted faulty
       windows that lead to another code than their twins, section 17)
   * - reject4.list
     - 42, and 3 nightly
     - 22
     - reject4_sizes_1k_*, reject4_target_1k_*, and the directed
       sizes that miss the rule or the named cause (reject4_rule_raise64,
       raise16, dc_step, dc_lasting, dip10 and reject4_reset_raise16,
       dc_step, dc_lasting, each in both builds, section 19)
   * - cover.list
     - 11
     - 10
     - track_all_4k_dpd4
   * - audit.list
     - 24, and 3 nightly
     - 21
     - phi_drop_first_dpd1, phi_drop_first_006_dpd1,
       phi_drop_first_008_dpd1 (accuracy at 0.10 and 0.08 of full scale)
   * - cover2.list
     - 45
     - 45
     - none

The figures measured by these tests, with their targets, are in the README.
The failing tests stay in the lists, and their reasons are given in the
README's known issues.

The accuracy at weak input is a tail figure, set by the few windows solved
one step below the scale of their level, so make accuracy-tail measures it
over a seed sweep outside the per-landing run. It runs accuracy_levels,
accuracy_coarse_010, phi_drop_first, phi_drop_first_005 and
phi_drop_first_008 of both builds on ACCURACY_SEEDS seeds each (128 by
default), from each test's own seed on, so the sweep holds the per-landing
runs of these tests. dv/model/accuracy_tail.py then reads every solved
window from the logs and prints, by build and level, the runs, the windows,
those solved one step below and one step above the scale of the nominal
level, the share beyond 1/8 LSB-equivalent, and the worst distance of the
windows one step below that scale and of the others. A run that did not
end, stopped short of its windows, measured none or disagrees with its own
count fails the target, and so does a test without ACCURACY_SEEDS runs. A
run that fails its own bound still counts.

The Verilator run of make test and its coverage are reported in section 4
and in the README, with the tests that were run.

The simulator ran the full Nisida-DPD-1 with plant, models and every checker
at about 30,000 to 80,000 cycles per second, depending on the load of the
machine.

6. Mutants
==========

make mutants runs every live row of dv/mutants/mutants.tsv, each a
deliberate one-line fault applied to its own copy of the sources, against the
test named in its row, with the same simulator options as make test. A row
is killed only by a failed check, an assertion or the cycle watchdog of that
test. The table holds 38 rows over all eight units. Thirty-one are live (16
in control logic and 15 in the datapath), five are proved equivalent by make
mutant-proofs and two are waived as equivalent, each with its reason. Rows M08
and M34 left the table when their lines were gone, and M38 and M39 were drawn
in their places. Table 7 gives the outcome of make mutants on this release.

.. list-table:: Table 7. Mutant outcome
   :header-rows: 1
   :widths: 30 15 55

   * - Outcome
     - Rows
     - Rows and how they were run
   * - Killed by their test
     - 31
     - Every live row, in make mutants of the last per-landing run. M35 is killed by
       the sequencer checker's assertion that every alarm event earns a
       priority pick.
   * - Surviving
     - 0
     - none
   * - Proved equivalent
     - 5
     - M02, M30, M33 and M36 by eqy, M24 by a miter from reset with PDR
   * - Waived as equivalent
     - 2
     - M16, M21

7. Top-Level Observation and Register Tests
===========================================

Every test of dv/tests has an entry in the tables of this and the following
sections, under the name it has in its list, and make docs fails when one
has none. A top-level test is named after its testbench test and its build
(clean_1k_dpd4 is the test clean_1k on the dpd4 build). A name with a part
in braces stands for every choice of that part, so that
reject_{clip,gap}_dpd1 names reject_clip_dpd1 and reject_gap_dpd1.

Table 8 lists the observation and register tests of dv/tests/tests.list. The
cycle count is the length of the run, including the final counter check, as
measured by make test for the dpd1 build, or dpd1r for overrun_n16. The dpd4 runs are about 1,300 to 5,000
cycles longer because of the longer configuration. Each test also passes
only if no checker found a difference.

.. list-table:: Table 8. Observation and register tests
   :header-rows: 1
   :widths: 30 55 15

   * - Test
     - Stimulus and expected outcome
     - Cycles
   * - clean_1k_dpd1, clean_1k_dpd4
     - 12 windows of 1,024 pairs, all accepted, consecutive sequence
       numbers, back to back in dpd1
     - 27,075
   * - clean_16k_dpd1, clean_16k_dpd4
     - 4 windows of 16,384 pairs, as above
     - 80,318
   * - reject_{power_low,power_high,papr_low,papr_high,occupancy}_dpd1,
       reject_power_low_dpd4
     - One limit set beyond the signal, every window rejected by that
       cause alone
     - 18,881
   * - reject_clip_dpd1
     - x at 3 times its level for N/8 pairs, the window rejected with
       CLIP as primary cause
     - 18,883
   * - reject_gain_step_dpd1, reject_gain_step_dpd4
     - −6 dB receiver step inside a window, GAIN_STEP as primary cause
     - 18,883
   * - reject_gap_dpd1
     - x = 0 for N/4 pairs with tx_en high, GAP as primary cause
     - 18,882
   * - reject_abort_dpd1, reject_abort_dpd4
     - adc_valid low for one cycle mid-window, ABORT
     - 17,348
   * - reject_tail_dpd1
     - adc_valid low for one cycle inside the tail guard, TAIL for the
       closed window and ABORT for the open one
     - 17,886
   * - reject_halt_dpd1, reject_halt_dpd4
     - Freeze written during a 255-slot tail guard, HALT for the closed
       and the open window
     - 19,416
   * - reject_tx_fall_dpd1
     - tx_en falls inside the tail guard, TAIL for the closed window and
       ABORT for the open one
     - 20,980
   * - reject_const_env_dpd1
     - Constant-envelope tone of −12 dBFS for 3 windows, PAPR_LOW as
       primary cause
     - 19,908
   * - burst_end_before_dpd1, burst_end_before_dpd4
     - Last in-service pair is pair N − 1, the window aborts
     - 20,919
   * - burst_end_after_dpd1, burst_end_after_dpd4
     - Last in-service pair is the first after the close, TAIL
     - 20,921
   * - overrun_n16_dpd1r, overrun_n16_dpd4r
     - 400 windows of 16 pairs back to back, overruns occur and every
       window has exactly one verdict
     - 21,173
   * - dc_steps_dpd1, dc_steps_dpd4
     - Offset steps of +40, +25, −35 and −60 counts on the four rails,
       DC estimates read through SPI within 14 counts of the offset
     - 28,658
   * - reset_mid_window_dpd1, reset_mid_window_dpd4
     - rst_n asserted between edges in mid-window with pairs arriving, a
       read of ID in the first frame the slave accepts after reset, then
       three windows
     - 26,588
   * - reset_mid_frame_dpd1, reset_mid_frame_dpd4
     - rst_n asserted during an SPI write of SCRATCH with windows running,
       SCRATCH reads its reset value, then a write and read-back and three
       windows
     - 27,177
   * - tlm_hold_dpd1, tlm_hold_dpd4
     - TLM_HOLD set after the engine went idle, three more windows, then
       VERDICT, VERDICT_SEQ, CAUSE_MASK, the statistics and all 64
       histogram bins read against the model's last window before the hold,
       and VERDICT_SEQ following again after the hold is cleared
     - 39,544
   * - obs_random_dpd1, obs_random_dpd4, obs_random_dpd1r
     - 150 seeded events between windows: adc_valid drops, tx_en gaps,
       receiver gain steps, DC jumps, overdrive, data gaps, constant
       envelope, writes of the window length, guards, settle time, tx_delay
       and two-word limits, freezes and boundary load strobes. At least one
       window accepted and one rejected.
     - 331,680
   * - reg_reset_values_dpd1, reg_reset_values_dpd4
     - Every configuration register, DAC and skew status and several
       unmapped words read against their documented reset values, then a
       locked write dropped and flagged
     - 17,919
   * - reg_readback_dpd1, reg_readback_dpd4
     - Every configuration register written with a seeded pattern and its
       inverse, all written before any is read back
     - 37,914

Note that a tx_en fall cannot produce HALT. The sequencer lowers the window
enable two cycles after tx_en falls at the earliest, and both pass through
the same delay, so the guard sees an out-of-service slot first.
reject_halt therefore uses a freeze.

While a two-word limit (PWR_MIN, PWR_MAX, OCC_MIN, GAP_FLOOR, WD_FLOOR) is
written, the testbench asserts in every cycle that the configuration seen by
the units holds either the old or the new value, and afterwards the new
value.

8. Unit Tests
=============

Only the solver and the coefficient controller have testbenches of their
own. Both drive the unit directly and compare every result with the loop
model (nsd_model_loop) over DPI. Table 9 lists the tests of dv/tests/unit.list.
The cycle counts were measured on this release by dv/run_tests.py under the
simulator, with the options of make test-sim.

.. list-table:: Table 9. Unit tests
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Stimulus and expected outcome
     - Cycles
   * - solver_random
     - 300 random windows (N from 2^10 to 2^16, aborts and rejects), every
       result against the model
     - 32,138
   * - solver_singular
     - Constant envelope gives RES_SINGULAR, a two-level envelope swept over
       det_tau
     - 6,297
   * - solver_range
     - r3 of ±8 and beyond gives RES_RANGE
     - 2,555
   * - solver_poor_fit
     - resid_max sweep, a 6 dB step 20 pairs before the close is RES_RESIDUAL
     - 5,373
   * - solver_extremes
     - Full-scale corners and 16-pair windows
     - 6,237
   * - solver_jacobian
     - Rotated, swapped, ill-conditioned, zero and exponent-reject Jacobians
     - 4,423
   * - solver_latency
     - Jobs and windows meeting, latency limits of the Solver Specification
     - 6,973
   * - solver_reset
     - Reset mid-solve and mid-job, a verdict in the first cycle after reset
     - 1,118
   * - solver_directed
     - Window sums with the phase of g1 near zero
     - 5,476
   * - solver_phi_scale
     - Windows at seven levels from 0.03 to 0.40 of full scale with every
       phi scale from 0 to 7 and with the front end's own choice, r3 within
       1/8 LSB-equivalent of the double-precision solve
     - 16,021
   * - solver_block_step
     - Block-step verdicts beside constant-envelope, out-of-range and
       late-step windows, each with its own status against the model
     - 3,636
   * - solver_ref_seed, solver_ref_seed_one
     - Poor-fit references seeded from 2^r solved windows for r from 0 to
       4 with poor fits in between, every element seeded, with four
       elements and with one
     - 28,055 and 28,060
   * - solver_ref_filter
     - The reference filter after the seed with the window SNR moving
       between 28 and 45 dB, for r of 1, 4 and 7
     - 89,386
   * - solver_ref_limit
     - Both sides of the lower of the absolute limit and the reference
       times 2^λr, gain exponents 0 to 3, poor fits by each
     - 26,677
   * - solver_ref_reseed
     - Consecutive poor fits reseed the reference, a solved window restarts
       the count, and a reseed count of 0 never reseeds
     - 10,773
   * - solver_ref_clear, solver_ref_clear_one
     - Reference clears at idle and in mid-solve, for one element or
       several, at least one inside a solve, with four elements and with
       one
     - 19,307 and 19,704
   * - solver_ref_clear_poor, solver_ref_clear_poor_one
     - Reference clears while the last result held is a poor fit one
       short of a reseed, with four elements and with one
     - 13,586 and 4,439
   * - ctrl_ident
     - Identification and NLMS at 0, 35, 88 and −91 degrees and swapped axes
     - 7,605
   * - ctrl_rails
     - Optimum beyond each rail and at a bound, a held axis reaches TRACK
     - 17,105
   * - ctrl_steps
     - Random bounds, step limit and hysteresis, residual invariant
     - 20,097
   * - ctrl_stale
     - Pending-load and older-window stale rule, sequence wrap
     - 1,554
   * - ctrl_schedule
     - Step halving and the track exponent
     - 6,545
   * - ctrl_ident_cases
     - Ignored results, rejected Jacobian with hold-off, unsettled K, abandon
       at identification steps 1 to 6
     - 8,018
   * - ctrl_elements
     - Four banks with the switch moving
     - 13,556
   * - ctrl_ident_avg
     - ident_avg_log2 lowered and raised in mid-point, each element keeping
       the value sampled at its own identification start
     - 6,395
   * - ctrl_track_hyst
     - track_hyst lowered below the residual of an element in TRACK, the
       next update bringing it inside the new band
     - 1,968
   * - ctrl_reset
     - Reset mid-update, a result in the first cycle after reset
     - 1,445
   * - ctrl_wd_start
     - Four large start errors, one beyond a bound: no trip, TRACK, a save
     - 24,925
   * - ctrl_wd_restore
     - Save in TRACK, a 40-code plant step, one trip restoring the saved
       codes exactly, re-identification and a new save
     - 10,179
   * - ctrl_wd_adapt
     - The ADAPT limit trips after exactly 12 updates, a wrong-sign Jacobian
       trips the ADAPT metric test first
     - 1,923
   * - ctrl_wd_park
     - trip_limit 3: two rollbacks, then parking at the last good with the
       alarm
     - 2,954
   * - ctrl_wd_no_park
     - trip_limit 0: six rollbacks, never parked
     - 4,677
   * - ctrl_filter
     - Filter exponents 0 to 7 and window sizes from 2^4 to 2^16 at random,
       changed in mid-run, so that k_eff takes every value
     - 26,029
   * - ctrl_seeding
     - Seeding results complete identification and are never applied as
       updates, in ADAPT and in TRACK
     - 4,444
   * - ctrl_reset_converge
     - Reset values, eight optima 50 codes from mid-scale at N = 16,384:
       the half-LSB floor within 10 updates
     - 14,421
   * - ctrl_reset_clean
     - Reset values, N = 1,024 and 16,384 at three levels of error noise:
       no trip, TRACK reached, and at most one code change in 64 TRACK
       windows at 2 LSB of noise or less
     - 147,705
   * - ctrl_reset_step
     - Reset values, a plant step of 51 LSB in ADAPT and one of 24 LSB in
       TRACK after a save, exactly one rollback each
     - 5,439
   * - ctrl_reset_gain
     - Reset values, a plant slope 22 % below the identified one at
       N = 1,024 and an optimum drift of 2.6 codes in TRACK: no trip, codes
       within 1 LSB of the optimum over the last 200 windows
     - 32,160

9. Closed-Loop Tests
====================

The closed-loop tests of dv/tests/loop.list run Nisida-DPD-1, and those of
dv/tests/upkeep.list both builds, against the plant with the loop checker
comparing every result, code, mode and load with the loop model. Convergence
is judged against the optimum of the fit computed in double precision from
the window sums, because the plant's own cubic optimum ignores its
fifth-order terms. Most run at −9 dBFS (see the known issues of the README).
Table 10 lists them.

.. list-table:: Table 10. Closed-loop tests
   :header-rows: 1
   :widths: 25 55 20

   * - Test
     - Stimulus and expected outcome
     - Cycles
   * - loop_converge_16k_dpd1, loop_converge_16k_s2_dpd1
     - Accepted updates to the half-LSB floor from mid-scale, N = 16,384,
       35 dB, target at most 10
     - 935,006 each
   * - loop_accuracy_4k_dpd1, loop_accuracy_16k_dpd1
     - r3 against the NumPy double-precision least squares, target 1/8
       LSB-equivalent
     - 113,910 and 212,209
   * - loop_rotated_88_dpd1, loop_rotated_m92_dpd1, loop_swapped_dpd1
     - Convergence with DAC axes rotated by 88 and −92 degrees and swapped
     - about 935,000 each
   * - loop_rail_bounds_dpd1, loop_rail_beyond_dpd1
     - Optimum beyond the bounds and beyond the rails, TRACK at the bound,
       no trip
     - 143,393 and 203,839
   * - loop_optimum_c03_dpd1, loop_optimum_c05_dpd1
     - Optimum at c + 0.3 and c + 0.5, at most one code change per 64
       accepted windows per axis
     - 2,195,355 and 2,424,956
   * - loop_freeze_ident_dpd1
     - Freeze at identification steps 1 to 6, the centre held on the DAC
     - 74,126
   * - loop_refused_enable_dpd1
     - Start outside the bounds and bounds closer than 2 delta refused,
       exactly 2 delta accepted
     - 42,290
   * - loop_txoff_ident_dpd1
     - TX-off during the last identification solve, hold bound, K written
     - 35,032
   * - loop_adapt_step_dpd1
     - Plant step in ADAPT: one rollback, re-identification, convergence
     - 1,723,716
   * - loop_steps_no_park_dpd1, loop_steps_park_dpd1
     - Plant step between the plus and minus measurements of one axis,
       repeated: trip_limit 0 never parks, trip_limit 2 parks at the last
       good with the alarm
     - 2,024,873 and 872,017
   * - loop_freeze_ident_drain_dpd1, loop_freeze_trip_drain_dpd1
     - Freeze in the drain after the last identification solve and after a
       watchdog trip, the DAC holds the centre or the last good
     - 152,833 and 174,408
   * - loop_disable_ident_dpd1, loop_disable_ident_dpd4
     - Disable during identification and enable again, while frozen and
       not: one abandon, the restoring centre load, a restart from the new
       start codes, every command against the loop model
     - about 600,000

10. Bad-Data Defence Tests
==========================

The tests of dv/tests/defence.list inject faults through the plant and mark
each window that carries one. The checker nsd_defence_checker asserts that
every update comes from a solved window, that every window has one outcome
and one count of its cause, and that no marked window moves a code or a
residual. Table 11 lists them.

.. list-table:: Table 11. Bad-data defence tests
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Stimulus and expected outcome
     - Cycles
   * - defence_reject_2k_dpd1, defence_reject_2k_dpd4
     - 2,000 windows of 1,024 pairs, about a quarter faulty (clipping on one
       and both ADCs, receiver steps of 3 and 6 dB inside the window and at
       1, 20 and 100 pairs before the close, TX gap, idle, constant
       envelope, DC jump, a burst ending one pair before the close). No
       faulty window moves a code or residual, final code within 1 LSB
     - 2,038,248
   * - defence_gain_step_16k_dpd1
     - In TRACK, steps of −3 and −6 dB at 1, 20 and 100 pairs before the
       close, each rejected, bank unchanged
     - 2,314,721
   * - defence_const_env_dpd1
     - A tone of 0.25 of full scale for six windows, with the PAPR and
       occupancy limits off. The phi scale taken from the tone's own level
       leaves its peak \|phi\| at 2^8, below the PHI_SCALE threshold, so
       every whole window is refused with PHI_SCALE, no update
     - 62,694
   * - defence_const_env_loud_dpd1
     - As above at 0.4 of full scale with the crest limit off too. p stays
       clamped at 0, and the clamp margin raises the phi scale threshold
       above the peak \|phi\| of about 2^10, so every whole window is
       refused with PHI_SCALE (RES_SINGULAR is also accepted, for a tone
       beyond the margin's reach), no update. The run is listed in
       dv/tests/audit.list
     - 52,319
   * - defence_one_rail_dpd1
     - Observation I rail held at full scale for five windows, all rejected
     - 40,714
   * - defence_gain_converge_dpd1
     - −6 dB step in ADAPT, undone two windows later, both step windows
       rejected, TRACK within 1 LSB, no trip
     - 1,229,950
   * - defence_burst_end_dpd1
     - Three bursts ending one pair before the close in ADAPT, ABORT, bank
       unchanged
     - 39,555
   * - defence_wd_far_start_dpd1
     - Start codes (60, 200), TRACK within 1 LSB, no rollback or parking
     - 1,267,601
   * - defence_wd_track_step_dpd1
     - PA step in TRACK after a save, one rollback to the last good read
       over SPI, identification, a new save near the new optimum
     - 1,675,369

11. Four-Element and Skew Search Tests
======================================

Table 12 lists the tests of the round robin, the switch and the skew search
in dv/tests/tests.list. The checker nsd_elem_checker asserts that the
element tag, the observed element and obs_sel agree, that a blank starts at
every switch and skew change, and that a bank is written only while the
switch has settled on its element.

.. list-table:: Table 12. Four-element and skew search tests
   :header-rows: 1
   :widths: 25 55 20

   * - Test
     - Stimulus and expected outcome
     - Cycles
   * - elem_switch_delay_dpd4
     - 16 switches at tx_delay 63 with r3 very different per element, every
       pair, outcome and snapshot against the observation model
     - 60,954
   * - elem_starve_dpd4
     - Element 1 always clipped, element 2 in lasting Jacobian alarm, the
       others still reach 8 updates, dwell ends and picks bounded
     - 229,587
   * - elem_bank_settle_dpd4
     - Loads of unobserved elements in TX-off gaps and at boundary strobes,
       no bank written away from its settled element
     - 87,673
   * - elem_converge_16k_dpd4
     - Accepted updates per element to the half-LSB floor, target at most 10
     - 4,426,255
   * - skew_starts_dpd1
     - Search from codes 22, 43 and 31 ends within one code of the best
       code 32, no DAC change during the search
     - 135,829
   * - skew_elements_dpd4
     - Four elements search through the round robin from 22, 27, 38 and 42
     - 184,155
   * - skew_poor_fit_dpd1
     - resid_max at 3 times the aligned residual, a search from 22 converges
       through 36 poor fits with no DAC change
     - 81,524

12. Register Tests
==================

Table 13 lists the tests of dv/tests/regs.list. They type the register map
from the Interface Specification, drive SPI with a master whose edges can be
placed to a fraction of the clk period, and check MISO timing at every edge.

.. list-table:: Table 13. Register tests
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Stimulus and expected outcome
     - Cycles
   * - regs_header_dpd1
     - Every constant of the C register header against the SystemVerilog
       register package (300 values)
     - 6,901
   * - regs_spi_timing_dpd1, regs_spi_timing_dpd4
     - SCLK at 20 MHz at 12 phases against clk, uneven and slow shapes down
       to 1 MHz, MISO within its window, cut words discarded, burst wrap,
       read-only words unchanged
     - 69,100
   * - regs_map_dpd1, regs_map_dpd4
     - All 16,384 addresses read against the map, every read-only or
       unmapped word written and the map read again unchanged
     - 3,153,201
   * - regs_wide_atomic_dpd1
     - PWR_MAX written 40 times during windows between values that differ in
       both words, no torn value judged, read latch of a two-word result
     - 58,079
   * - regs_hist_tlm_dpd1
     - Histogram and telemetry read during windows without and with the
       hold, missed-update count and its clear
     - 49,718
   * - regs_irq_dpd1
     - Every interrupt cause, status and enable, write-one-to-clear
     - 142,204
   * - starve_lowered_limit_dpd1, starve_lowered_limit_dpd4
     - 20 bursts of 400 cycles with 200 of TX-off abort 20 windows at
       STARVE_LIMIT 256. With TX off and every outcome in, STARVE_LIMIT is
       written to 10 with IRQ_ENABLE.STARVE set. STARVE stays clear and irq
       low, also after a W1C. One more aborted window sets STARVE, and irq
       rises exactly once. After a W1C the bit stays clear with TX off.
     - 26,709
   * - regs_reset_dpd1, regs_reset_dpd4
     - Reset mid-window, mid-frame, mid-solve, mid-identification and with a
       load pending, pins held during reset, an SPI access and a pair in the
       first cycle after reset
     - 74,930
   * - regs_high_latch_dpd1, regs_high_latch_dpd4
     - Single-word read frames of PWR_MIN, OCC_MIN and GAP_FLOOR, each
       fetching a next word that is never shifted out, and a frame cut after
       one bit of the PWR_MAX low word. Each high word reads the latched copy
       or the live value that section 5.2 of the Interface Specification gives
     - 11,126
   * - regs_skew_command_dpd1, regs_skew_command_dpd4
     - COMMAND.SKEW_SEARCH written for element 0 (and 0x00F0 in
       Nisida-DPD-1, element 2 in Nisida-DPD-4) while the element
       identifies. The element enters SKEW, measures both neighbours of its
       start code, returns to IDENTIFY within the step budget, and no bound
       checker fires
     - 28,468 and 41,379

13. Target Tests with Chosen Settings
=====================================

The tests of dv/tests/targets.list and elem_targets.list measure the targets
with settings that a user would choose in place of the register reset
values. Table 14 lists them. Their cycle counts are printed in the log of
each run and are not recorded here.

.. list-table:: Table 14. Target tests with chosen settings
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Stimulus and expected outcome
   * - target_converge_16k_{s1,s2,s3,s4}_dpd1, target_converge_16k_dpd4
     - From mid-scale at N = 16,384 and 35 dB, with step_max 15, the ADAPT
       step halved every 8 updates and boundary loads: every element reaches
       the half-LSB floor around its fit optimum within 10 accepted updates.
       The four Nisida-DPD-1 runs differ in their seed.
   * - target_converge_16k_limit_dpd1, target_converge_16k_limit_dpd4
     - As above with step_max 15 and the reset halving schedule. The update
       count is reported and not judged.
   * - target_converge_16k_schedule_dpd1, target_converge_16k_schedule_dpd4
     - As above with the reset step_max and the step halved every 8
       updates. The update count is reported and not judged.
   * - target_reject_2k_dpd1, target_reject_2k_dpd4
     - The fault mix of defence_reject_2k_dpd1 over 2,000 windows at
       N = 1,024, with the poor-fit limit set to twice the median clean
       residual fraction read from telemetry over 32 results and the gain
       tolerance at 16/64 octave. No faulty window moves a code, and the
       final code is within 1 LSB.
   * - target_reject_2k_close_dpd1
     - As target_reject_2k_dpd1 with the poor-fit limit at 1.15 times the
       median clean residual fraction
   * - elem_target_accuracy_4k_dpd4, elem_target_accuracy_16k_dpd4
     - At 2^-11 a3 per code, the smallest supported LSB-equivalent, r3 of
       every solved window of each element within 1/8 LSB-equivalent of the
       double-precision fit of its pairs, over 10 solved windows per element
       at N = 4,096 and 6 at N = 16,384
   * - elem_target_stability_dpd4
     - At −9 dBFS and N = 16,384 with step_max 15, optima 0.3 and 0.5 code
       from a code on each element: once every element is in TRACK, each
       changes each code at most once over its next 64 accepted windows,
       stays in TRACK and never rolls back

14. Phi Scale, Block Gain and Look-Ahead Tests
==============================================

Table 15 lists the tests of dv/tests/obs2.list. They run at the register
reset values, apart from the short-fault tests, which set their own limit,
the gap floor test, which sets its own floor, turns the block level test off
and freezes the DC estimates,
and the phi scale tests, which set occ_min to 0 because the reset occupancy
limit refuses windows below about 0.05 of full scale at N = 1,024. The cycle
counts are those of one run under the simulator.

.. list-table:: Table 15. Phi scale, block gain and look-ahead tests
   :header-rows: 1
   :widths: 30 55 15

   * - Test
     - Stimulus and expected outcome
     - Cycles
   * - phi_scale_{0032,005,010,025,035}_{dpd1,dpd4}
     - At 0.0316, 0.05, 0.10, 0.25 and 0.35 of full scale rms, every window
       carries the scale of its own first 64 pairs, recomputed by the test
       from fe_bus, at its verdict and on every fe_bus entry after the block,
       and 0 on the entries of the block. p lies within one step of the scale
       of a block at the nominal level, and no window, the first included, is
       refused by PHI_SAT or PHI_SCALE. Every one is accepted, except that at
       0.0316 a window whose own power falls below the reset power limit may
       be refused with POWER_LOW.
     - 42,500 to 43,800
   * - phi_sat_reject_dpd1, phi_sat_reject_dpd4
     - x rises fivefold from 0.05 of full scale at pair 100 of a window,
       after its scale block, with the block level test off. The window keeps
       the scale of its quiet block and is refused by PHI_SAT alone, and the
       window after it takes a scale of at most 1 from its own block.
     - 23,000 to 24,500
   * - phi_low_reject_dpd1, phi_low_reject_dpd4
     - x falls by 9 dB at pair 100 of a window, after its scale block, with
       the block level test off and PAPR_MAX at its maximum, which the fall
       would also fail. The window keeps the loud scale of its block and is
       refused by PHI_SCALE alone, CNT_CAUSE of PHI_SCALE counts it, and the
       window after it is accepted at a scale at least three steps higher.
     - 23,000 to 24,500
   * - phi_bursts_dpd1, phi_bursts_dpd4
     - 24 bursts of one closed window at N = 4,096 alternating between -12
       and -18 dBFS, each burst ending 80 pairs after the tail guard of its
       close. At least a quarter of the closed windows are accepted, no more
       than three in a row are refused, and r3 of every accepted window lies
       within 1/8 LSB-equivalent of a double-precision fit of its pairs. The
       accepted fraction, the causes and the r3 distances per level are
       printed.
     - 192,000 to 194,000
   * - phi_bursts_1k_dpd1, phi_bursts_1k_dpd4
     - 40 bursts at N = 1,024 with TX on for 1,374 cycles, so that one window
       closes and the next aborts, and off for 600, alternating between 0.25
       and 0.125 of full scale rms. The acceptance figures of phi_bursts
       apply. The accuracy target covers N = 4,096 and above only, so r3 is
       not judged.
     - 96,800 to 98,100
   * - phi_drop_first_dpd1, phi_drop_first_dpd4
     - Listed in dv/tests/audit.list. 16 drops from two windows at 0.35 of
       full scale rms to one at 0.10 after 600 cycles of TX-off, at
       N = 4,096. Every first quiet window carries the scale of its own first
       64 pairs, is accepted, and is solved within 0.12 (dpd1) or 0.35 (dpd4)
       LSB-equivalent of the double-precision fit, and every loud window
       within 1/8. At least one first quiet window must be solved. Every
       solved window of the bursts is printed as in accuracy_levels.
       Nisida-DPD-1 fails the bound of its first quiet windows and is a known
       failure.
     - 240,000 to 241,500
   * - phi_drop_first_005_dpd1, phi_drop_first_005_dpd4
     - Listed in dv/tests/audit.list. As phi_drop_first, with 16 drops from
       two windows at 0.10 of full scale rms to one at 0.05, three steps of
       p. Every first quiet window carries the scale of its own first 64
       pairs, is accepted, and is solved within 0.69 LSB-equivalent of the
       double-precision fit, and every loud window within 0.12 (dpd1) or
       0.35 (dpd4). The verdict, p, own p and r3 distance of each first
       quiet window are printed, with the worst distance and the count of
       solved first windows.
     - 240,000 to 241,500
   * - phi_drop_first_006_dpd1, phi_drop_first_006_dpd4
     - Listed in dv/tests/audit.list. As phi_drop_first_005, with drops to
       0.06 of full scale rms, two steps of p, and the same bounds.
       Nisida-DPD-1 fails the bound of its loud windows and is a known
       failure.
     - 240,000 to 241,500
   * - phi_drop_first_008_dpd1, phi_drop_first_008_dpd4
     - Listed in dv/tests/audit.list. As phi_drop_first_005, with drops to
       0.08 of full scale rms, one step of p. First quiet windows are
       accepted, and every one that is solved must lie within 0.12 (dpd1)
       or 0.35 (dpd4) LSB-equivalent, the bound of the loud level.
       Nisida-DPD-1 fails this bound and is a known failure.
     - 240,000 to 241,500
   * - accuracy_levels_dpd1, accuracy_levels_dpd4
     - Listed in dv/tests/audit.list. 24 windows at each of 0.25, 0.35,
       0.10, 0.08 and 0.05 of full scale rms with TX on, and 3,000 cycles of
       TX-off between levels, at N = 4,096 and the reset configuration. Each
       solved window is printed with its level, p, the scale of its nominal
       level and its r3 distance from the double-precision fit, and must lie
       within 1/8 LSB-equivalent at 0.25 and 0.35 and within the accuracy
       figures of the README at 0.10, 0.08 and 0.05 (0.33, 0.49 and 1.74 for
       dpd1, 0.33, 0.55 and 1.91 for dpd4). At most half of the windows of a
       level may be refused or left unsolved, and the verdicts are the
       observation checker's to judge.
     - 530,000
   * - accuracy_coarse_010_dpd1, accuracy_coarse_010_dpd4
     - Listed in dv/tests/audit.list. As accuracy_levels, with 32 windows at
       0.10 of full scale alone, on seeds on which windows are solved one
       step below the scale of the level (p = 3 against 4). At least one such
       window must be solved, and every window must lie within 0.33
       LSB-equivalent. In make test-sim the worst is 0.244 (dpd1, four
       windows one step below) and 0.259 (dpd4, five).
     - 140,000
   * - phi_own_edge_dpd1, phi_own_edge_dpd4
     - Listed in dv/tests/audit.list. Bursts of two windows at N = 4,096 at
       0.10, 0.12 and 0.009 of full scale rms. At pair 100 of the second
       window, after its scale block, x falls to a level on a fine grid
       across the edge of the own-level phi scale test. The PHI_SCALE bit of
       every closed window must match the rule and phi_low as formed from its
       own fe_bus pairs, each scaled with the p and m of the entry after the
       scale block, and that p must be the scale of the block.
     - 377,000 to 378,300
   * - phi_switch_dpd4
     - Round robin over four elements at 0.05 of full scale for three
       rounds. Every window carries the scale of its own first 64 pairs, no
       window of any element is refused by PHI_SAT or PHI_SCALE, and every
       element is served. ELEM_PHI_SHIFT of each element reads the p of its
       latest window that completed its scale block. The causes per element
       are printed.
     - 107,700
   * - gap_run_reject_dpd1, gap_run_reject_dpd4
     - gap_run = 10 with the other short-fault limits off, and a 20-pair
       gap in mid-window. The window is refused by GAP_RUN alone, its
       neighbours are accepted and CNT_CAUSE counts it.
     - 23,000 to 24,500
   * - dc_reject_dpd1, dc_reject_dpd4
     - dc_limit = 400 and an offset of 50 counts on the obs_q rail for 256
       pairs. The window is refused by DC alone, as above.
     - 23,000 to 24,500
   * - crest_reject_dpd1, crest_reject_dpd4
     - crest_min = 16 (a peak-to-mean ratio of 2) and a tone at 0.25 of full
       scale over 256 pairs. The window is refused by CREST alone, as above.
     - 23,000 to 24,500
   * - level_reject_dpd1, level_reject_dpd4
     - level_tol = 64 and x lowered to 0.3 of its level over 128 pairs. The
       window is refused by BLOCK_LEVEL alone, as above.
     - 23,000 to 24,500
   * - gap_floor_edge_dpd1, gap_floor_edge_dpd4
     - A block whose mean equals the gap floor, with the engine disabled,
       level_tol = 0, dc_en = 0, the plant's reference offsets set to the
       frozen DC estimates and the reference noise off. A quarter-rate tone
       of 64 counts from pair 288 to pair 415 puts \|x\|^2 = 4,096 in every
       pair of block 5 (pairs 320 to 383). The test checks on fe_bus that the
       block holds the tone in every pair and that every other block and
       every segment lies at or above the floor. With gap_floor = 4,096 the
       window is accepted with an empty mask. With 4,097 it fails GAP first,
       with GAP_RUN in its mask. Both verdicts are read at the ports
       (VERDICT, VERDICT_SEQ and both CAUSE_MASK words under TLM_HOLD) and
       at the qualifier's verdict. Mutant row M40 runs the Nisida-DPD-4
       test.
     - 24,900 (dpd1), 26,200 (dpd4)
   * - short_fault_priority_dpd1, short_fault_priority_dpd4
     - Listed in dv/tests/audit.list. At the reset short-fault limits, with the segment gain test widened,
       three windows carry two short faults each (a 24-pair gap and a
       100-count offset over a segment, the offset and a tone over two
       segments, the tone and x at 0.3 over a segment) and a fourth carries
       x at 0.3 alone. Each window's cause is the lower cause value with the
       other in the mask, the windows after them are accepted, and each of
       the four cause counters reads exactly the one window whose primary
       cause it is
     - 34,100 to 35,400
   * - operating_accuracy_{4k,64k}_fs0032_{dpd1,dpd4}
     - As operating_accuracy_* of Table 16 at -30 dBFS (0.0316 of full
       scale rms), the lowest whole dB above the reset power limit
     - 1.0 M and 0.48 M (dpd1), 1.0 M and 1.46 M (dpd4)
   * - accuracy_4k_occ_off_dpd1, accuracy_4k_occ_off_dpd4
     - As operating_accuracy_4k_fs0032 with occ_min = 0, because the reset
       occupancy limit refuses every window at -30 dBFS and N = 4,096
     - 126,000 (dpd1), 206,000 (dpd4)
   * - block_step_1k_dpd1, block_step_1k_dpd4, block_step_64k_dpd1,
       block_step_64k_dpd4
     - A 3 dB drop over one whole block in mid-window, at N = 1,024 and
       65,536, inside the segment tolerance and caught by the block test
       (status BLOCK_STEP, solved)
     - 22,000 to 23,500 (N = 1,024), 280,000 to 281,500 (N = 65,536)
   * - step_last_pairs_dpd1, step_last_pairs_dpd4
     - A lasting 3 dB drop in the last 20 pairs of a window, caught by the
       look-ahead against the last block
     - 22,000 to 23,500
   * - look_burst_end_dpd1, look_burst_end_dpd4
     - A burst end 8, 30 and 50 pairs after a close with guard_off = 16. The
       closed window's verdict comes within 71 cycles of its last pair, or
       72 when the aborted window's verdict takes that cycle. The aborted
       window's verdict comes 8 cycles after its abort, ahead of the closed
       window's when the cut is earlier, and each window has one verdict
     - 28,900 to 30,200
   * - look_load_blank_dpd1, look_load_blank_dpd4
     - As look_burst_end, with a load blank in place of the burst end
     - 47,900 to 49,200
   * - look_freeze_dpd1, look_freeze_dpd4
     - As look_burst_end, with a freeze in place of the burst end, so the
       next window ends with HALT
     - 29,000 to 30,300
   * - verdict_collide_dpd1, verdict_collide_dpd4
     - guard_on = 0 and tx_en low for one cycle, so that the window opened
       after a close aborts 61 to 65 entries after the close's last pair and
       the window after it opens and halts two entries later. Each aborted
       verdict comes 8 cycles after its end, and the closed window's verdict
       comes at max(t + 8, u + 1, a + 7, t + 71), or one cycle later when an
       aborted verdict takes that cycle (at 61 and 63). qual_seq_busy stays
       high until the closed window's verdict, every window has one verdict,
       and the closed window is accepted with the statistics of its pairs
     - 26,100 to 27,400
   * - step_dwell_end_dpd4
     - A lasting 3 dB step in the last 20 pairs of a dwell's last window,
       caught by the look-ahead. The test waits for the verdicts of both
       that window and the halted one after it, in either order
     - 35,400

15. Operating Configuration Tests
=================================

The tests of dv/tests/operating.list and operating_nightly.list run at the
register reset values, which are the recommended operating configuration. A
scenario sets only N, the element count, boundary loads, the stimulus level,
the plant's optimum and its axis rotation. Table 16 lists them with the
cycle counts that their lists give. The runs of operating_nightly.list run
in make nightly.

.. list-table:: Table 16. Operating configuration tests
   :header-rows: 1
   :widths: 32 48 20

   * - Test
     - Stimulus and expected outcome
     - Cycles
   * - operating_stable_1k_{m15,m12,m9}_{dpd1,dpd4}
     - At −15, −12 and −9 dBFS and N = 1,024: TRACK on every element, then
       200 accepted windows with no rollback, park or re-identification,
       and no axis changing its code twice within 64 accepted windows
     - 0.39 to 0.45 M (dpd1), 1.7 to 2.3 M (dpd4)
   * - operating_stable_16k_{m15,m12,m9}_dpd1,
       operating_stable_16k_{m15,m12,m9}_dpd4
     - As above at N = 16,384. The dpd4 runs are those of
       operating_nightly.list.
     - 4.0 to 4.1 M (dpd1), 17.0 to 17.8 M (dpd4)
   * - operating_converge_16k_{s1,s2,s3,s4}_{dpd1,dpd4}
     - From mid-scale at N = 16,384, 35 dB and −12 dBFS on four seeds:
       every element reaches the half-LSB floor around the plant's
       least-squares optimum within 10 accepted updates
     - 0.94 M (dpd1), 4.1 to 4.9 M (dpd4)
   * - operating_converge_16k_{far_s1,far_s2}_{dpd1,dpd4}
     - As above with the optima placed 44 to 50 codes from mid-scale and
       off the code grid
     - as above
   * - operating_converge_16k_{r88,rm92,swap}_{dpd1,dpd4}
     - As above with the DAC axes rotated by 88 and −92 degrees, and
       swapped at 88 degrees
     - as above
   * - operating_converge_16k_sweep_{s1,s2,s3,s4,s5,s6}_{dpd1,dpd4},
       operating_converge_16k_sweep_{s7,s8,s9,s10,s11,s12}_{dpd1,dpd4},
       operating_converge_16k_sweep_{s13,s14,s15,s16,s17,s18}_{dpd1,dpd4},
       operating_converge_16k_sweep_{s19,s20,s21,s22,s23,s24}_{dpd1,dpd4}
     - As above with each optimum 44 to 50 codes from mid-scale on each
       axis and 0.15 code from the nearest code, the DAC axes rotated by
       0.3 rad, 1.2 rad, 88 or −92 degrees, chosen by the seed, and TX in
       bursts of two windows with gaps of 1,000 to 3,000 cycles. All runs
       but operating_converge_16k_sweep_s6_dpd1 are in
       operating_nightly.list
     - 1.0 M (dpd1), 4.1 to 6.2 M (dpd4)
   * - operating_accuracy_64k_steps_{s1,s2,s3,s4,s5,s6}_dpd1,
       operating_accuracy_64k_steps_{s7,s8,s9,s10,s11,s12}_dpd1,
       operating_accuracy_64k_steps_{s13,s14,s15,s16}_dpd1
     - At N = 65,536 with the power and occupancy limits at 0, the level
       steps from 0.25 to 0.10 and 0.05 of full scale rms after 2 and 3
       solved windows, and 6 windows are solved at 0.05. r3 of every solved
       window within 1/8 LSB-equivalent of the double-precision fit of its
       own pairs, per level. The window open at a step and the first window
       after it are not compared. All runs are in operating_nightly.list
     - 1.0 M
   * - operating_accuracy_{4k,64k}_{fs005,fs010,fs025,fs035}_{dpd1,dpd4}
     - At 0.05, 0.10, 0.25 and 0.35 of full scale rms and 2^-11 a3 per code,
       r3 of every solved window within 1/8 LSB-equivalent of the
       double-precision fit of its own pairs, at N = 4,096 and 65,536
     - 0.12 M and 0.41 M (dpd1), 0.18 M and 1.33 M (dpd4)
   * - operating_track_band_1k_dpd1, operating_track_band_1k_dpd4
     - At −9 dBFS and N = 1,024, every TRACK code of each element within one
       LSB of its least-squares optimum on both axes over 256 accepted
       windows. The Nisida-DPD-1 element has b3 = −0.08 + 0.035j.
     - 0.45 M (dpd1), 2.0 M (dpd4)
   * - operating_stable_1k_{m15,m12,m9}_{s2,s3,s4}_{dpd1,dpd4},
       operating_stable_16k_{m15,m12,m9}_{s2,s3,s4}_{dpd1,dpd4}
     - The stability runs above on three more seeds at each level, so that
       every level and N has four seeds per build. The dpd4 runs at
       N = 16,384 are those of operating_nightly.list.
     - 0.34 to 0.83 M (dpd1, 1k), 2.0 to 3.5 M (dpd4, 1k), 4.0 to 4.1 M
       (dpd1, 16k)
   * - bound_beyond_1k_{d1,d5,d20}_m15_{s1,s2,s3,s4,s5,s6,s7,s8}_dpd1,
       bound_beyond_16k_{d1,d5,d20}_m15_dpd1,
       bound_beyond_1k_m15_{s1,s2}_dpd4, bound_beyond_16k_m15_dpd4
     - At −15 dBFS with a correct Jacobian, the optimum 1, 5 or 20 codes
       above code_max_i = 150 (start 128). In dpd4 elements 0 to 2 lie 1, 5
       and 20 codes above code_max_i and element 3 5 codes below
       code_min_q = 100. Every element reaches TRACK held at its bound, with
       its free axis within one code of its optimum, and stays there for
       100 accepted windows at N = 1,024 and 48 at N = 16,384 with no
       rollback, park or new identification
     - 0.26 to 0.41 M (dpd1, 1k), 1.6 M (dpd1, 16k), 1.5 M (dpd4, 1k)
   * - wd_wrong_sign_q15_{1k,16k,64k}_{dpd1,dpd4},
       wd_wrong_sign_{1k,16k,64k}_{dpd1,dpd4}
     - Element 0 starts delta codes inside code_max_i = 200. A b3 step of
       0.1 between its plus and minus I points turns the measured I column,
       and the fit optimum after the step lies 4 codes below the centre,
       with the Q optimum 15 codes from the centre (q15) or at it. The first
       ADAPT run drives the I code into the bound and ends in one trip by
       TRIP_GROWTH or TRIP_BOUND with no TRACK entry and no save, and the
       second identification converges within one code of the optimum.
       The dpd4 runs at N = 16,384 and the N = 65,536 runs are marked
       nightly. The runs with the Q optimum at the centre other than
       wd_wrong_sign_1k_dpd1 are those of dv/tests/audit.list
     - 0.40 M (q15, dpd1, 1k), 2.2 M (q15, dpd4, 1k), 1.7 M (q15, dpd1,
       16k), 0.20 M (wd_wrong_sign_1k_dpd1), 1.0 M (wd_wrong_sign_1k_dpd4),
       1.7 M (wd_wrong_sign_16k_dpd1)
   * - ident_avg_write_{dpd1,dpd4}
     - Listed in dv/tests/audit.list. IDENT_AVG_LOG2 is lowered from 3 to 1
       after three results of the PLUS_I point, and in a second
       identification raised from 1 to 3 after one. Each identification
       ends after 4 M results of the value sampled at its start, and the
       Jacobian read back equals the model's.
     - 66,000 to 67,000
   * - track_hyst_lower_{dpd1,dpd4}
     - Listed in dv/tests/audit.list. TRACK_HYST is lowered from 0x7FF to
       0x100 while a residual of element 0 in TRACK lies beyond the new
       band, and the next update brings both residuals within
       +-(0.5 + h) codes with no assertion.
     - 142,000 to 231,000
   * - ref_clear_poor_fit_dpd4
     - Listed in dv/tests/audit.list. Element 1 is enabled again while a
       poor fit of element 0, after its reseed with POOR_FIT_RESEED = 1, is
       the last result. REF_VALID and RESID_REF of element 1 read 0, and
       its identification seeds a new reference equal to the mean of its
       first two RES_OK windows.
     - 44,000
   * - wd_exclusion_1k_{dpd1,dpd4}
     - As wd_wrong_sign_q15_1k. At the bound f rises through zero toward
       the outward error, and at least one update there has both axes within
       good_thresh or held but is kept from being good by the settle count
       alone. No such update enters TRACK or saves
     - 0.41 M (dpd1), 1.3 M (dpd4)
   * - wd_reverse_adapt_1k_dpd1
     - Element 0 starts 8 codes inside code_max_i = 160 at its optimum.
       After 24 ADAPT updates the plant reverses the I column and moves the
       optimum 2.3 codes down, so the code walks up one code at a time
       through the old K with f near zero. No TRACK entry or save during the
       walk, one trip at the bound, then convergence to the new optimum
     - 0.39 M
   * - track_reversal_{1k,16k}_{dpd1,dpd4}
     - Element 0 converges 3.7 codes below code_max_i = 150 and saves. The
       plant then reverses the I column and moves the optimum 4 codes down.
       One trip, the codes restored are the last good saved before the
       reversal, and the new identification converges within one code of
       the new optimum. The dpd4 run at N = 16,384 is in
       operating_nightly.list
     - 0.72 M (dpd1, 1k), 2.2 M (dpd4, 1k), 2.7 M (dpd1, 16k), 16.9 M
       (dpd4, 16k)
   * - rollback_optimum_1k_{s1,s2,s3,s4}_dpd1,
       rollback_optimum_1k_m15_{s1,s2,s3,s4}_dpd1,
       rollback_optimum_{16k,64k}_{dpd1,dpd4}
     - Element 0 saves at its optimum, a b3 step of 0.1 trips the watchdog,
       and the step is taken back at the rollback, so the element identifies
       around its last-good codes and enters ADAPT at its optimum. No second
       trip in the following ADAPT run and 16 accepted windows of TRACK. The
       dpd4 run at N = 16,384 and the N = 65,536 runs are in
       operating_nightly.list
     - 0.28 to 1.11 M (1k), 2.5 M (dpd1, 16k)
   * - track_drift_{1k,16k}_{dpd1,dpd4}
     - Every element in TRACK has its optimum placed 0.4 code from its codes
       and then drifting on at the rate that the Controller Specification
       supports (20 codes per second at N = 1,024 for 0.1 s, 2 codes per
       second at N = 16,384 for 0.25 s), up on I and down on Q. Every code
       within one LSB of the moving optimum, no trip. The lag from the
       optimum crossing a half code to the code change is printed. The
       N = 16,384 runs are in operating_nightly.list
     - 8.2 M (dpd1, 1k)

16. Fault-Size Tests
====================

The tests of dv/tests/reject2.list run at the register reset values with
boundary loads. A fault-size test places its fault at the smallest size that
the Qualifier or Solver Specification catches and asserts the cause or
solver status. It then places the fault one step below in a first run and
leaves it out of a second run started from the same plant and reset state.
The window below must leave the codes where its fault-free twin leaves them,
or, if it is rejected, where they were. Table 17 lists the fault kinds. The
runs at N = 1,024 take 120 to 127 k cycles (dpd1) and 320 to 327 k
(dpd4), those at N = 65,536 5.5 to 6.1 M (dpd1) and about 26 M by estimate
(dpd4). The runs at N = 65,536 and the skew starts at N = 16,384 run in
make nightly.

.. list-table:: Table 17. Fault-size tests
   :header-rows: 1
   :widths: 35 65

   * - Tests
     - Fault at its caught size, and one step below
   * - reject2_clip_both_{1k,64k}_{dpd1,dpd4}
     - N/256 + 1 clipped pairs on the observation and reference I rails,
       CLIP (5 pairs at N = 1,024). At N = 65,536 a whole 64-pair block of
       clipped pairs, GAP. Below, one clipped pair fewer.
   * - reject2_clip_one_{1k,64k}_{dpd1,dpd4}
     - As above on the observation I rail alone
   * - reject2_gain_mid_{1k,64k}_{dpd1,dpd4}
     - A receiver step of 0.6 dB from pair 5N/8 to the close, BLOCK_STEP.
       Below, 0.2 dB.
   * - reject2_gain_late_{1k,64k}_{dpd1,dpd4}
     - A step of 1.8 dB over the last 20 pairs of the window, BLOCK_STEP.
       Below, 0.6 dB.
   * - reject2_gain_persist_{1k,64k}_{dpd1,dpd4}
     - A step of 1.0 dB from 20 pairs before the close that lasts,
       BLOCK_STEP. Below, 0.3 dB.
   * - reject2_tx_gap_{1k,64k}_{dpd1,dpd4}
     - x = 0 over a whole 64-pair block, GAP. Below, over all of the block
       but 8 pairs.
   * - reject2_idle_{1k,64k}_{dpd1,dpd4}
     - Whole windows with x scaled by 0.1, POWER_LOW. Below, x scaled by
       0.22 at N = 1,024 and 0.15 at N = 65,536.
   * - reject2_const_env_{1k,64k}_{dpd1,dpd4}
     - A tone at 0.25 of full scale over whole windows, PAPR_LOW. Below, the
       tone from pair 5N/8 to the close.
   * - reject2_dc_jump_{1k,64k}_{dpd1,dpd4}
     - An offset of 24 counts at N = 1,024 and 32 at N = 65,536 on the
       observation I rail for N/16 pairs, poor fit. Below, 8 counts.
   * - reject2_burst_end_{1k,64k}_{dpd1,dpd4}
     - tx_en falls so that pair N − 2 is the last in service, ABORT. Below,
       the burst ends once the tail guard has passed.
   * - reject2_seeding_dpd1, reject2_seeding_dpd4
     - A 10-pair −6 dB receiver dip in every other window of an element
       whose poor-fit reference is collecting, after identification, a
       rollback and a reseed: no seeding result is applied and no code
       moves (143 k and 422 k cycles)
   * - reject2_skew_far_{1k,16k}_{dpd1,dpd4}
     - The skew search from 10 codes off its best code, at N = 1,024 and
       16,384 with the block test at its reset tolerance, converges (68 k
       and 226 k cycles at N = 1,024, 805 k and 3.18 M at 16,384)


17. Fault-Free Twin Tests
=========================

The tests of dv/tests/reject3.list judge every faulty window that the engine
accepts against its fault-free twin, which holds the same pairs without the
fault, observed from the same model state and taken by the controller from
the same state. The observation model computes the twin's verdict and sums
from the plant's fault-free ADC words, the solver model solves them, and the
controller model applies the twin's result to a copy of its own state. The
twin checker nsd_twin_checker then compares the code that the faulty result
commits with the code that the twin's result would commit. The testbench
README defines the twin of each fault kind.

Every test runs at the register reset values at -12 dBFS and 35 dB SNR.
Besides the tx_en delay of 4 cycles that every test sets for the plant's
latency, it sets only N and boundary loads. It reports three counts, which
are faulty windows accepted (qualifier accept and solver status solved),
accepted faulty windows whose code differs from their twin's, and accepted
faulty windows in which a code changed. Each differing window is printed
with its fault kind and duration and the change it made to r3 against one
window's r3 noise. Table 18 lists the tests.

.. list-table:: Table 18. Fault-free twin tests
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - Stimulus and expected outcome
     - Cycles
   * - reject3_target_1k_dpd1, reject3_target_1k_dpd4
     - 2,000 windows at N = 1,024 with a quarter of them faulty, the
       faulty windows spread evenly over the eleven kinds of the testbench
       README (receiver steps over the last 1, 20, 100 and 1,000 pairs,
       ending at the close or lasting, mid-window steps, clipping on both
       ADCs and on one, TX gaps, x gaps, idle, constant envelope, DC jumps
       and bursts ending one pair before the close). No accepted faulty
       window leads to another code than its twin, and every final code
       is within 1 LSB per axis of the plant's least-squares optimum.
     - 2.05 M (DPD-1), 1.89 M (DPD-4)
   * - reject3_steps_16k_dpd1, reject3_steps_16k_dpd4
     - Once every element adapts, receiver steps of ±3 or ±6 dB over the
       last 1, 20, 100 and 1,000 pairs, each once ending at the close and
       once lasting, with two clean windows between faults. No accepted
       faulty window leads to another code than its twin. The final error
       is printed and not judged, because the run ends in ADAPT.
     - 0.92 M (DPD-1), 2.43 M (DPD-4)
   * - reject3_steps_64k_dpd1, reject3_steps_64k_dpd4
     - The same at N = 65,536, in make nightly
     - 3.89 M (DPD-1), 9.66 M (DPD-4)

Table 19 gives the counts of make test-sim on this release, and of make
nightly for the runs at N = 65,536. The final error is the largest distance
of any element's code from the plant's least-squares optimum, per axis.

.. list-table:: Table 19. Twin counts of make test-sim and make nightly
   :header-rows: 1
   :widths: 28 12 12 12 12 24

   * - Test
     - Faulty windows
     - Accepted
     - Differ from twin
     - Code changed
     - Largest final error (LSB)
   * - reject3_target_1k_dpd1
     - 500 of 2,004
     - 62
     - 1
     - 2
     - 0.57
   * - reject3_target_1k_dpd4
     - 501 of 2,006
     - 48
     - 3
     - 7
     - 0.83
   * - reject3_steps_16k_dpd1
     - 8 of 68
     - 1
     - 0
     - 1
     - 0.58, not judged
   * - reject3_steps_16k_dpd4
     - 8 of 178
     - 1
     - 0
     - 1
     - 19.69, not judged (element 3 in ADAPT)
   * - reject3_steps_64k_dpd1
     - 8 of 68
     - 1
     - 0
     - 1
     - 0.41, not judged
   * - reject3_steps_64k_dpd4
     - 8 of 178
     - 1
     - 0
     - 1
     - 19.90, not judged (element 3 in ADAPT)

Both target tests fail on their twin comparison and are listed in
dv/tests/known_failures.list. Their final errors are within 1 LSB. With the
short-fault tests at their reset limits, every x gap, idle window, tone and
TX fault is refused. The windows that differ carry an 8-count offset on one
rail for 64 pairs (one in Nisida-DPD-1, two in Nisida-DPD-4), which moved r3
by 0.5 to 4.1 times one window's r3 noise, or a 3 dB receiver step at the
last pair (0.4 times). Each moved a code by one, once by eight on Q.
Every receiver step, lasting or ending at the close, was rejected or led to
its twin's code.

The tests draw their faults from a generator of the testbench
(dv/model/nsd_random.c) seeded by the test's seed, so the simulator and
Verilator place the same faults. The SPI master model's frame phases still
come from the simulators' own random streams, so register writes land in
other cycles and the windows differ. Under make test-verilator
reject3_target_1k_dpd1 had 100 accepted faulty windows, 3 differing from
their twins and 5 code changes, and reject3_target_1k_dpd4 94, 8 and 15, with
final errors of 0.57 and 0.59 LSB. Both fail as under the simulator, and the
step runs at N = 16,384 pass in both.

18. Review Case and Coverage Gap Tests
======================================

The tests of dv/tests/cover.list run the review cases of findings 14 and 16
at the top level and reach cover points that the other lists leave unhit.
The tests of dv/tests/cover2.list give a directed stimulus and a check of
its own to every cover point that, among the tests of
dv/tests/coverage_tests.list, only a random observation test or no test
(c_phi_block_before_open) hit, as counted under the simulator. They also
trip each test of the watchdog (Controller Specification, section 11.2) in
a short run, exercise the held-at-bound rule on the I axis at its upper
bound and on the Q axis at its lower bound, and judge the gap-run, crest,
block level and growth floor limits at a window length where they scale
with L. They read the trip cause, centre errors, held flags, cause masks
and counters through the registers. Each runs in both builds, with element
0 alone enabled in the four-element build, except the switch test, whose
point exists in Nisida-DPD-4 only. The loop checker compares every result,
code, mode and load with the loop model throughout. Table 20 lists them with
the cycle counts of the simulator run.

.. list-table:: Table 20. Review case and coverage gap tests
   :header-rows: 1
   :widths: 30 52 18

   * - Test
     - Stimulus and expected outcome
     - Cycles
   * - ident_txoff_solve_dpd4
     - N = 1,024 and tx_delay = 63. tx_en falls at the accept verdict of
       element 0's last identification window, while its solve runs. The
       Jacobian job runs in the drain, K is written before HOLD, HOLD comes
       within d + 832 cycles of TX-off, obs_sel stays on element 0 through
       the drain, and every element reaches ADAPT after the burst resumes
     - 159,606
   * - ident_txoff_job_dpd4
     - As above, with tx_en falling once element 0 has requested its
       Jacobian job and a switch is pending. obs_sel moves only after the K
       write, within one cycle of HOLD entry
     - 159,615
   * - ident_centre_unobserved_dpd4
     - Boundary loads stop before element 0's last identification result,
       so K is written while its centre waits for a load and the receiver
       moves to another element. The next boundary loads the centre with
       obs_sel elsewhere, and element 0 enters ADAPT unobserved
     - 154,705
   * - track_all_4k_dpd4
     - N = 4,096 from mid-scale. Every element reaches TRACK without a
       rollback, and its codes lie within one code of the fit optimum of
       its windows taken in TRACK
     - 1,548,906
   * - wd_wrong_sign_max_dpd1, wd_wrong_sign_min_dpd1
     - N = 4,096 and delta = 16, with the centre 16 codes inside
       code_max_i = 200 or code_min_i = 56. A b3 step of 0.1 between the
       plus and minus I points turns the measured I column and leaves the
       fit optimum 6 codes from the centre, away from the bound. ADAPT
       drives the I code into the bound and never enters TRACK, the
       watchdog trips once, and the second identification converges within
       one code of the fit optimum
     - 449,211 and 422,030
   * - wd_wrong_sign_max_delta8_dpd1
     - As wd_wrong_sign_max_dpd1 at the reset delta of 8, with the centre
       8 codes inside code_max_i and the fit optimum 4 codes below it. A
       known failure, described below
     - 245,518
   * - solve_out_of_range_dpd1
     - A cubic term of 12 full-scale units at −24 dBFS puts r3 past the
       format's range of 8, and every accepted window ends as out of range
     - 25,099
   * - regs_coincide_dpd1r
     - N = 16 with overruns and STARVE_LIMIT = 1. 400 W1C writes of the
       STARVE bit and 400 CNT_CLEAR commands at random gaps during traffic,
       so that some take effect in the cycle of a STARVE event or a counted
       event (Interface Specification, section 7). A CODE_MIN_I write
       while enabled is then dropped and sets ERROR.LOCKED_WRITE
     - 138,970
   * - tail_short_dpd1r
     - WIN_LOG2 = 4 written during a first window of 1,024 pairs with
       GUARD_OFF = 0, and of 256 pairs with GUARD_OFF = 1, then 24 windows
       of 16 pairs, all rejected on mean power. Every verdict matches the
       observation model and HOLD comes within d + 832 cycles of TX-off
     - 34,880
   * - skew_avg_lower_dpd1
     - Skew search of element 0 from code 30 with the plant's optimum at 36
       and 1/8 sample per code. SKEW_AVG_LOG2 goes from 3 to 1 when the
       upper point has 7 of its 8 results. The obs_skew path, the code of
       every taken result and the end code match a model of the Skew Search
       Specification fed by the unit's inputs
     - 46,250
   * - cover_phi_clamp_{dpd1,dpd4}
     - x at 0.005 of full scale rms with the power, gap and occupancy limits
       off. Every window, the first included, takes p = 15, the clamp, from
       its own scale block, is not refused by PHI_SCALE or PHI_SAT, and
       VERDICT_SEQ and PHI_SHIFT(0) read 15. After gaps in tx_en, four
       windows at 0.36 and four at 0.5 of full scale rms take p = 0 with a
       margin of 1 or 2 (both seen), are not refused by PHI_SCALE, and
       VERDICT_SEQ and PHI_SHIFT(0) then read 0. The p and m of every window
       match its own scale block (c_phi_shift_high, c_phi_margin,
       c_phi_margin_top, phi 15 without saturation, phi_shift bins 0 and 15)
     - 44,004 and 45,273
   * - cover_phi_gap_{dpd1,dpd4}
     - Bursts alternate between 0.05 and 0.2 of full scale rms, where p is
       about 7 and 1, with three gaps of 2,000 cycles in tx_en. In each gap
       PHI_SHIFT(0) reads the p of the last window that completed its scale
       block. The first closed window after the gap takes the p of its own
       scale block, not the one read in the gap, and is accepted
       (c_phi_back_to_back)
     - 33,570 and 34,841
   * - cover_guard_zero_{dpd1,dpd4}
     - guard_off = 0, so the tail event comes in the close slot. tx_en falls
       right after a close three times, and each closed window is accepted.
       CNT_CAUSE(TAIL) reads 0 (tail_with_last_pair, c_tail_at_close)
     - 30,440 and 31,706
   * - cover_singular_{dpd1,dpd4}
     - A tone of 0.625 of full scale, 2.5 times the rms of the block before
       the open, replaces x from a window's first pair, with the PAPR, crest
       and occupancy limits off. The window is accepted and solved as
       ill-conditioned, and CNT_STATUS(SINGULAR) counts it
       (result_cg.status ill-conditioned)
     - 23,223 and 24,483
   * - cover_dc_odd_{dpd1,dpd4}
     - N = 2,048. An offset of 60 counts on obs_i over 256 pairs exceeds the
       segment limit D(8) = 11,584 and not the window limit. The window is
       refused by DC alone, its neighbours are accepted, VERDICT and
       CAUSE_MASK_HI read under TLM_HOLD give cause DC, and CNT_CAUSE(DC)
       counts it (DC cause bins, window length 2,048)
     - 26,032 and 27,301
   * - cover_n32_{dpd1r,dpd4r}
     - WIN_LOG2 = 5 in the reduced build. Every verdict carries L = 5 in its
       tag and in VERDICT, and windows of 32 pairs are accepted
       (verdict_cg.length n32)
     - 20,200 and 21,465
   * - cover_release_phase_{dpd1r,dpd4r}
     - N = 16 with the limits opened. One-cycle drops of adc_valid at
       seeded random gaps of 16 to 300 cycles move the closes against the
       solver's release until a close is captured in the cycle after a
       release and a close report meets a release (release_and_capture,
       close with release)
     - 23,158 and 20,671
   * - cover_switch_open_dpd4
     - settle_cycles = 0 and dwells of two windows. The slots of a switch
       drain are in service without a pair, so the first window of the next
       element opens in the slot after one. Six switches reach every
       element (c_phi_block_before_open)
     - 25,826
   * - cover_trip_limit_{dpd1,dpd4}
     - −9 dBFS, identification from two windows per point, optimum 30 codes
       away, adapt_limit = 3 and trip_limit = 2. At k = 6 the limit acts as
       3 · 2^(keff − 5) = 6 updates, and the first trip comes at the sixth
       ADAPT update. The ADAPT limit trips twice: one rollback, a second
       identification, then parking. TRIP_CAUSE
       reads 2, STATE shows PARKED with ALARM, the DAC holds the start codes,
       IRQ_STATUS has ROLLBACK and ALARM, and CNT_ROLLBACKS reads 2
     - 54,739 and 56,002
   * - cover_trip_metric_{dpd1,dpd4}
     - Optimum 3 codes from the centre, ADAPT step 1/64, growth floor at 16
       codes. A b3 step moves the optimum 40 codes in ADAPT, the one-window
       test trips, TRIP_CAUSE reads 1 and the trip commits the start codes
     - 32,827 and 34,089
   * - cover_trip_growth_{dpd1,dpd4}
     - k = 0, ADAPT step 1/64, one-window test off, optimum 3 codes from the
       centre and then moved to 12 codes. No trip in eight updates with
       WD_FLOOR_F at 16 codes. After WD_FLOOR_F is written to 2 codes the
       growth test trips within W + 2 updates, and TRIP_CAUSE reads 3
     - 41,313 and 42,582
   * - cover_trip_bound_{dpd1,dpd4}
     - k = 0, code_max_i = 140, optimum 4 codes below the centre, so
       CENTRE_ERR_I is negative. A b3 step at ADAPT entry puts the optimum
       10 codes beyond the bound. The I code reaches the bound with f
       outward against the centre error, HELD_I stays clear, the bound test
       trips, TRIP_CAUSE reads 4 and the trip commits the start codes
     - 32,441 and 34,004
   * - cover_trip_bound_q_{dpd1,dpd4}
     - As cover_trip_bound_dpd1 on the Q axis against code_min_q = 116, with
       the optimum 4 codes above the centre and then 10 codes below the
       bound. HELD_Q stays clear, CENTRE_ERR_Q is positive and TRIP_CAUSE
       reads 4
     - 32,739 and 33,710
   * - cover_held_track_{dpd1,dpd4}
     - k = 3, code_max_i = 140, I optimum 5 codes beyond it. The I axis is
       held at the bound, the element enters TRACK and saves 140 as last
       good. STATE shows TRACK with HELD_I, CENTRE_ERR_I reads about 15
       codes and GOOD_I 140. A b3 step then moves the optimum 25 codes
       inward, the TRACK growth test trips, TRIP_CAUSE reads 3 and the trip
       commits I code 140
     - 111,111 and 68,208
   * - cover_held_q_{dpd1,dpd4}
     - As cover_held_track_dpd1 on the Q axis against code_min_q = 116, with
       the Q optimum 5 codes below it. STATE shows TRACK with HELD_Q,
       CENTRE_ERR_Q reads about −17 codes and GOOD_Q 116, and the TRACK
       growth test trips after the optimum moves 30 codes inward
     - 113,178 and 101,701
   * - cover_held_lost_{dpd1,dpd4}
     - As cover_held_track_dpd1, with the b3 step moving the optimum 25
       codes further beyond the bound. The I axis stays at its bound with f
       outward, loses its held flag at the first update above the TRACK
       growth threshold, and the growth test trips and commits I code 140
     - 66,643 and 78,877
   * - cover_short_4k_{dpd1,dpd4}
     - N = 4,096, so the gap-run limit is 2 gap_run = 32 pairs. A 24-pair
       gap passes, a 40-pair gap in the next window fails GAP_RUN alone, and
       a tone of 0.25 of full scale over 700 pairs covers a whole 512-pair
       segment of the third window and fails CREST alone. With the block
       level test turned on, x at 0.3 of its level over 128 pairs of a later
       window lowers a whole block past the tolerance of 90 at L = 12 and
       fails BLOCK_LEVEL alone. CAUSE_MASK_HI and the three cause counters
       agree
     - 46,922 and 48,187
   * - cover_floor_4k_{dpd1,dpd4}
     - N = 4,096 and k = 0, so the square of the growth floor falls by 2^-2
       and WD_FLOOR_F of 16 codes acts as 8 codes. An optimum 6 codes away
       does not trip in eight ADAPT updates, one 12 codes away trips the
       growth test, and TRIP_CAUSE reads 3
     - 101,441 and 102,704
   * - cover_alone_{dpd1,dpd4}
     - An offset of 1,000 counts on obs_i for 8 pairs clips only those
       pairs, above the 4 that clip_frac allows, and the window fails CLIP
       alone, with CLIP_PAIR and CLIP_RAIL(2) reading 8 under TLM_HOLD. With
       the gap-run and block level tests off, a 160-pair gap covers a whole
       block of a later window, which fails GAP alone. The offset from two
       pairs before a close for 12 pairs leaves the closing window accepted
       and clips the first pair of the next, which fails CLIP (cause bins of
       CLIP and GAP alone, clipped_first_pair)
     - 26,236 and 27,508
   * - cover_ident_fail_{dpd1,dpd4}
     - The plant's Q DAC level is zero, so the measured Q column is noise
       alone, and with JAC_TAU at 1/4 and four windows per point the
       Jacobian is rejected. STATE shows IDENTIFY in its hold-off with ALARM,
       IRQ_STATUS has IDENT_FAIL and ALARM, and CNT_IDENT_FAIL reads 1. With
       the Q axis restored the retry after IDENT_HOLDOFF = 4 results
       identifies and enters ADAPT (Jacobian rejected, identification
       failed)
     - 57,231 and 58,499
   * - cover_gap_run_long_{dpd1,dpd4}
     - N = 16,384 and gap_run = 1,023, so the run limit is 4,092 pairs.
       x = 0 over a whole window makes every pair low, so the run passes the
       limit and reaches the longest run the counter holds, and the window
       fails GAP_RUN beside GAP, while the window before it is accepted
     - 99,557 and 100,820
   * - cover_status_{dpd1,dpd4}
     - Every element enabled, DWELL_RESULTS = 0 (one result per dwell) and
       three gaps in tx_en. RUN_STATUS reads RUN, and in HOLD reads HOLD with
       the observed element and no open window or tail. NEXT_SEQ follows the
       last window opened, and CNT_SWITCHES, CNT_HOLDS, CNT_LOADS, CNT_STALE
       and CNT_RESEEDS equal the switches of the element checker, the HOLD
       entries and reseeds of the loop model, the cycles with dac_load and
       the stale events. No dwell takes more than one result
     - 49,118 and 43,801
   * - stale_after_aborts_{dpd1,dpd4}
     - ADAPT with boundary loads and guard_off = 0. A pending load is
       granted so that the settle blank starts on the slot after a window's
       last pair, and adc_valid then alternates, so that a window opens and
       aborts every two slots after the blank. 68 windows have opened since
       the load when the window's RES_OK result arrives 198 cycles after its
       last pair on fe_bus. The result raises one stale event and no update,
       the committed code stays, and CNT_STALE equals the stale events
     - 30,561 and 31,833

wd_wrong_sign_max_delta8_dpd1 holds a wrong-sign I column with the code
next to the centre at a bound. With the centre delta codes inside a bound
and the optimum d codes from the centre on the side away from the bound, the
pinned code is d + delta codes from the optimum. The one-window ADAPT test
alone trips only when that exceeds both the 16 LSB of wd_floor and 2d (the
fourfold metric gain over the reference taken at the centre), which needs
16 − delta < d < delta, so for delta of 8 or less it never trips. The test
passes with the filtered growth and bound tests of the revised watchdog
(Controller Specification): the first ADAPT reaches the bound, never enters
TRACK, and ends in one rollback, after which the element identifies again
and settles at the fit optimum.

19. Short-Fault Sizes and Rejection Target
==========================================

19.1 Fault sizes
----------------

The smallest refused size of each fault kind is set by one rule: a fault of
that size moves one window's r3 by half of one window's r3 noise at
N = 1,024 and -12 dBFS. dv/model/fault_effect.c measures it without the RTL.
It compiles the plant, the observation model and the solver model into one
program, runs one element at the register reset values and 35 dB SNR, and
saves the state of plant and models just before the tenth window after
reset. Each fault trial restores that state, places the fault and solves the
window with every solver test off, so the faulty window and its fault-free
twin share the stimulus, the noise samples, the DC estimate and the phi scale
exactly, and the solve is the bit-accurate one. The effect is the magnitude
of the difference of the two complex r3 values, in units of one window's r3
noise per axis as the twin checker defines it (2.51 LSB-equivalent at the
optimum). Forty seeds, each a different offset into a 2^20-pair stream, give
every size, at two code points: the least-squares optimum and the start code
128, where r3 is about 45 LSB. The receiver steps over the last pairs of a
window stand for both the step that ends at the close and the lasting step,
because the window holds the same pairs. TX gaps and burst ends abort the
window or fail its tail guard at any size, so they have no size.

The program also forms the four statistics of the short-fault tests
(Qualifier Specification, section 9) from the pairs on fe_bus, for clean
windows at -15, -12 and -9 dBFS and for every faulty window, so that the
clean refusal rate of any set of limits can be read off. The results are
committed as dv/tests/cases/fault_sizes.tsv, which holds the effect of every
size with its spread and the refusals by the tests of the qualifier and
solver, and dv/tests/cases/fault_clean_stats.tsv. They are regenerated by

.. code-block:: sh

   gcc -O2 -Idv/model -o build/fault_effect dv/model/fault_effect.c -lm
   python3 dv/stim/gen_stim.py --seed 11 --pairs 1048576 --rms-dbfs -12 --out build/stim_m12.bin
   build/fault_effect --stim build/stim_m12.bin --seeds 40 --limits 16,512,16,80 \
       --out dv/tests/cases/fault_sizes.tsv

and, for the clean statistics, by --clean WINDOWS --log2n L on streams at
each level (seed 12 for -15 and -9 dBFS). Table 21 gives the smallest size
of each kind at which the mean effect reaches one half.

.. list-table:: Table 21. Smallest sizes by the half-noise rule, N = 1,024
   :header-rows: 1
   :widths: 46 14 20 20

   * - Fault
     - Unit
     - Smallest size
     - Mean effect there
   * - Receiver step over the last pair
     - dB
     - 3
     - 0.55
   * - Receiver step over the last 20 pairs
     - dB
     - 0.5
     - 0.64
   * - Receiver step over the last 100 or 1,000 pairs
     - dB
     - 0.2
     - 0.69, 0.55
   * - Receiver step from mid-window, or of 256 pairs inside it
     - dB
     - 0.1
     - 0.68, 0.54
   * - Receiver step of 64 pairs inside the window
     - dB
     - 0.2
     - 0.56
   * - Receiver step of 10 pairs inside the window
     - dB
     - 0.5
     - 0.56
   * - x raised 3 times, both ADCs clip on peaks
     - pairs
     - 1
     - 0.94
   * - Receiver gain +12 dB, observation ADC clips on peaks
     - pairs
     - 1
     - 2.5
   * - Rail offset that clips one or both ADCs
     - pairs
     - none up to 128
     - 0.42 at 128
   * - x gap, or x at 0.1
     - pairs
     - 128
     - 0.53, 0.50
   * - Tone of 0.25 or 0.088 of full scale over the last pairs
     - pairs
     - 256
     - 0.76, 0.84
   * - x raised over 16 pairs
     - dB
     - 4
     - 0.92
   * - x raised over 64 pairs
     - dB
     - 2
     - 0.54
   * - Offset step for 64 pairs (reference, observation rail)
     - counts
     - 8, 4
     - 0.84, 0.56
   * - Offset step for 256 pairs (reference, observation rail)
     - counts
     - 4, 2
     - 0.98, 0.65
   * - Lasting offset from the window's first pair
     - counts
     - 1
     - 0.50, 0.59

Note that the effect of a fault grows with the square root of the pairs it
covers, so the rule gives small sizes for long faults. A window lowered as a
whole by 1 dB moves r3 by 0.85 of the noise, because the plant's fifth-order
term makes the fitted cubic depend on the drive level. That is a change of
operating point and not a fault, so idle is judged only below the accepted
level range.

19.2 Tests
----------

The tests of dv/tests/reject4.list use the twin checker of section 17 and
add four kinds to it: receiver pulses that start and end inside a window,
raised x, a weak tone and a lasting offset, which joins the twin once the
window and its look-ahead have closed, as a lasting receiver step does. The
target draws every fault from the size of Table 21 up, so a fault that the
rule calls harmful and that no test refuses is judged against its twin. A
window below a stated size is reported against its twin without failing the
test. Table 22 lists the tests.

.. list-table:: Table 22. Short-fault size and target tests
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - Stimulus and expected outcome
     - Cycles
   * - reject4_sizes_1k_dpd1, reject4_sizes_1k_dpd4
     - Once every element adapts, each fault of the short-fault tests at
       the size that the Qualifier Specification states as refused at the
       reset values, then one size below it, with two clean windows
       between faults: an x gap, x at 0.1, a tone anywhere and over a
       whole segment, x raised over a whole block and over 16 pairs, an
       offset over a whole segment, a lasting offset from the window's
       second pair and a 10-pair receiver dip. Every window at the stated
       size carries the cause of its test in the cause mask, or for the
       dip is solved as a block step, and every window below it is printed
       with its outcome and its code against its twin's
     - 0.13 M (DPD-1), 0.25 M (DPD-4)
   * - reject4_rule_{gap,idle,tone,raise64,raise16,dc_step,dc_lasting,dip10}_1k_{dpd1,dpd4},
       reject4_reset_{gap,idle,tone,raise64,raise16,dc_step,dc_lasting,dip10}_1k_{dpd1,dpd4}
     - Once every element adapts, four windows carry one fault kind of the
       Qualifier Specification's fault size table, at the size by the
       half-noise rule (rule) or at the size refused at the reset values
       (reset), placed as the table places it: anywhere in the window, over
       a whole block or segment after the first, 16 pairs inside one block,
       after the first block, or from the window's second pair on for a
       lasting offset. Where the table gives two forms, every other window
       takes the second, and tones alternate between 0.25 and 0.088 of full
       scale. Two windows follow one size below. Every window at the size
       carries the cause of the table's test in its mask, or for the dip is
       solved as a block step, and every window below is printed with its
       outcome and its code against its twin's. The rule runs of raised x,
       offsets and the dip are expected to fail, because the table states
       that their tests do not meet the rule
     - 71,400 to 109,500 (DPD-1), 176,600 to 224,300 (DPD-4)
   * - reject4_target_1k_dpd1, reject4_target_1k_dpd4
     - 2,000 windows at N = 1,024 with a quarter of them faulty. Every
       other faulty window takes the next kind of section 17, and the rest
       take the 19 variants in turn, each with a size drawn evenly in the
       logarithm from its smallest refused size up, lasting receiver steps
       and offsets included. No accepted faulty window leads to another
       code than its twin, and every final code is within 1 LSB per axis of
       the plant's least-squares optimum. The counts are printed per kind
     - 2.06 M (DPD-1), 1.88 M (DPD-4)
   * - reject4_clean_{1k,16k,64k}_{m15,m12,m9}_dpd1
     - Clean windows at -15, -12 and -9 dBFS at the register reset values,
       2,000 at N = 1,024 and 400 at N = 16,384 and 65,536 (65,536 in make
       nightly). Each of the gap-run, DC, crest and block level tests
       refuses at most one window in 200, counted by its bit in the cause
       mask. The qualifier is the same in both builds, so the rates are
       measured in Nisida-DPD-1 only
     - 2.07 M, 6.57 M and 26.2 M

19.3 Results
------------

The runs below are make test-sim on the register reset values, with the
short-fault limits at gap_run 16, dc_limit 512, crest_min 16 and
level_tol 80. No short-fault test refused a clean window in any run, which
meets the allowance of one in 200. Table 23 gives the refusals per test.

.. list-table:: Table 23. Clean windows refused by the short-fault tests
   :header-rows: 1
   :widths: 30 20 50

   * - Test
     - Windows
     - Refused by gap run, DC, crest, block level
   * - reject4_clean_1k_{m15,m12,m9}_dpd1
     - 2,000 each
     - 0, 0, 0, 0 at each level
   * - reject4_clean_16k_{m15,m12,m9}_dpd1
     - 400 each
     - 0, 0, 0, 0 at each level
   * - reject4_clean_64k_{m15,m12,m9}_dpd1
     - 400 each
     - 0, 0, 0, 0 at each level (make nightly)

The statistics of the same tests in dv/tests/cases/fault_clean_stats.tsv,
taken from the models, put the nearest clean window at 2 pairs of the
gap-run limit of 16, at 475 of the DC limit of 512 (-9 dBFS, N = 1,024), at
a crest of 22.2 against 16, and at a level step of 77 against 80 at
N = 1,024 and 97 against 110 at N = 65,536.

In reject4_sizes_1k, five of the nine stated sizes were refused by their own
test in Nisida-DPD-1 and six in Nisida-DPD-4. In both, the 16-pair x gap
(gap run), x at 0.1 over 127 pairs (block level), the tone over 255 pairs
and over a whole segment (crest) and x raised 3.8 dB over a whole block
(block level) were refused. x raised 8.1 dB over 16 pairs was accepted and
solved in both builds, because its pairs were weaker than the block's
average, which lowers its level step below the limit. The 45-count offset
over a whole segment was solved as a block step in both, because 45 counts
over 128 pairs lie just below the segment limit, and the 16-count lasting
offset was refused as a poor fit and not by the DC test, because the front
end's DC filter removes about a tenth of it within the window, so the window
sum stays below the limit. The 1.5 dB 10-pair dip was solved as a block step
in Nisida-DPD-4 and as a clean window in Nisida-DPD-1. No window one size
below its stated size led to another code than its twin in Nisida-DPD-1,
and three did in Nisida-DPD-4. Earlier runs on the same RTL with other fault
draws refused the 8.1 dB raise by the level test or by PAPR_HIGH and the
segment offset by the DC test, so these outcomes depend on where the fault
falls.

Table 25 gives the directed runs of each kind at the size by the half-noise
rule and at the size that the Qualifier Specification states as refused at
the reset values (make test-sim, reject4_rule and reject4_reset tests). Each
cell counts the four windows at the size that carried the cause of the
table's test in their mask, or for the dip were solved as a block step, in
Nisida-DPD-1 and Nisida-DPD-4. The gap, x at 0.1, tone, whole-block raise
and dip runs at the reset sizes pass. x raised 11 dB over 16 pairs was
refused in every window, but in three of the eight by CLIP or PAPR_HIGH
without BLOCK_LEVEL. The 50-count segment offsets and the 18-count lasting
offsets not refused by DC were solved as block steps, so no window at a
reset size was applied. At the rule sizes the block level and DC tests
refused none of the raised x and offset windows, and the spans refused
three of the four 1 dB dips in each build, as the fault size table leads
one to expect.

.. list-table:: Table 25. Directed fault sizes, windows refused by their own test
   :header-rows: 1
   :widths: 28 18 14 22 18

   * - Fault
     - Rule size
     - Refused (DPD-1, DPD-4)
     - Reset size
     - Refused (DPD-1, DPD-4)
   * - x gap
     - 128 pairs
     - 4, 4
     - 16 pairs
     - 4, 4
   * - x at 0.1
     - 128 pairs
     - 4, 4
     - 127 pairs, 64 over a block
     - 4, 4
   * - Tone of 0.25 or 0.088
     - 256 pairs
     - 4, 4
     - 255 pairs, 128 over a segment
     - 4, 4
   * - x raised over 64 pairs
     - 2 dB
     - 0, 0
     - 6 dB over a block
     - 4, 4
   * - x raised over 16 pairs
     - 4 dB
     - 0, 0
     - 11 dB inside a block
     - 3, 2
   * - Offset step on one rail
     - 8 counts for 64 pairs, 4 for 256
     - 0, 0
     - 50 counts over a segment
     - 2, 3
   * - Lasting offset on one rail
     - 1 count
     - 0, 0
     - 18 counts
     - 1, 1
   * - Receiver dip of 10 pairs
     - 1 dB
     - 3, 3
     - 4 dB after the first block
     - 4, 4

Table 24 gives the counts of the rejection target per kind. The final error
was at most 0.64 LSB in Nisida-DPD-1 and 0.59 LSB in Nisida-DPD-4, within the
target of 1 LSB. Both runs fail on their twin comparison.

.. list-table:: Table 24. reject4_target_1k, faulty windows per kind
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Kind
     - DPD-1 windows, accepted
     - DPD-1 differ, changed
     - DPD-4 windows, accepted
     - DPD-4 differ, changed
   * - gain_close
     - 79, 29
     - 0, 0
     - 81, 21
     - 1, 3
   * - gain_keep
     - 24, 0
     - 0, 0
     - 24, 0
     - 0, 0
   * - gain_mid
     - 35, 3
     - 0, 0
     - 37, 2
     - 0, 0
   * - gain_pulse
     - 40, 15
     - 1, 1
     - 41, 10
     - 1, 1
   * - clip_both
     - 36, 18
     - 1, 1
     - 31, 18
     - 1, 4
   * - clip_one
     - 34, 6
     - 0, 0
     - 33, 4
     - 0, 0
   * - tx_gap
     - 22, 0
     - 0, 0
     - 24, 0
     - 0, 0
   * - gap
     - 34, 0
     - 0, 0
     - 34, 0
     - 0, 0
   * - idle
     - 37, 0
     - 0, 0
     - 40, 0
     - 0, 0
   * - const_env
     - 36, 0
     - 0, 0
     - 35, 0
     - 0, 0
   * - tone
     - 13, 0
     - 0, 0
     - 14, 0
     - 0, 0
   * - x_raise
     - 26, 18
     - 0, 1
     - 28, 17
     - 1, 1
   * - dc_jump
     - 49, 21
     - 0, 1
     - 47, 19
     - 1, 1
   * - dc_offset
     - 13, 8
     - 0, 0
     - 11, 7
     - 3, 4
   * - burst_end
     - 22, 0
     - 0, 0
     - 20, 0
     - 0, 0
   * - Total
     - 500, 118
     - 2, 4
     - 500, 98
     - 8, 14

The ten windows that differ carried a 0.21 dB receiver pulse over 256 pairs
and x raised 3 times over 2 pairs (Nisida-DPD-1), and lasting offsets of 2.1,
2.1 and 6.4 counts, an 8-count offset for 64 pairs, x raised 4.95 dB over 16
pairs, x raised 3 times over 7 pairs, a 1.56 dB 10-pair pulse and a 4.1 dB
step at the last pair (Nisida-DPD-4). Each moved r3 by 0.3 to 3.1 times one
window's r3 noise and a code by one to three. All lie between the size of
Table 21 and the size that the short-fault and block tests refuse.

20. Continuous Integration
==========================

.ci/run installs the Debian packages that the checks use, fails when a tool
is missing, and runs make ci, which holds the per-landing checks: lint, docs,
elab, formal, test-sim, coverage, compare-cover and mutants. Two targets run
at once (make -j2). The test runs, the Verilator builds and runs, the mutant
runs and the proof tasks of both draw on one pool of JOBS slots in
build/slots, where JOBS is the number of cores that nproc reports, so that
the two targets together never run more simulations and proofs than there
are cores. A slot is a lock on a file, which the kernel releases when its
holder ends. Each proof task runs as its own job with a limit of
FORMAL_TIMEOUT (3,600 s). dv/run_tests.py starts the tests longest first, by
the processor seconds recorded in dv/tests/test_times.tsv, and a test that
is not recorded there counts a tenth of its time-out. The table is
generated from the results of a run with ``dv/run_tests.py --save-times
dv/tests/test_times.tsv --from-results build/test/results.tsv``. Every proof
task and test run reports its wall-clock and processor time, and every test
run ends with its total in processor minutes. Tests marked nightly,
synthesis, layout and the netlist checks stay outside make ci.

make coverage runs the breadth list on the coverage models (section 4), and
compare-cover then compares the outcome of each of those tests with its
outcome in make test-sim. A test missing from either run, or ending
differently, fails it. make test, the Verilator run of every per-landing
list and its comparison with make test-sim, adds about the processor time
of make test-sim again, so it runs outside make ci, beside make nightly. It
has not been run over every list on the present sources. The 148 tests of
the coverage list run under both in every per-landing run, and the register
map, defence and rejection target runs, two operating tests and one test of
the reduced build have run under both before. Every one ended the same way.

The whole run of the present sources, .ci/run on a clean clone with an
empty HOME, took 1,081 s of wall-clock time on the machine's eight cores.
make test-sim took 101.6 processor minutes for 474 tests, the six Verilator
coverage models 10.7 and the coverage runs 12.4, and the proof tasks 7.4.
Table 26 gives processor times of the parts from earlier measurements,
made one at a time while the machine carried other work.

On two cores, ``time .ci/run`` on a clean clone of commit 94ce333, with an
empty HOME and pinned to two cores that no other work used (taskset -c 6,7,
so that nproc reported 2), took 63 min 56 s of wall-clock time and 126
processor minutes. make test-sim ran 430 tests in 3,743 s and 115.1
processor minutes, the twelve proof tasks took 5.8 processor minutes, and
make mutants ran its 37 rows. Sixteen new tests of dv/tests/reject4.list
failed and were not yet in the known-failure list, so make did not start
lint, docs and elab. These ran afterwards on the same two cores (make -j2
lint docs elab) in 13 s, which makes about 64 minutes in all. The make ci of
that commit did not yet hold the coverage gate and the comparison of the two
simulators on the coverage list, so the figure leaves them out. At the
processor time they took in the six-core run (about 31 minutes), the
present run would take about 80 minutes on two cores, which has not been
measured.

.. list-table:: Table 26. Processor time of the parts of make ci
   :header-rows: 1
   :widths: 28 22 50

   * - Part
     - Target
     - Measured
   * - Verilator -Wall and slang, both builds
     - make lint
     - 0.2 processor minutes
   * - Document parse and plan check
     - make docs
     - 0.1 processor minutes
   * - Synthesis lint, both builds
     - make elab
     - 5 s wall-clock (the synthesis tool's own processor time is not
       reported to the shell)
   * - Fourteen proof tasks of seven files
     - make formal
     - 6.7 processor minutes. The longest tasks are steps.sby prove_4
       (1.4), reject_chain.sby upstream_pass (1.3) and bank.sby centre
       (1.2). The five tasks of reject_chain.sby take 3.3 together
   * - Simulator runs of the per-landing lists
     - make test-sim
     - 139.1 processor minutes for 434 tests in the last per-landing run.
       A short top-level test takes 4 to 20 processor seconds, including
       its compilation, and the longest runs 2 to 4 processor minutes
   * - One Verilator model, one testbench build with every test group
     - make test-verilator, make coverage
     - 3.9 to 4.6 processor minutes, 8 to 9 processor seconds of them in
       Verilator itself, for a top-level testbench model with or without
       coverage. Six models make one set (dpd1, dpd4, dpd1r, dpd4r and the
       two unit testbenches)
   * - Verilator runs of single tests, against the simulator
     - make test-verilator, make coverage
     - clean_1k_dpd1 0.8 processor seconds (simulator 6.7, with its
       compilation), operating_stable_1k_m12_dpd1 19.4 (22.2),
       operating_converge_16k_s1_dpd1 34.0 (31.0), measured before the
       DPI calls were gathered. The coverage model runs about half as
       fast as the optimized one (clean_1k_dpd1 1.6), and
       loop_steps_park_dpd1 took 54.0 on it against 24.8 under the
       simulator
   * - Mutant table, 30 live rows and the baseline run of each named test
     - make mutants
     - 6.6 processor minutes

Most of the processor time of a long test is spent in the testbench and not
in the RTL. With the five checkers and the bound assertions left out, the
first million cycles of operating_stable_16k_m9_dpd1 took 7 to 11 processor
seconds instead of 20 to 28, both measured side by side on the loaded
machine. Each scalar argument of a DPI call costs the simulator about 35 ns,
more than the models spend on a cycle, so the plant, the observation model,
the loop model and the twins are called once per cycle with their inputs and
outputs in arrays, and the name of a compared field is built only when the
field differs. The simulator also builds the DPI C sources at the start of
every test, about 2 of the 3.5 processor seconds that a test spends before
its first cycle, and tools/cc_cache.py reuses that build for every test of
the same sources. A short test such as clean_1k_dpd1 then takes 3.9
processor seconds instead of 5.1.

Stimulus, checks and printed figures are unchanged. The logs of 34 tests, at
least two of every list with per-landing tests, matched those of the earlier
testbench line for line, source line numbers apart, and the logs of seven of
them matched again with the shared C build. Table 27 gives the processor time
of four long tests before and after the change of the DPI calls, each pair
run side by side with dv/run_tests.py and the simulator command of make
test-sim.

.. list-table:: Table 27. Processor seconds per test, earlier and present testbench
   :header-rows: 1
   :widths: 40 20 20 20

   * - Test
     - Earlier
     - Present
     - Factor
   * - operating_stable_16k_m9_dpd1
     - 108.6
     - 88.0
     - 1.23
   * - operating_stable_1k_m12_dpd4
     - 88.8
     - 73.6
     - 1.21
   * - operating_converge_16k_s2_dpd4
     - 131.2
     - 80.4
     - 1.63
   * - reject3_target_1k_dpd4
     - 64.5
     - 50.9
     - 1.27

Without the coverage gate the per-landing run meets the aim of 100 minutes
on 2 cores with 64 minutes. Of the 115 processor minutes of make test-sim,
the 60 longest tests take 59 and the known failures 26, while the 243 tests
under 10 processor seconds take 20 together. The coverage gate adds its
six Verilator models (16.7 processor minutes in the six-core run) and the
Verilator runs of the coverage list (13.9), which were not timed on two
cores.
