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

make test runs every list of dv/tests twice, under the simulator named in
tools/ and under Verilator, from the same file lists and seeds with
assertions on, and then compares the two runs. A test that passes in one and
fails in the other fails make test, even when it is a known failure. Both
runs start the core from a random state: the simulator sets every register of
nsd_core to a value drawn from the test's seed before the first reset, and
Verilator does the same through --x-initial unique and
+verilator+rand+reset+2. The SPI master starts every frame at a random phase
against clk, except the first frame after a reset, which starts 4.1 ns after
the first edge that accepts it. dv/tests/vsim.sh builds each file list with
Verilator (--timing --assert, DPI C, line and user coverage) once per set of
defines and takes the simulator's arguments, so the same lists run unchanged.
The Verilator run also writes the coverage data that make coverage reads
(section 10).

3. Top-Level Tests
==================

Table 3 lists the observation and register tests. The cycle count is the
length of the run, including the final counter check, as measured by make
test for the dpd1 build, or dpd1r for overrun_n16. The dpd4 runs are about
1,300 to 5,000 cycles longer because of the longer configuration. Each test
also passes only if no checker found a difference.

.. list-table:: Table 3. Observation and register tests
   :header-rows: 1
   :widths: 20 11 49 10

   * - Test
     - Builds
     - Stimulus and expected outcome
     - Cycles
   * - clean_1k
     - dpd1, dpd4
     - 12 windows of 1,024 pairs, all accepted, consecutive sequence
       numbers, back to back in dpd1
     - 27,075
   * - clean_16k
     - dpd1, dpd4
     - 4 windows of 16,384 pairs, as above
     - 80,318
   * - reject_power_low, reject_power_high, reject_papr_low,
       reject_papr_high, reject_occupancy
     - dpd1, dpd4 (power_low)
     - One limit set beyond the signal, every window rejected by that
       cause alone
     - 18,881
   * - reject_clip
     - dpd1
     - x at 3 times its level for N/8 pairs, the window rejected with
       CLIP as primary cause
     - 18,883
   * - reject_gain_step
     - dpd1, dpd4
     - −6 dB receiver step inside a window, GAIN_STEP as primary cause
     - 18,883
   * - reject_gap
     - dpd1
     - x = 0 for N/4 pairs with tx_en high, GAP as primary cause
     - 18,882
   * - reject_abort
     - dpd1, dpd4
     - adc_valid low for one cycle mid-window, ABORT
     - 17,348
   * - reject_tail
     - dpd1
     - adc_valid low for one cycle inside the tail guard, TAIL for the
       closed window and ABORT for the open one
     - 17,886
   * - reject_halt
     - dpd1, dpd4
     - Freeze written during a 255-slot tail guard, HALT for the closed
       and the open window
     - 19,416
   * - reject_tx_fall
     - dpd1
     - tx_en falls inside the tail guard, TAIL for the closed window and
       ABORT for the open one
     - 20,980
   * - reject_const_env
     - dpd1
     - Constant-envelope tone of −12 dBFS for 3 windows, PAPR_LOW as
       primary cause
     - 19,908
   * - burst_end_before
     - dpd1, dpd4
     - Last in-service pair is pair N − 1, the window aborts
     - 20,919
   * - burst_end_after
     - dpd1, dpd4
     - Last in-service pair is the first after the close, TAIL
     - 20,921
   * - overrun_n16
     - dpd1r, dpd4r
     - 400 windows of 16 pairs back to back, overruns occur and every
       window has exactly one verdict
     - 21,173
   * - dc_steps
     - dpd1, dpd4
     - Offset steps of +40, +25, −35 and −60 counts on the four rails,
       DC estimates read through SPI within 14 counts of the offset
     - 28,658
   * - reset_mid_window
     - dpd1, dpd4
     - rst_n asserted between edges in mid-window with pairs arriving, a
       read of ID in the first frame the slave accepts after reset, then
       three windows
     - 26,588
   * - reset_mid_frame
     - dpd1, dpd4
     - rst_n asserted during an SPI write of SCRATCH with windows running,
       SCRATCH reads its reset value, then a write and read-back and three
       windows
     - 27,177
   * - tlm_hold
     - dpd1, dpd4
     - TLM_HOLD set after the engine went idle, three more windows, then
       VERDICT, VERDICT_SEQ, CAUSE_MASK, the statistics and all 64
       histogram bins read against the model's last window before the hold,
       and VERDICT_SEQ following again after the hold is cleared
     - 39,544
   * - obs_random
     - dpd1, dpd4, dpd1r
     - 150 seeded events between windows: adc_valid drops, tx_en gaps,
       receiver gain steps, DC jumps, overdrive, data gaps, constant
       envelope, writes of the window length, guards, settle time, tx_delay
       and two-word limits, freezes and boundary load strobes. At least one
       window accepted and one rejected.
     - 331,680
   * - reg_reset_values
     - dpd1, dpd4
     - Every configuration register, DAC and skew status and several
       unmapped words read against their documented reset values, then a
       locked write dropped and flagged
     - 17,919
   * - reg_readback
     - dpd1, dpd4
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

