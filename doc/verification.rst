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
CNT_STATUS(0) to CNT_STATUS(3) with the accepts.

The loop checker of the solver, controller and sequencer (nsd_loop_checker)
is compiled into the same testbench and runs in every test.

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

make test runs dv/tests/tests.list under the simulator named in tools/, each
test on a fixed seed with assertions on. The SPI master starts every frame at
a random phase against clk, except the first frame after a reset, which
starts 4.1 ns after the first edge that accepts it. dv/tests/vsim.sh builds the same
file list with Verilator (--binary --timing --assert, DPI C, random initial
state through --x-initial unique and +verilator+rand+reset+2) and takes the
same arguments, so the list also runs under Verilator for line, branch and
cover-point coverage (VSIM_COVERAGE=1).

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

4. Cover Points
===============

The checker holds the covergroups and cover properties of Table 4. Their
counts are read from the coverage data of a Verilator run
(VSIM_COVERAGE=1), with one count per bin.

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

5. Results
==========

The tests of Table 3 were run on their fixed seeds under the simulator
(dv/run_tests.py with the command of make test) and under Verilator
(dv/tests/vsim.sh, random initial state, with coverage). Under the simulator
overrun_n16, reg_reset_values and reg_readback pass on every build. Every
other test fails, and each one is listed in the known issues of the README
with its reason:

* qual_stats takes a window's statistics 8 cycles after its last pair
  instead of in the cycle of its verdict, which comes later whenever the tail
  guard is longer than 7 slots. This is the only difference that
  nsd_obs_checker found in the observation path. Every verdict, snapshot,
  close report, fe_bus entry, tail event, busy flag and front-end status
  matched the model, and every event counter matched at the end of every
  test. A copy of the model outside the repository that publishes the
  statistics at that cycle passed obs_random on dpd1, dpd4 and dpd1r, so the
  timing is the whole difference.
* obs_random writes TX_DELAY while windows run. The front-end assertions
  a_pair_tx, a_pair_enabled, a_busy_drains and a_halt_cause and the
  sequencer assertion a_drain_pipe_idle then fail, because they take
  TX_DELAY where the front end uses the delay in use. The checker agrees
  with the DUT there. a_halt_cause also fails once in reset_mid_window and
  reset_mid_frame on dpd4.

Under Verilator the results are the same, except that the assertions
a_reset_quiet (front end) and a_obs_skew_reset (sequencer) fail at the first
clock edge in about half of the seeds. From a random initial state the
synchronized reset can start low, so it has no falling edge, and the flops
are cleared only by that first edge. reg_reset_values on dpd4 and
reg_readback on dpd1 fail for this reason alone.

The Verilator run covered every bin of Table 4. The observation path reached
full line and branch coverage in nsd_obs_frontend, nsd_fe_dc_rail,
nsd_qualifier, nsd_qual_segment, nsd_qual_hist, nsd_qual_log2 and nsd_corr,
and 25 of 28 branches in nsd_fe_framer, as counted by Verilator over all the
tests of Table 3.

The simulator ran the full Nisida-DPD-1 with plant, models and every checker
at 29,000 cycles per second on clean_16k (80,287 cycles in 2.8 s after a
1.9 s start-up) and 44,000 cycles per second on obs_random, on a machine
shared with other runs. Verilator ran the same tests at about 36,000 cycles
per second, after a build of about 80 seconds per build configuration.
