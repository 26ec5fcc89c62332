# Nisida-DPD

Nisida-DPD is the adaptation engine of an analog-assisted PA linearizer. From
paired 10-bit complex samples of the predistorter input (x) and the PA output
(y) it fits, per window of N pairs, the residual cubic term r3 = g3/g1 of the
predistorter-plus-PA cascade, refuses windows that carry bad or no
information, and drives each element's 8-bit I and Q coefficient DACs with a
quantization-aware NLMS through a measured 2x2 Jacobian. It runs on one 80 MHz
clock and targets IHP SG13G2.

Two builds share one core: Nisida-DPD-1 (`nsd_dpd1`, one element) and
Nisida-DPD-4 (`nsd_dpd4`, four elements behind one observation receiver).

## Release

This is Nisida-DPD 1.0. It holds every unit and feature of the customer
requirements in both builds, and both builds pass `make pnr` at 80 MHz at the
slow and fast corners with every net routed and no router DRC violation. The
routed netlists are proved equal to the RTL by `make netlist-equiv`. No test
shows a hang or a corrupted result; the targets that are still missed, with
their best figures, are listed under the known issues below.

## Block diagram

```
            +-------------+   fe_bus   +-------------+  verdict  +-----------+
 ref_i/q -->|             |----------->|  qualifier  |---------->|           |
 obs_i/q -->| observation |            +-------------+           |  solver   |
 adc_valid->|  front end  |   fe_bus   +-------------+  snapshot |  (mul24,  |
 tx_en ---->|             |----------->| correlation |---------->|  div r4)  |
            +-------------+            +-------------+           +-----------+
                  ^                                                   | result
                  | window enable, blanks                             v
            +-------------+   modes, grants          +------------------------+
 load_strobe|  sequencer  |------------------------->| coefficient controller |--> dac_i/q
 tx_en ---->|             |<-------------------------| banks, NLMS, DAC stage |--> dac_load
            +-------------+   events, pending        +------------------------+
                  |  obs_sel, obs_skew
                  v
 spi_* <--> [ registers: SPI slave, configuration, status, counters, interrupt ] --> irq
```

## Features

- Observation front end with per-rail DC removal, rail detection, tx_en
  alignment delay, guard intervals and settle blanks that pass through the
  same delay, and a per-element phi scale chosen from the peak of the
  element's last closed window.
- Window qualifier with a double-buffered 64-bin histogram, power, PAPR, clip
  and two-sided occupancy limits, log-domain gain-step and gap detection over
  eight segments and over 64-pair blocks, a look-ahead block after every
  close, and one verdict and one cause count per window.
- Correlation engine with nine 48-bit accumulators, one multiply per stage,
  phi scaled per window with a saturation cause, and a window snapshot with
  overrun reporting.
- Solver with block-floating normalization that carries the phi scale, one
  pipelined 24x24 multiplier, a wide numerator, a radix-4 divider, the
  determinant-ratio test, a poor-fit test against a per-element running
  reference, a block-step status, and the Jacobian inversion job.
- Coefficient controller with Jacobian identification, the residual-form NLMS
  update, convergence judged on a filtered error whose weight follows the
  window length, hysteresis, step limit and bounds, last good, watchdog,
  rollback and parking, and a DAC output stage.
- Sequencer with RUN, DRAIN and HOLD, element modes, load grants in TX-off
  gaps or at a commanded boundary, freeze handling and the four-element round
  robin with alarm priority.
- Mode-0 SPI slave with a fixed register map, a C register header
  (`sw/nsd_regs.h`) and a SystemVerilog register package. The reset value of
  every register is the recommended operating configuration.

## Repository