4. Unit Tests
=============

Only the solver and the coefficient controller have testbenches of their
own. Both drive the unit directly and compare every result with the loop
model (nsd_model_loop) over DPI. Table 4 lists the tests of dv/tests/unit.list.

.. list-table:: Table 4. Unit tests
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Stimulus and expected outcome
     - Cycles
   * - solver_random
     - 300 random windows (N from 2^10 to 2^16, aborts and rejects), every
       result against the model
     - 29,736
   * - solver_singular
     - Constant envelope gives RES_SINGULAR, a two-level envelope swept over
       det_tau
     - 4,967
   * - solver_range
     - r3 of ±8 and beyond gives RES_RANGE
     - 2,246
   * - solver_poor_fit
     - resid_max sweep, a 6 dB step 20 pairs before the close is RES_RESIDUAL
     - 4,751
   * - solver_extremes
     - Full-scale corners and 16-pair windows
     - 5,762
   * - solver_jacobian
     - Rotated, swapped, ill-conditioned, zero and exponent-reject Jacobians
     - 4,451
   * - solver_latency
     - Jobs and windows meeting, latency limits of the Solver Specification
     - 6,627
   * - solver_reset
     - Reset mid-solve and mid-job, a verdict in the first cycle after reset
     - 1,128
   * - solver_directed
     - Window sums with the phase of g1 near zero
     - 4,874
   * - ctrl_ident
     - Identification and NLMS at 0, 35, 88 and −91 degrees and swapped axes
     - 7,110
   * - ctrl_rails
     - Optimum beyond each rail and at a bound, a held axis reaches TRACK
     - 15,989
   * - ctrl_steps
     - Random bounds, step limit and hysteresis, residual invariant
     - 18,050
   * - ctrl_stale
     - Pending-load and older-window stale rule, sequence wrap
     - 1,468
   * - ctrl_schedule
     - Step halving and the track exponent
     - about 9,000
   * - ctrl_ident_cases
     - Ignored results, rejected Jacobian with hold-off, unsettled K, abandon
       at identification steps 1 to 6
     - 7,598
   * - ctrl_elements
     - Four banks with the switch moving
     - 11,281
   * - ctrl_reset
     - Reset mid-update, a result in the first cycle after reset
     - 1,320
   * - ctrl_wd_start
     - Four large start errors, one beyond a bound: no trip, TRACK, a save
     - 22,977
   * - ctrl_wd_restore
     - Save in TRACK, a 40-code plant step, one trip restoring the saved
       codes exactly, re-identification and a new save
     - 9,467
   * - ctrl_wd_adapt
     - The ADAPT limit trips after exactly 12 updates, a wrong-sign Jacobian
       trips the ADAPT metric test first
     - 1,745
   * - ctrl_wd_park
     - trip_limit 3: two rollbacks, then parking at the last good with the
       alarm
     - 2,676
   * - ctrl_wd_no_park
     - trip_limit 0: six rollbacks, never parked
     - 4,231

5. Closed-Loop Tests
====================

The closed-loop tests of dv/tests/loop.list run Nisida-DPD-1 against the
plant with the loop checker comparing every result, code, mode and load with
the loop model. Convergence is judged against the optimum of the fit
computed in double precision from the window sums, because the plant's own
cubic optimum ignores its fifth-order terms. Most run at −9 dBFS (see the
known issues of the README). Table 5 lists them.

.. list-table:: Table 5. Closed-loop tests
   :header-rows: 1
   :widths: 25 55 20

   * - Test
     - Stimulus and expected outcome
     - Cycles
   * - loop_converge_16k, loop_converge_16k_s2
     - Accepted updates to the half-LSB floor from mid-scale, N = 16,384,
       35 dB, target at most 10
     - 935,006 each
   * - loop_accuracy_4k, loop_accuracy_16k
     - r3 against the NumPy double-precision least squares, target 1/8
       LSB-equivalent
     - 113,910 and 212,209
   * - loop_rotated_88, loop_rotated_m92, loop_swapped
     - Convergence with DAC axes rotated by 88 and −92 degrees and swapped
     - about 935,000 each
   * - loop_rail_bounds, loop_rail_beyond
     - Optimum beyond the bounds and beyond the rails, TRACK at the bound,
       no trip
     - 143,393 and 203,839
   * - loop_optimum_c03, loop_optimum_c05
     - Optimum at c + 0.3 and c + 0.5, at most one code change per 64
       accepted windows per axis
     - 2,195,355 and 2,424,956
   * - loop_freeze_ident
     - Freeze at identification steps 1 to 6, the centre held on the DAC
     - 74,126
   * - loop_refused_enable
     - Start outside the bounds and bounds closer than 2 delta refused,
       exactly 2 delta accepted
     - 42,290
   * - loop_txoff_ident
     - TX-off during the last identification solve, hold bound, K written
     - 35,032
   * - loop_adapt_step
     - Plant step in ADAPT: one rollback, re-identification, convergence
     - 1,723,716
   * - loop_steps_no_park, loop_steps_park
     - Plant step between the plus and minus measurements of one axis,
       repeated: trip_limit 0 never parks, trip_limit 2 parks at the last
       good with the alarm
     - 2,024,873 and 872,017
   * - loop_freeze_ident_drain, loop_freeze_trip_drain
     - Freeze in the drain after the last identification solve and after a
       watchdog trip, the DAC holds the centre or the last good
     - 152,833 and 174,408
   * - loop_disable_ident (dv/tests/upkeep.list, both builds)
     - Disable during identification and enable again, while frozen and
       not: one abandon, the restoring centre load, a restart from the new
       start codes, every command against the loop model
     - about 600,000

6. Bad-Data Defence Tests
=========================

The tests of dv/tests/defence.list inject faults through the plant and mark
each window that carries one. The checker nsd_defence_checker asserts that
every update comes from a solved window, that every window has one outcome
and one count of its cause, and that no marked window moves a code or a
residual. Table 6 lists them.

.. list-table:: Table 6. Bad-data defence tests
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Stimulus and expected outcome
     - Cycles
   * - defence_reject_2k
     - 2,000 windows of 1,024 pairs, about a quarter faulty (clipping on one
       and both ADCs, receiver steps of 3 and 6 dB inside the window and at
       1, 20 and 100 pairs before the close, TX gap, idle, constant
       envelope, DC jump, a burst ending one pair before the close). No
       faulty window moves a code or residual, final code within 1 LSB
     - 2,038,248
   * - defence_gain_step_16k
     - In TRACK, steps of −3 and −6 dB at 1, 20 and 100 pairs before the
       close, each rejected, bank unchanged
     - 2,314,721
   * - defence_const_env
     - A tone for six windows, every whole window RES_SINGULAR, no update
     - 40,935
   * - defence_one_rail
     - Observation I rail held at full scale for five windows, all rejected
     - 40,714
   * - defence_gain_converge
     - −6 dB step in ADAPT, undone two windows later, both step windows
       rejected, TRACK within 1 LSB, no trip
     - 1,229,950
   * - defence_burst_end
     - Three bursts ending one pair before the close in ADAPT, ABORT, bank
       unchanged
     - 39,555
   * - defence_wd_far_start
     - Start codes (60, 200), TRACK within 1 LSB, no rollback or parking
     - 1,267,601
   * - defence_wd_track_step
     - PA step in TRACK after a save, one rollback to the last good read
       over SPI, identification, a new save near the new optimum
     - 1,675,369

7. Four-Element and Skew Search Tests
=====================================

Table 7 lists the tests of the round robin, the switch and the skew search
in dv/tests/tests.list. The checker nsd_elem_checker asserts that the
element tag, the observed element and obs_sel agree, that a blank starts at
every switch and skew change, and that a bank is written only while the
switch has settled on its element.