| Folder   | Contents |
|----------|----------|
| `rtl/`   | RTL and the file lists `nsd_dpd1.f` and `nsd_dpd4.f` |
| `doc/`   | Data sheet in reStructuredText: interface and unit specifications, verification plan, design review record |
| `dv/`    | Testbench, C reference model, plant models, stimulus generator, assertion checkers, test lists, mutant table |
| `formal/`| Proofs (SymbiYosys) |
| `syn/`   | Timing constraints, unit counts and the gate-level comparison |
| `pnr/`   | Layout configuration of both builds and the report check |
| `sw/`    | C register header |
| `tools/` | Commands of the simulator, synthesis, router and equivalence tools, and their versions |

## Running the checks

The continuous-integration run (`.ci/run`) and the test command are

```
make ci
```

which runs `make formal lint docs elab test-sim mutants`. `make formal` runs
the five properties of the verification plan in seven proof files at N = 16
and fails on any proof that fails or stays undecided; it starts first because
one proof takes most of the run on one core. `make lint` runs Verilator
`-Wall` and slang on both builds, `make docs` parses every document and checks
that the verification plan names every test and proof and that the design
review record covers every finding, and `make elab` runs the synthesis lint
(no latch, loop, undriven or multiply driven net). `make test-sim` runs the
self-checking unit, top-level and closed-loop tests of `dv/tests/*.list` on
fixed seeds under the simulator, with the core's registers at random values
before reset. `make mutants` runs the mutant table of every unit
(`dv/mutants/README.rst`). Tests marked `nightly` in the lists (the runs at
N = 65,536, the far skew starts at N = 16,384 and the four-element stability
runs at N = 16,384, 4 to 26 M cycles each) run in `make nightly` instead, to
keep the per-landing run near half an hour.

Outside the per-landing run, `make test` runs every list under the simulator
and under Verilator (`make test-verilator`, through `dv/tests/vsim.sh`, with
random start values and coverage) from the same sources and seeds and fails
when a test ends differently in the two, `make coverage` checks the Verilator
run's line, branch and cover-point coverage, `make mutant-proofs` runs the
equivalence proofs of the mutants that no test can kill, `make synth` runs
synthesis at the slow corner, `make pnr` the layout of both builds, and
`make netlist-check` the equivalence check and the gate-level run of the
netlists. The tools behind each target are listed in `tools/README.rst`.

## Measured results

Each figure names the make target that measured it. Test figures are from the
fixed seeds of the test lists, under the simulator, at the register reset
values unless the row says otherwise. Targets are those of the customer
requirements.

| Item | Measured | Target | Make target (test) |
|------|----------|--------|--------------------|
| Convergence, Nisida-DPD-1, reset values, N = 16,384, -12 dBFS | 3 to 6 accepted updates to the half-LSB floor on four seeds, with optima 44 to 50 codes away, and with the DAC axes rotated by 88 and -92 degrees and swapped | at most 10 | `make test-sim` (operating_converge_16k_*_dpd1) |
| Convergence, Nisida-DPD-4, reset values, worst element | 10, 9, 9, 7 and 7 updates for the worst element on five runs (seeds 639, 643, 644, 646, 647, with optima 44 to 50 codes away, rotated by -92 degrees and swapped), 10 with the axes rotated by 88 degrees; on seeds 640 to 642 element 2 stays 0.56 to 0.64 code from its optimum and never reaches the floor (known issues) | at most 10 | `make test-sim` (operating_converge_16k_*_dpd4) |
| Convergence, Nisida-DPD-1, earlier loop tests at -9 dBFS | 5 and 6 updates on two seeds, 3, 5 and 4 with the axes rotated and swapped | at most 10 | `make test-sim` (loop_converge_16k, loop_converge_16k_s2, loop_rotated_88, loop_rotated_m92, loop_swapped) |
| Accuracy of r3 against double-precision least squares, reset values | 0.0035 and 0.0040 LSB-equivalent at 0.35 of full scale rms and N = 4,096 (Nisida-DPD-1 and -4), 0.0012 and 0.0020 at N = 65,536; 0.019 and 0.014 at 0.25 of full scale, 0.0047 and 0.0058 at N = 65,536; missed at 0.10 of full scale (1.45 and 1.16, 0.21 and 0.19 at N = 65,536) and at 0.05 (16.7 and 50.3, 6.0 and 13.4), see the known issues | 1/8 | `make test-sim` (operating_accuracy_*) |
| Accuracy at -12 dBFS, loop tests | Nisida-DPD-1 0.016 LSB-equivalent at N = 4,096 and 0.006 at 16,384, Nisida-DPD-4 worst element 0.019 and 0.008 | 1/8 | `make test-sim` (loop_accuracy_4k, loop_accuracy_16k, elem_target_accuracy_4k, elem_target_accuracy_16k) |
| Stability after convergence, 200 accepted windows per element, reset values | N = 16,384: no code change in 200 windows at -15, -12 and -9 dBFS (Nisida-DPD-1), at most 1 (Nisida-DPD-4); N = 1,024: at most 1 change at -12 and -9 dBFS (Nisida-DPD-1), at most 2 changes 76 windows apart (Nisida-DPD-4); missed at -15 dBFS and N = 1,024 (up to 7 changes, two within 3 windows) | at most 1 change per 64 accepted windows per axis | `make test-sim` (operating_stable_*), `make nightly` (operating_stable_16k_*_dpd4) |
| Clean data, no park, rollback or re-identification | none in any stability run at -15, -12 and -9 dBFS, N = 1,024 and 16,384, both builds | none | `make test-sim`, `make nightly` (operating_stable_*) |
| Rejection, fault sizes at N = 1,024 | every fault kind is refused at its smallest caught size with its stated cause (5 clipped pairs, 0.6 dB over one block, 1.8 dB over the last 20 pairs, 1.0 dB persistent, a 64-pair gap, an idle window at 0.1 of the level, a whole-window constant envelope, a 24-count DC jump, a burst ending one pair before the close); the window one size below leads to the same codes as its fault-free twin in 9 of the 20 runs (clipping, gaps, idle, constant envelope and burst ends in Nisida-DPD-1, late steps in Nisida-DPD-1, idle and burst ends in Nisida-DPD-4); 11 runs differ by 1 to 8 codes (known issues) | every faulty window refused or leading to its twin's codes | `make test-sim` (reject2_*_1k) |
| Rejection, 2,000 windows at N = 1,024, 25 % faulty | reset values: 4 to 13 faulty windows per run accepted, all receiver steps at the last pair of a window; they moved accumulator residuals, and 2 of them moved a code in the four-element `defence_reject_2k` run; final error at most 0.25 LSB (Nisida-DPD-1) and 0.47 LSB (Nisida-DPD-4), element 3 now within 0.15 LSB | no faulty window changes a code, final error within 1 LSB | `make test-sim` (defence_reject_2k, target_reject_2k) |
| Rejection against fault-free twins, 2,000 windows at N = 1,024, 25 % faulty over eleven fault kinds, reset values, -12 dBFS | faulty windows accepted / accepted leading to another code than the twin / accepted in which a code changed: 113 / 6 / 6 (Nisida-DPD-1) and 90 / 5 / 10 (Nisida-DPD-4); final error 0.57 and 0.83 LSB | no accepted faulty window leads to another code than its twin, final error within 1 LSB | `make test-sim` (reject3_target_1k) |
| Receiver steps over the last 1, 20, 100 and 1,000 pairs, ending at the close or lasting, N = 16,384 and 65,536 | 1 of 8 faulty windows accepted in each run, leading to its twin's code | as above | `make test-sim` (reject3_steps_16k), `make nightly` (reject3_steps_64k) |
| Solver latency | 126 cycles for a solved window, 94 for a poor fit, range or block step, 43 for a Jacobian job | at most 400 and 200 | `make test-sim` (solver_latency) |
| Controller update latency | 16 cycles | at most 64 | `make test-sim` (ctrl_ident) |
| Verdict delay of the look-ahead | at most 64 pairs and 7 cycles after a close | within the window turnaround | `make test-sim` (look_burst_end, look_load_blank, look_freeze) |
| Hold after TX-off | bound tx_en delay + 768 cycles | within the stated bound | `make formal` (formal/hold), `make test-sim` (loop_txoff_ident) |
| Proofs at N = 16 | 5 of 5 properties hold: code steps and bounds (k-induction depth 6, one and four elements), rollback (k-induction depth 4, one and four elements), bank writes (k-induction depth 8, and bounded to depth 24 for the identification centre load), hold after TX-off (PDR), rejected windows (controller link by k-induction depth 6, chain from the qualifier bounded at 48 cycles from reset) | proved, depth stated where bounded | `make formal` |
| Mutants (deliberate test bugs) | 37 rows, 30 live (16 in control logic): all 30 killed by their tests, none surviving; 5 proved equivalent, 2 waived as equivalent | no survivor | `make mutants`, `make mutant-proofs` |
| Clock and layout | met at both corners after layout, see the table below | 12.5 ns, no negative slack | `make synth`, `make pnr` |