.. list-table:: Table 7. Four-element and skew search tests
   :header-rows: 1
   :widths: 25 55 20

   * - Test
     - Stimulus and expected outcome
     - Cycles
   * - elem_switch_delay
     - 16 switches at tx_delay 63 with r3 very different per element, every
       pair, outcome and snapshot against the observation model
     - 60,954
   * - elem_starve
     - Element 1 always clipped, element 2 in lasting Jacobian alarm, the
       others still reach 8 updates, dwell ends and picks bounded
     - 229,587
   * - elem_bank_settle
     - Loads of unobserved elements in TX-off gaps and at boundary strobes,
       no bank written away from its settled element
     - 87,673
   * - elem_converge_16k
     - Accepted updates per element to the half-LSB floor, target at most 10
     - 4,426,255
   * - skew_starts
     - Search from codes 22, 43 and 31 ends within one code of the best
       code 32, no DAC change during the search
     - 135,829
   * - skew_elements
     - Four elements search through the round robin from 22, 27, 38 and 42
     - 184,155
   * - skew_poor_fit
     - resid_max at 3 times the aligned residual, a search from 22 converges
       through 36 poor fits with no DAC change
     - 81,524

8. Register Tests
=================

Table 8 lists the tests of dv/tests/regs.list. They type the register map
from the Interface Specification, drive SPI with a master whose edges can be
placed to a fraction of the clk period, and check MISO timing at every edge.

.. list-table:: Table 8. Register tests
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Stimulus and expected outcome
     - Cycles
   * - regs_header
     - Every constant of the C register header against the SystemVerilog
       register package (300 values)
     - 6,901
   * - regs_spi_timing
     - SCLK at 20 MHz at 12 phases against clk, uneven and slow shapes down
       to 1 MHz, MISO within its window, cut words discarded, burst wrap,
       read-only words unchanged
     - 69,100
   * - regs_map
     - All 16,384 addresses read against the map, every read-only or
       unmapped word written and the map read again unchanged
     - 3,153,201
   * - regs_wide_atomic
     - PWR_MAX written 40 times during windows between values that differ in
       both words, no torn value judged, read latch of a two-word result
     - 58,079
   * - regs_hist_tlm
     - Histogram and telemetry read during windows without and with the
       hold, missed-update count and its clear
     - 49,718
   * - regs_irq
     - Every interrupt cause, status and enable, write-one-to-clear
     - 142,204
   * - regs_reset
     - Reset mid-window, mid-frame, mid-solve, mid-identification and with a
       load pending, pins held during reset, an SPI access and a pair in the
       first cycle after reset
     - 74,930

9. Proofs
=========

make formal runs the SymbiYosys proofs of Table 9 at the reduced size
N = 16, with arithmetic left free, and is part of the per-landing run. A
proof that fails, ends undecided or times out fails the target. The four
controller proofs instantiate the controller through one wrapper,
formal/common/nsd_ctrl_formal.sv, which leaves every controller input free
and brings out the internal state that the proofs read, with its file list
formal/common/nsd_ctrl_formal.f. Each property is also a concurrent assertion
of a bound checker (nsd_formal_props_sva, nsd_coef_ctrl_sva and
nsd_sequencer_sva) and runs in every top-level test under the simulator.

.. list-table:: Table 9. Proofs
   :header-rows: 1
   :widths: 22 48 30

   * - Proof
     - Property
     - Method and result
   * - formal/hold
     - HOLD is reached within the stated bound after TX-off, with at most
       one solve and then one job after hold entry
     - PDR, proved
   * - formal/steps
     - Code steps within the step limit and the bounds from any register
       sequence, residual within 0.5 + h
     - k-induction depth 6, proved for one and four elements
   * - formal/rollback
     - A rollback restores the last-good codes exactly
     - k-induction depth 4, proved for one and four elements
   * - formal/reject
     - A window result needs an accept verdict of its window (chain of
       qualifier, correlation engine and solver); only solved results move
       the controller
     - Chain bounded at 48 cycles from reset; controller link by
       k-induction depth 6
   * - formal/bank
     - A bank is written from a result only while the switch has settled on
       its element
     - k-induction depth 8 for results, and a bounded run to depth 24 for
       the identification centre load

10. Coverage and Cover Points
=============================