The synthesis and layout figures below were measured by `make synth`,
`make pnr` and `make netlist-check` on the RTL of this release.

| Item | Nisida-DPD-1 | Nisida-DPD-4 | Make target |
|------|--------------|--------------|-------------|
| Synthesis, slow corner, 12.5 ns | 111,510 cells, 13,900 registers; 0.29 ns slack by the synthesis layout estimate | 133,094 cells, 16,606 registers; 0.08 ns slack by the estimate | `make synth` |
| Setup slack after layout, slow and fast corners | 1.37 ns and 2.14 ns | 1.44 ns and 2.14 ns | `make pnr` |
| Hold slack after layout, slow and fast corners | 0.38 ns and 0.14 ns | 0.36 ns and 0.17 ns | `make pnr` |
| Routing | 133,718 nets, none unrouted, no router DRC violation, no slew, capacitance or fan-out violation | 162,273 nets, none unrouted, no router DRC violation, no slew, capacitance or fan-out violation | `make pnr` |
| Cells without fill and core area | 133,675 cells in 3.13 mm² at 59 % utilization | 162,264 cells in 3.75 mm² at 59 % utilization | `make pnr` |
| Routed netlist against its RTL | proved equal, with registers free and an unknown RTL value free to take any value | proved equal, as for Nisida-DPD-1 | `make netlist-equiv` |
| Synthesized netlist beside the RTL from unknown values | `clean_1k_dpd1` passes, outputs equal in all 28,384 cycles and known from the end of reset | `clean_1k_dpd4` passes, 30,121 cycles | `make netlist-sim` |

The layout figures are the router's timing of the routed design with
extracted wires, at the slow (1.08 V, 125 °C) and fast (1.32 V, −40 °C)
corners. Before repair the synthesis estimate's worst path is the solver's
24-bit multiplier stage at −1.92 ns by fan-out wires, which the layout's
repair closes. Hold repair aims at 0.2 ns of margin. The gate-level run
compares MISO and its enable one cycle late and accepts a value one cycle
either side of the RTL's, because the testbench can change an asynchronous
SPI pin in the same time step as a clock edge, and the RTL and the netlist
then sample it in different cycles.

The table below gives the cells and registers of each unit, from `make synth`.
A unit's count includes its own submodules, and the core row holds the logic
between the units.

| Unit | Module | Nisida-DPD-1 cells | Registers | Nisida-DPD-4 cells | Registers |
|------|--------|-------------------:|----------:|-------------------:|----------:|
| Observation front end | `nsd_obs_frontend` | 5,168 | 853 | 5,826 | 1,116 |
| Window qualifier | `nsd_qualifier` | 26,474 | 4,525 | 26,384 | 4,517 |
| Correlation engine | `nsd_corr` | 18,622 | 2,007 | 18,695 | 2,019 |
| Solver | `nsd_solver` | 28,920 | 2,326 | 31,709 | 2,499 |
| Coefficient controller | `nsd_coef_ctrl` | 15,800 | 1,779 | 26,238 | 3,544 |
| Skew search | `nsd_skew_search` | 1,285 | 109 | 5,675 | 409 |
| Sequencer | `nsd_sequencer` | 560 | 34 | 1,141 | 109 |
| Registers | `nsd_regs` | 13,962 | 2,265 | 16,290 | 2,391 |
| Reset synchronizer | `nsd_reset_sync` | 2 | 2 | 2 | 2 |
| Core | `nsd_core` | 714 | 0 | 1,123 | 0 |
| Total | | 111,510 | 13,900 | 133,094 | 16,606 |

## Known issues

Failing tests (listed with their reasons in `dv/tests/known_failures.list`,
run by `make test-sim` without failing it):

- Stability at -15 dBFS and N = 1,024 (`operating_stable_1k_m15_dpd1`,
  `_dpd4`). The plant's fifth- and seventh-order terms scatter one window's
  r3 by about 5 LSB at that level, and with the TRACK step at its smallest
  value (2^-6) and the hysteresis below half a code the accumulator crosses
  the hysteresis more often than once in 64 windows. Meeting the target there
  needs a smaller TRACK step or TRACK moves judged on the filtered error,
  which the architecture does not have. At N = 16,384 every level passes.
- Convergence of Nisida-DPD-4 on three seeds (`operating_converge_16k_s2`,
  `_s3`, `_s4_dpd4`), and 12 updates in `elem_converge_16k_dpd4`. The
  identified Jacobian is within 1 to 2.5 % of the plant's slope, so the loop
  gain is not the cause. Element 2's optimum lies within 0.06 to 0.14 code of
  a half code, and one window's error at N = 16,384 scatters by 0.5 to 0.9
  code per axis, so window noise decides which of the two neighbouring codes
  is held. At the held code the error measured by the element's own windows
  is below half a code (for example 171.67 ± 0.15 against a held 172 on
  seed 640), so ADAPT correctly stays, 0.56 to 0.64 code from the plant's
  noise-free optimum that the test judges against. In
  `elem_converge_16k_dpd4` one window read −1.51 code where the distance was
  −0.37 and moved element 1 two codes away. Telling the codes apart at a
  0.06-code margin needs about 80 windows, not 10. Halving the ADAPT step
  after 3 updates instead of the reset value was tried and fixes one seed
  while failing two that pass now.
- `operating_converge_16k_r88_dpd4`, `reject2_idle_1k_dpd4` and
  `reject2_burst_end_1k_dpd4` now pass under the simulator and stay listed
  until they have passed under Verilator. The loop checker's sequencer model
  began its idle count at DRAIN entry, where a pending switch had already
  counted idle cycles, so it reached HOLD one cycle after the RTL, which
  follows the Sequencer Specification.
- Accuracy at weak input (`operating_accuracy_*_fs005`, `_fs010`). At 0.05 of
  full scale rms phi rounded to 16 bits costs 0.2 to 0.6 LSB-equivalent even
  at the largest phi scale, so the target cannot be met there without a wider
  phi. At both levels the first window after reset opens with no phi scale
  and errs by 1.2 to 50 LSB-equivalent. Opening each element at the largest
  scale, so that a loud first window is refused by PHI_SAT, was built and
  run: it brought the 0.10 runs to 0.122 and 0.017 (Nisida-DPD-1) and 0.133
  and 0.036 (Nisida-DPD-4) and the 0.05 runs to 0.15 to 0.63, but it moves
  every later window by one, and seven convergence, stability and fault-size
  tests whose outcome hangs on window noise near a half code then failed, so
  it is not in this release.
- `operating_track_band_1k_dpd4`: elements 1, 2 and 3 are held 1.09, 1.07
  and 1.61 LSB from the plant's optimum in TRACK at N = 1,024. The mean
  window r3 is zero 0.3 to 1.6 codes below that optimum on the I axis,
  growing with the element's cubic term, and a double-precision solve of the
  same window sums gives the same offset, so the offset is in the window data
  ahead of the solver and the TRACK band is not the cause. Its source (a
  least-squares bias from the plant's fifth- and seventh-order terms at short
  windows, or the rail pairs left out) has not been found.