make coverage reads the coverage data of the Verilator run of make test,
adds the counts of every point over all tests, instances and both builds, and
reports line and branch coverage of the RTL per file and in total, with
every point that was not hit (build/coverage/report.txt). Line points are
Verilator's blocks of statements. Branch points are Verilator's branch points
and the arms of every if, else and case item. The target is 90 % of the
lines and 90 % of the branches. A point is left out only by a row of
dv/tests/coverage_exclusions.list, which names the file, the exact text of
the line and the reason, so a row follows its line when the RTL moves.
Verilator counts no hits inside a function that a continuous assignment
calls (the solver's operand select), so those points stay in the figures as
missed although the tests use them.

The report also lists every cover point with its hit count: the covergroup
bins and cover properties of the bound checkers, built with --coverage-user.
A cover point with no hit fails the target unless a row of the same file
allows it, with its reason. The observation checker holds the cover points of
Table 10, and nsd_plan_cov, bound into nsd_core, those of Table 11.

.. list-table:: Table 10. Cover points of the observation path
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

.. list-table:: Table 11. Cover points of the loop, the sequencer and the DAC loads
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

11. Results
===========

make test-sim runs every list of dv/tests under the simulator on fixed seeds,
with the core's registers at random values before reset. Table 12 gives the
outcome of the lists as last run for this release. Tests marked nightly run
in make nightly and are not counted here.

.. list-table:: Table 12. Test results under the simulator
   :header-rows: 1
   :widths: 25 15 15 45

   * - List
     - Tests
     - Passing
     - Failing, each listed in dv/tests/known_failures.list
   * - unit.list
     - 37
     - 37
     - none
   * - tests.list
     - 49
     - 48
     - elem_converge_16k_dpd4 (convergence figure)
   * - loop.list
     - 19
     - 19
     - none
   * - regs.list
     - 10
     - 10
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
     - 23
     - 23
     - none
   * - operating.list
     - 45
     - 30
     - stability at -15 dBFS and N = 1,024, three four-element convergence
       seeds and one with a checker mismatch, accuracy at 0.05 and 0.10 of
       full scale, the four-element TRACK band
   * - operating_nightly.list
     - 3 nightly
     - not counted
     - none when last run during development
   * - reject2.list
     - 24, and 22 nightly
     - 6
     - twin differences one size below the caught size, twin runs that
       differ under the random start state, dips in identification windows
   * - reject3.list
     - 4, and 2 nightly
     - 2
     - reject3_target_1k_dpd1, reject3_target_1k_dpd4 (accepted faulty
       windows that lead to another code than their twins, section 14)

The figures measured by these tests, with their targets, are in the README.
The failing tests stay in the lists, and their reasons are given in the
README's known issues.

The Verilator run of make test and its coverage are reported in section 10
and in the README, with the tests that were run.

The simulator ran the full Nisida-DPD-1 with plant, models and every checker
at about 30,000 to 80,000 cycles per second, depending on the load of the
machine.

12. Mutants
===========

make mutants runs every live row of dv/mutants/mutants.tsv, each a
deliberate one-line fault applied to its own copy of the sources, against the
test named in its row, with the same simulator options as make test. A row
is killed only by a failed check, an assertion or the cycle watchdog of that
test. The table holds 37 rows over all eight units. Thirty are live (16 in
control logic and 14 in the datapath), five are proved equivalent by make
mutant-proofs and two are waived as equivalent, each with its reason. Row M08
left the table when its line was gone, and M38 was drawn in its place. Table
13 gives the outcome of make mutants on this release.

.. list-table:: Table 13. Mutant outcome
   :header-rows: 1
   :widths: 30 15 55

   * - Outcome
     - Rows
     - Rows and how they were run
   * - Killed by their test
     - 30
     - Every live row, in make mutants on this release. M35 is killed by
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

13. Operating Configuration and Fault-Size Tests
================================================

Table 14 lists the groups of tests in dv/tests/obs2.list, operating.list,
operating_nightly.list and reject2.list. Every test runs at the register
reset values and sets only N, the element count, boundary loads, the
stimulus level, the plant's optimum and rotation, and its fault. Each list
gives the cycle count of its tests.

.. list-table:: Table 14. Operating configuration, observation and fault-size tests
   :header-rows: 1
   :widths: 30 70

   * - Tests
     - Stimulus and expected outcome
   * - phi_scale at 0.05, 0.10, 0.25 and 0.35 of full scale
     - The phi scale of every window follows the previous closed window's
       peak, with no phi saturation on clean windows
   * - phi_sat_reject
     - A level jump saturates phi and the window is refused with PHI_SAT
   * - block_step_1k, block_step_64k, step_last_pairs, step_dwell_end
     - A 3 dB step over one block, in the last 20 pairs, and in the last
       pairs of a dwell's last window, caught as a block step by the block
       test or the look-ahead
   * - look_burst_end, look_load_blank, look_freeze
     - A burst end, a load blank and a freeze 8, 30 and 50 pairs after a
       close with guard_off = 16, and the verdict within its bound
   * - operating_stable at -15, -12 and -9 dBFS, N = 1,024 and 16,384
     - TRACK on every element, then 200 accepted windows with no park,
       rollback or re-identification and at most one code change in 64
       windows per axis
   * - operating_converge at N = 16,384
     - Four seeds, optima 44 to 50 codes away, axes rotated by 88 and -92
       degrees and swapped: the half-LSB floor around the plant's
       least-squares optimum within 10 accepted updates per element
   * - operating_accuracy at four levels, N = 4,096 and 65,536
     - r3 of every solved window within 1/8 LSB-equivalent of the
       double-precision fit of its pairs
   * - operating_track_band_1k
     - Every TRACK code within one LSB of the least-squares optimum over 256
       accepted windows at N = 1,024
   * - reject2 fault sizes at N = 1,024 and 65,536
     - Each fault kind at its smallest caught size is refused with its cause
       or status; one size below, the window leads to the codes of a
       fault-free twin run restarted from reset
   * - reject2_seeding, reject2_skew_far
     - Faults in the seeding windows after identification, rollback and
       reseed apply no update and move no code; a skew search 10 codes away
       converges with the block test at its reset tolerance

14. Fault-Free Twin Tests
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
window's r3 noise. Table 15 lists the tests.

.. list-table:: Table 15. Fault-free twin tests
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - Stimulus and expected outcome
     - Cycles
   * - reject3_target_1k, both builds
     - 2,000 windows at N = 1,024 with a quarter of them faulty, the
       faulty windows spread evenly over the eleven kinds of the testbench
       README (receiver steps over the last 1, 20, 100 and 1,000 pairs,
       ending at the close or lasting, mid-window steps, clipping on both
       ADCs and on one, TX gaps, x gaps, idle, constant envelope, DC jumps
       and bursts ending one pair before the close). No accepted faulty
       window leads to another code than its twin, and every final code
       is within 1 LSB per axis of the plant's least-squares optimum.
     - 2.05 M (DPD-1), 1.89 M (DPD-4)
   * - reject3_steps_16k, both builds
     - Once every element adapts, receiver steps of ±3 or ±6 dB over the
       last 1, 20, 100 and 1,000 pairs, each once ending at the close and
       once lasting, with two clean windows between faults. No accepted
       faulty window leads to another code than its twin. The final error
       is printed and not judged, because the run ends in ADAPT.
     - 0.92 M (DPD-1), 2.43 M (DPD-4)
   * - reject3_steps_64k, both builds (nightly)
     - The same at N = 65,536
     - 3.89 M (DPD-1), 9.66 M (DPD-4)

Table 16 gives the counts of make test-sim on this release, and of make
nightly for the runs at N = 65,536. The final error is the largest distance
of any element's code from the plant's least-squares optimum, per axis.

.. list-table:: Table 16. Twin counts of make test-sim and make nightly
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
     - 104
     - 2
     - 6
     - 0.57
   * - reject3_target_1k_dpd4
     - 500 of 2,004
     - 100
     - 5
     - 11
     - 0.86
   * - reject3_steps_16k_dpd1
     - 8 of 68
     - 1
     - 0
     - 1
     - 0.42, not judged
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
dv/tests/known_failures.list. Their final errors are within 1 LSB. The
windows that differ carry an 8-count DC jump over N/16 pairs, a tone over
the last 3/8 of the window, or x raised 3 times over 8 pairs, whose
unclipped pairs stay in the sums. Each moved r3 by 0.8 to 3.6 times one
window's r3 noise and a code by one to five. Every receiver step, lasting
or ending at the close, was rejected or led to its twin's code.

make test-verilator draws another fault mix from the same seeds, because
the random streams of the two simulators differ. There reject3_target_1k_dpd1
had 100 accepted faulty windows, none differing from its twin, 4 code
changes and a final error of 0.57 LSB, and passed. reject3_target_1k_dpd4
had 105 accepted, 8 differing (the same three kinds and x raised 3 times
over 32 pairs, 0.3 to 5.2 times one window's noise) and 18 code changes,
with a final error of 0.83 LSB. Both step runs at N = 16,384 passed.