- Accepted faulty windows that lead to another code than their fault-free
  twins in the 2,000-window runs (`reject3_target_1k_dpd1`, `_dpd4`): 6 of
  113 and 5 of 90 accepted faulty windows. Four kinds pass the qualifier and
  the solver: x raised 3 times for 8 to 32 pairs so that only the peaks clip
  (4 windows in Nisida-DPD-1, r3 moved 3.6 to 5.2 times one window's noise,
  1 to 4 codes), a tone at 0.25 of full scale over the last 384 pairs (0.5 to
  3.2 times, one code), a DC offset of 8 to 100 counts on one ADC rail (0.3 to
  2.2 times, one code, once 5 while adapting) and, in Nisida-DPD-4, a 56-pair
  x gap (one code). Every receiver step, over the last 1, 20, 100 or 1,000
  pairs, ending at the close or lasting, was refused or led to its twin's
  code. The final error stays within 1 LSB (0.57 and 0.83).
- Receiver steps at the last pair of a window are accepted in the rejection
  runs (`defence_reject_2k_*`, `defence_gain_step_16k_dpd1`,
  `target_reject_2k_*`). They move accumulator residuals, and in
  `defence_reject_2k_dpd4` two of them moved a code. A one-pair step raises
  the residual by less than the spread of clean windows, and no block or
  look-ahead test sees it.
- Faults one size below their caught size (`reject2_*`). Eleven runs change
  the window's code against the fault-free twin, against about 2 LSB of r3
  noise in one 1,024-pair window. One code: 4 clipped pairs on one or both
  rails, a 56-pair gap and a constant envelope from pair 640 (Nisida-DPD-4),
  a 0.2 dB step from pair 640 and an 8-count DC jump for 64 pairs
  (Nisida-DPD-1), and a 0.3 dB step from pair 1,004 on (both builds). More
  with four elements: the DC jump 5 codes, the 0.2 dB step 6 and 0.6 dB over
  the last 20 pairs 8. The twin runs had also differed under the random start
  state, because the plant took a DAC load from the design's random outputs
  at the first clock edge while the reset synchronizer held the core without
  a reset edge; the plant now ignores the design's ports during reset.
- `wd_wrong_sign_max_delta8_dpd1`: at the reset identification step of 8
  codes, a wrong-sign I column with the centre 8 codes inside code_max_i
  drives the code into the bound 12 codes from the fit optimum. The metric
  there stays under the ADAPT watchdog floor (16 LSB), so the axis counts as
  held at its bound, and the element enters TRACK after 22 updates with no
  trip. By reasoning, a pinned code trips only when the optimum lies between
  16 − delta and delta codes from the centre, which no distance meets at a
  delta of 8 or less. The loop model agrees with the RTL, so the gap is in
  the Controller Specification's watchdog rule. With delta = 16 the trip
  happens at both bounds (`wd_wrong_sign_max_dpd1`, `wd_wrong_sign_min_dpd1`).
- `reject2_seeding_dpd1`, `_dpd4`: a 10-pair -6 dB dip in an identification
  window is judged by the absolute poor-fit limit alone, so it is solved and
  summed into the Jacobian measurement. No seeding result is applied as an
  update.

Weaknesses found by tests, proofs or reasoning:

- A Jacobian column that is too large by a factor of two or more, with the
  right sign, makes a code toggle in ADAPT until the ADAPT limit trips, with
  no alarm before that.
- The filtered error starts from one window's error, so at N = 1,024 and low
  levels TRACK entry comes late.
- The short-block gain test misses a step that starts and ends inside a
  window's last block below its tolerance, and a step followed by fewer than
  max(2, B/4) in-service pairs. A weak tone below 0.088 of full scale that
  follows louder pairs passes the occupancy test.
- The look-ahead block makes a switch drain wait up to 64 in-service pairs and
  7 cycles after the last close. The block test has its own logarithm pair
  beside the segment test's.
- The per-element phi scale rule was changed during the build (design review
  record, changes found during the build) and has not had an independent
  reading.
- The SPI frame phases of the SPI master model, the jitter of the timed SPI
  model and the fault draws of the defence, element and observation tests
  come from `$urandom`, whose sequence differs between the simulator and
  Verilator, so those tests run other stimulus in the two. With phases drawn
  by a generator of the testbench, `elem_converge_16k_dpd4` gave the same 3,
  5, 3 and 7 updates in both, but `operating_stable_1k_m12_dpd1` then failed
  its stability check, so the change was not kept; stability at -12 dBFS and
  N = 1,024 depends on the SPI phase. The twin target draws its faults from a
  generator of the testbench.
- The proof that a rejected window never produces a solver result is bounded
  to 48 cycles from reset. That depth reaches an overrun but no solved
  result, and sequence-number wrap keeps induction from closing.
- After a watchdog trip the first identification point can be committed
  before the restoring load is granted, so the last-good codes are restored
  in the bank exactly but may never appear on the DAC before identification
  moves them (Controller Specification, identification).
- Writing TX_DELAY to a shorter value soon after a DAC load or switch can skip
  that event's settle blank. The Front End Specification tells the host to
  write TX_DELAY in HOLD with tx_en low, at least 64 cycles after the last load
  or switch.
- The DC estimate freezes on a raw word within the rail margin rather than on
  a corrected word that saturates, so that a stale estimate after a large
  offset step cannot freeze itself (Front End Specification, DC removal).
- The starvation interrupt counts all elements together, so in
  Nisida-DPD-4 one starving element is not flagged while others solve.
- The exact dwell targets of the round robin are not modelled; the priority
  pick is checked by an assertion that every alarm event sets it and by turn
  counts.
- Each controller bank holds about 500 bits per element, against a budget of
  about 300.
- The hold-bound assertions are not checked in the reduced build, where a
  second solve can queue behind a running one.
- Hold repair after layout ends at 0.14 ns (Nisida-DPD-1) and 0.17 ns
  (Nisida-DPD-4) at the fast corner, below its aim of 0.2 ns but positive.

Not built or not run:

- The Verilator run of every list (`make test`) and the coverage gate
  (`make coverage`) are not in the per-landing run, and neither has been run
  whole on this release. Verilator now builds one model per hardware build
  (4 of the testbench and 3 unit models, against 13 before), each taking
  about 10 to 12 minutes of CPU with coverage. With coverage, a test runs 4
  to 17 times longer under Verilator than under the simulator (for example
  `operating_stable_1k_m15_dpd1` 258 s against 15 s), so the lists do not fit
  the half hour. Of the tests run under both simulators this release, the
  unit, top-level, register, obs2, twin and accuracy tests run so far end
  the same. The accuracy tests (`loop_accuracy_*`, `elem_target_accuracy_*`)
  had failed under Verilator because its `%0d` of a signed packed-struct
  field prints the bits of the fields above it in the pair file that the
  accuracy reference reads; the fields are now cast to integers, and
  `loop_accuracy_4k_dpd1` and `elem_target_accuracy_4k_dpd4` pass in both.
  Coverage over the 95 tests that had finished, with the review and coverage
  tests of `cover.list`, was 96.0 % of lines and 96.2 % of branches, with
  parking and one register cover property not yet hit in that partial data.
- The fault-size runs at N = 65,536 of Nisida-DPD-4 have not been run; the
  other nightly tests ran once during development.
- The PDK's DRC and LVS decks have not been run on the layouts; the router's
  own DRC is clean.
- `make mutant-proofs` ran as a whole on this release: M24 (one and four
  elements), M30 (one and four elements) and M33 were proved equivalent, and
  M02 and M36 failed to elaborate because their rows did not name the front
  end's phi-scale submodule. With the submodule added, M02 was proved
  equivalent again, and so was M36.
