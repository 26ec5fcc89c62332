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

Release 1.0 is the last stated release. Its layout and netlist figures
(table below the measured results) were measured on the release 1.0 RTL.
The RTL on main has since been revised: the controller's TRACK drive,
growth tests and held-at-bound rule, the phi scale from 0 to 15 chosen from
each element's block level, and four short-fault tests and block spans in
the qualifier. The register map version is 0x0101. Synthesis, layout and the
netlist checks have not been run on the revised RTL, so no release is stated
for it. No test shows a hang or a corrupted result; the targets that are
still missed, with their best figures, are listed under the known issues
below.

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
  same delay, and a per-element phi scale from 0 to 15 chosen at each window
  open from the mean power of the element's last 64-pair block, with two
  octaves of headroom.
- Window qualifier with a double-buffered 64-bin histogram, power, PAPR, clip
  and two-sided occupancy limits, log-domain gain-step and gap detection over
  eight segments, 64-pair blocks and 16-pair spans, a look-ahead block after
  every close, the short-fault tests (gap run, DC sums, segment crest and
  block level), and one verdict and one cause count per window.
- Correlation engine with nine 48-bit accumulators, one multiply per stage,
  phi scaled per window with saturation and low-scale causes, and a window
  snapshot with overrun reporting.
- Solver with block-floating normalization that carries the phi scale, one
  pipelined 24x24 multiplier, a wide numerator, a radix-4 divider, the
  determinant-ratio test, a poor-fit test against a per-element running
  reference, a block-step status, and the Jacobian inversion job.
- Coefficient controller with Jacobian identification and the centre error
  it measures, the residual-form NLMS update, a filtered error whose weight
  follows the window length and which drives TRACK, hysteresis, step limit
  and bounds, a per-axis held-at-bound test, last good, a watchdog with
  one-window and filtered growth tests and a recorded trip cause, rollback
  and parking, and a DAC output stage.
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

which runs lint, docs, elab, formal, test-sim and mutants, two targets at a
time, each spreading its jobs over every core that `nproc` reports.
`make lint` runs Verilator `-Wall` and slang on both builds, `make docs`
parses every document and checks that the verification plan names every test
and proof and that the design review record covers every finding, and
`make elab` runs the synthesis lint (no latch, loop, undriven or multiply
driven net). `make formal` runs every task of the seven proof files at N = 16
as its own job and fails on any proof that fails, ends undecided or passes
its time limit. `make test-sim` runs the unit, top-level and closed-loop
tests of `dv/tests/*.list` on fixed seeds under the simulator, with the
core's registers at random values before reset and every stimulus draw of
the SPI and fault models from the seeded C generator. `make mutants` runs the
mutant table of every unit (`dv/mutants/README.rst`). Tests marked `nightly`
in the lists (the runs at N = 65,536 and the four-element runs at
N = 16,384) run in `make nightly`.

Outside the per-landing run, `make test` runs every list under the simulator
and under Verilator (one optimized model per hardware build) and fails when a
test ends differently in the two, `make coverage` runs the tests of
`dv/tests/coverage_tests.list` on Verilator models with coverage and checks
90 % of lines and branches and every cover point of the plan,
`make mutant-proofs` runs the equivalence proofs of the mutants that no test
can kill, `make synth` runs synthesis at the slow corner, `make pnr` the
layout of both builds, and `make netlist-check` the equivalence check and the
gate-level run of the netlists. The Verilator build of the present testbench
ends in an internal fault of the tool, so `make test` and `make coverage`
stay outside `make ci` (known issues). Section 20 of the verification plan
gives the measured time of each part. The tools behind each target are listed
in `tools/README.rst`.

## Measured results

Each figure names the make target that measured it. Test figures are from the
fixed seeds of the test lists, under the simulator, at the register reset
values unless the row says otherwise. Targets are those of the customer
requirements.

| Item | Measured | Target | Make target (test) |
|------|----------|--------|--------------------|
| Convergence, Nisida-DPD-1, reset values, N = 16,384, -12 dBFS | 3 to 7 accepted updates to the half-LSB floor on all nine runs, with optima 44 to 50 codes away, and with the DAC axes rotated by 88 and -92 degrees and swapped | at most 10 | `make test-sim` (operating_converge_16k_*_dpd1) |
| Convergence, Nisida-DPD-4, reset values, worst element | 6 updates for the worst element with optima 44 to 50 codes away (far_s2) and with the axes rotated by -92 degrees (rm92), and in elem_converge_16k_dpd4; missed on seven runs, where one element needs 11 to 19 updates or never reaches the floor because its optimum lies near a half code (known issues) | at most 10 | `make test-sim` (operating_converge_16k_*_dpd4) |
| Convergence, Nisida-DPD-1, earlier loop tests at -9 dBFS | 5 and 6 updates on two seeds, 3, 5 and 4 with the axes rotated and swapped | at most 10 | `make test-sim` (loop_converge_16k, loop_converge_16k_s2, loop_rotated_88, loop_rotated_m92, loop_swapped) |
| Accuracy of r3 against double-precision least squares, reset values | 0.0010 to 0.0176 LSB-equivalent at 0.25 and 0.35 of full scale rms, N = 4,096 and 65,536, both builds (0.0040 and 0.0015 for Nisida-DPD-4 at N = 65,536); missed at 0.10 of full scale (0.12 Nisida-DPD-1 and 0.35 Nisida-DPD-4 at N = 4,096, 0.21 and 0.19 at N = 65,536), at 0.05 (0.69 at N = 4,096, 0.15 and 0.23 at N = 65,536) and at -30 dBFS (1.20 and 1.05 at N = 65,536, no window accepted at N = 4,096), see the known issues | 1/8 | `make test-sim` (operating_accuracy_*, accuracy_4k_occ_off_*) |
| Accuracy at -12 dBFS, loop tests | Nisida-DPD-1 0.016 LSB-equivalent at N = 4,096 and 0.006 at 16,384, Nisida-DPD-4 worst element 0.019 and 0.008 | 1/8 | `make test-sim` (loop_accuracy_4k, loop_accuracy_16k, elem_target_accuracy_4k, elem_target_accuracy_16k) |
| Stability after convergence, 200 accepted windows per element, reset values | N = 16,384: no code change in 200 windows at -15, -12 and -9 dBFS on four seeds each (Nisida-DPD-1); N = 1,024: at most 1 change per axis in 200 windows at -12 and -9 dBFS on four seeds (Nisida-DPD-1) and at most 1 in the Nisida-DPD-4 runs that reach TRACK without a rollback, 1 at -15 dBFS on the first seed (Nisida-DPD-1); some -15 dBFS and one -12 dBFS four-element runs roll back before TRACK (known issues) | at most 1 change per 64 accepted windows per axis | `make test-sim` (operating_stable_*), `make nightly` (operating_stable_16k_*_dpd4) |
| Clean data, no park, rollback or re-identification | none in the stability runs at N = 16,384 and at N = 1,024 at -12 and -9 dBFS (Nisida-DPD-1); rollbacks by the ADAPT limit in five four-element and one one-element run at N = 1,024 (known issues) | none | `make test-sim` (operating_stable_*) |
| TRACK under drift, N = 1,024, optimum moving 20 codes per second | at most 1.03 codes (I) and 0.71 (Q) from the moving optimum, mean lag 16.4 ms (Nisida-DPD-1); 1.14 codes in Nisida-DPD-4 (known issues) | within 1 LSB per axis | `make test-sim` (track_drift_1k_*) |
| Watchdog and held-at-bound cases of the revisions, reset values | a wrong-sign I column, also with a correct Q column 15 codes from the centre, trips by the growth or bound test, re-identifies and never enters TRACK at the bound (N = 1,024 and 16,384, both builds); optima 1, 5 and 20 codes beyond a bound are held without a trip at -15 dBFS and N = 1,024 on eight seeds (seven of eight at 20 codes, where one run reaches the ADAPT limit before the bound) and at N = 16,384; ADAPT entry at the optimum after a rollback does not trip at N = 16,384; an I column reversed in TRACK trips once, rolls back to the last good code saved before the walk and re-identifies (N = 1,024 and 16,384, both builds) | trip, re-identification, no TRACK at the bound; held without a trip | `make test-sim` (wd_wrong_sign_*, bound_beyond_*, rollback_optimum_16k_*, track_reversal_*), `make nightly` (N = 65,536) |
| Fault sizes, N = 1,024, -12 dBFS, 40 seeds against fault-free twins | smallest size that moves r3 by half of one window's noise (2.5 LSB-equivalent per axis): 3 dB over the last pair, 0.5 dB over the last 20, 0.2 dB over 100 or 1,000, 0.1 dB from mid-window, 1 clipped pair with raised x, 128-pair gaps and idle runs, 256-pair tones, 4 dB over 16 pairs, 2 dB over 64, 1 count of lasting DC offset; rail-offset clipping never reaches it | the size each test must refuse | `dv/model/fault_effect.c`, data in `dv/tests/cases/fault_sizes.tsv` |
| Short-fault tests, clean windows | none of 2,000 windows per level at N = 1,024 and none of 400 at N = 16,384 refused by the gap-run, DC, crest or block-level test at -15, -12 and -9 dBFS (400 at N = 65,536 in `make nightly`) | at most 1 in 200 | `make test-sim` (reject4_clean_*) |
| Rejection, fault sizes at N = 1,024 (earlier tests) | every fault kind is refused at its smallest caught size with its stated cause; one size below, 11 of 20 runs differ from their fault-free twins by 1 to 8 codes (known issues) | every faulty window refused or leading to its twin's codes | `make test-sim` (reject2_*_1k) |
| Rejection, 2,000 windows at N = 1,024, 25 % faulty | reset values: 4 to 13 faulty windows per run accepted, all receiver steps at the last pair of a window; they moved accumulator residuals, and 2 of them moved a code in the four-element `defence_reject_2k` run; final error at most 0.25 LSB (Nisida-DPD-1) and 0.47 LSB (Nisida-DPD-4), element 3 now within 0.15 LSB | no faulty window changes a code, final error within 1 LSB | `make test-sim` (defence_reject_2k, target_reject_2k) |
| Rejection against fault-free twins, 2,000 windows at N = 1,024, 25 % faulty, reset values, -12 dBFS | faulty windows accepted / accepted leading to another code than the twin / accepted in which a code changed: over every fault kind from the stated sizes up, 118 / 2 / 4 (Nisida-DPD-1) and 98 / 8 / 14 (Nisida-DPD-4), final error 0.64 and 0.59 LSB; over the earlier eleven kinds 62 / 1 / 2 and 48 / 3 / 7, final error 0.57 and 0.83 LSB | no accepted faulty window leads to another code than its twin, final error within 1 LSB | `make test-sim` (reject4_target_1k, reject3_target_1k) |
| Receiver steps over the last 1, 20, 100 and 1,000 pairs, ending at the close or lasting, N = 16,384 and 65,536 | 1 of 8 faulty windows accepted in each run, leading to its twin's code | as above | `make test-sim` (reject3_steps_16k), `make nightly` (reject3_steps_64k) |
| Solver latency | 126 cycles for a solved window, 94 for a poor fit, range or block step, 43 for a Jacobian job | at most 400 and 200 | `make test-sim` (solver_latency) |
| Controller update latency | 22 cycles, and 22 for the centre error after a Jacobian result | at most 64 | `make test-sim` (ctrl_ident) |
| Verdict delay of the look-ahead | at most 64 pairs and 7 cycles after a close | within the window turnaround | `make test-sim` (look_burst_end, look_load_blank, look_freeze) |
| Hold after TX-off | bound tx_en delay + 768 cycles | within the stated bound | `make formal` (formal/hold), `make test-sim` (loop_txoff_ident) |
| Proofs at N = 16 | 5 of 5 properties hold: code steps and bounds (k-induction depth 6, one and four elements), rollback (k-induction depth 4, one and four elements), bank writes (k-induction depth 8, and bounded to depth 24 for the identification centre load), hold after TX-off (PDR), rejected windows (controller link by k-induction depth 6; the chain split at the snapshot hand-off, the solver side by k-induction depth 4 under the hand-off contract, the contract bounded at 40 cycles from reset) | proved, depth stated where bounded | `make formal` |
| Mutants (deliberate test bugs) | 37 rows, 30 live (16 in control logic): all 30 killed by their tests, none surviving; 5 proved equivalent, 2 waived as equivalent | no survivor | `make mutants`, `make mutant-proofs` |
| Clock and layout | met at both corners after layout on the release 1.0 RTL, see the table below; not run on the revised RTL | 12.5 ns, no negative slack | `make synth`, `make pnr` |

The synthesis and layout figures below were measured by `make synth`,
`make pnr` and `make netlist-check` on the RTL of release 1.0, before the
revisions now on main.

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

- Convergence of Nisida-DPD-4 near a half code (`operating_converge_16k_s1`,
  `_s2`, `_s3`, `_s4`, `_far_s1`, `_r88`, `_swap_dpd4`). One element's optimum lies near a half
  code (for example 159.63 against a held 159 on `_s1`), and one window's
  error at N = 16,384 scatters by 0.5 to 0.9 code per axis, so window noise
  decides which of the two neighbouring codes is held. At the held code the
  element's own windows measure less than half a code of error, so ADAPT
  stays, and the element never reaches the half-LSB floor of the plant's
  noise-free optimum that the test judges against. `_s1`, `_far_s1` and
  `_swap_dpd4` passed before this revision; their windows moved when the SPI frame phases began to come from
  the seeded C generator and the phi scale rule changed, and the held code
  moved with them. Telling the codes apart at such a margin needs about 80
  windows, not 10.
- Stability runs that roll back before TRACK at N = 1,024
  (`operating_stable_1k_m15_dpd4`, `_m15_s2_dpd4`, `_m15_s4_dpd4`,
  `_m15_s3_dpd1`, `_m12_s4_dpd4`, `rollback_optimum_1k_m15_s1_dpd1`,
  `bound_beyond_1k_d20_m15_s4_dpd1`). Where stability is judged it is met (at most one
  change in 200 TRACK windows), but an element reaches the ADAPT limit
  (TRIP_LIMIT) before TRACK. Its identification is noisy at -15 dBFS (1.78
  times the slope on I on one seed), so f starts far off and decays at 2^-6
  per update, and the ADAPT code dither restarts the settle count, which
  must reach 2^keff before TRACK entry. Two rule changes that fixed the
  -15 dBFS runs broke the wrong-sign and exclusion tests and were not kept.
- `rollback_optimum_1k_m15_s3_dpd1`: after a rollback to the optimum at
  -15 dBFS and N = 1,024, the adapt step of 1 moves the code by one window's
  error (about 5 codes per axis), and the ADAPT growth test, whose floor is
  raised by the step, still trips once. The other seven N = 1,024 runs and
  the N = 16,384 runs do not trip.
- `track_drift_1k_dpd1`, `_dpd4`: with the optimum drifting at 20 codes per
  second the code stays up to 1.03 to 1.14 codes from it, against 1 LSB. The
  mean lag is 16.4 ms (Nisida-DPD-1). The Controller Specification gives the
  distance held under drift as the hold band plus twice the noise of f plus
  the drift term, which can exceed one code.
- `track_all_4k_dpd4` (passed before the TRACK drive moved to f): element 2
  enters TRACK at code 182 with its filtered error at 0.33 code, while the
  test's reference, the mean of only 5 windows, puts the optimum at 183.68.
  Its windows scatter by 1.6 codes rms on I at N = 4,096, so the 5-window
  reference carries 0.72 code of its own noise; over the 31 windows at
  code 182 the mean distance is 0.71 code.
- `operating_track_band_1k_dpd4`: elements 1 to 3 are held 1.07 to 1.61 LSB
  from the plant's pooled least-squares optimum in TRACK at N = 1,024. The
  cause is the reference. The engine drives the mean of the per-window
  least-squares r3 to zero, and with the plant's fifth- and seventh-order
  terms that mean is zero 0.42 to 0.82 code below (I) and 0.17 to 0.41 code
  above (Q) the pooled optimum for elements 0 to 3, falling about as 1/N
  (0.09 code at N = 16,384). Each element also fits only its own windows,
  which adds up to 0.81 code. Against the mean window optimum of exactly the
  windows each element fitted, judged from the 64th TRACK window, the codes
  are 0.16 to 0.78 LSB off. With the plant cut to third order the test
  passes. No test of one window can see this bias.
- Accuracy at weak input (`operating_accuracy_4k_fs005_*`,
  `operating_accuracy_64k_fs005_*`, `operating_accuracy_4k_fs010_dpd4`,
  `operating_accuracy_64k_fs010_*`, `operating_accuracy_64k_fs0032_*`,
  `accuracy_4k_occ_off_*`): 0.15 to 0.69 LSB-equivalent at 0.05 of full
  scale, 0.19 to 0.35 at 0.10, and 1.05 to 3.31 at -30 dBFS. The solver is
  exact; a double-precision solve with phi rounded as the engine rounds it
  gives the same error. phi is 16 bits, and two octaves of headroom put the
  scale at p = 7 at 0.05 of full scale, where rounding costs about 0.3 to
  0.4 LSB-equivalent at N = 4,096. No scale meets 1/8 within 16 bits
  without saturating clean windows. At 0.10 of full scale and N = 65,536 the
  first window after reset is solved at the reset scale of 0, four steps
  below its own. `operating_accuracy_4k_fs0032_*`: at -30 dBFS and
  N = 4,096 the reset occupancy limit refuses every window, so the limits
  accept that level only at longer windows.
- Short-fault sizes (`reject4_sizes_1k_dpd1`, `_dpd4`): three or four of the
  nine sizes that the Qualifier Specification first stated are not refused by
  their own test (x raised 8.1 dB over 16 pairs, a 45-count offset over a
  segment, a 16-count lasting offset that the front end's filter reduces
  inside the window, and a 1.5 dB dip in Nisida-DPD-1). The specification
  now gives about 11 dB, 50 counts and 18 counts, and the test still places
  the first sizes.
- Rejection targets against fault-free twins (`reject4_target_1k_dpd1`,
  `_dpd4`, `reject3_target_1k_dpd1`, `_dpd4`): faulty windows accepted /
  leading to another code than the twin / with a code change: 118 / 2 / 4 and
  98 / 8 / 14 over every fault kind from the stated sizes up, 62 / 1 / 2 and
  48 / 3 / 7 over the earlier eleven kinds. The differing windows lie between
  the size at which a fault reaches half of one window's noise and the size
  that the tests refuse: lasting offsets of 2 to 6 counts, 8-count offsets,
  raised x, and receiver pulses and steps of 0.2 to 4 dB. Final error within
  1 LSB in all four (0.57 to 0.83 LSB).
- `reject2_gain_late_1k_dpd1`: 0.6 dB over the last 20 pairs (above the
  0.5 dB size at which it reaches half a window's noise) is accepted and
  gives code 160 against the twin's 159. It turned from pass to fail before
  this revision's RTL landed; the change that turned it was not traced.
- `defence_const_env_dpd1` (passed before the phi scale revision): the
  windows inside the tone are now refused by PHI_SCALE in the qualifier,
  because a constant envelope's peak lies far below the scale's prediction,
  where the test expects the solver's ill-conditioned status. The windows
  are still refused; the test's expected cause predates the new cause.
- Faults one size below their caught size (`reject2_*` listed) change the
  window's code against the fault-free twin by one to eight codes, against
  about 2.5 LSB of r3 noise in one 1,024-pair window.
- Receiver steps at the last pair of a window are accepted in the earlier
  rejection runs (`defence_reject_2k_*`, `defence_gain_step_16k_dpd1`,
  `target_reject_2k_*`). A one-pair step moves r3 by less than the spread of
  clean windows below 3 dB (fault size table), and no block, span or
  look-ahead test sees it.

Weaknesses found by tests, proofs or reasoning:

- A Jacobian column that is too large by a factor of two or more, with the
  right sign, makes a code toggle in ADAPT until the ADAPT limit trips, with
  no alarm before that.
- With one axis held at a bound and its optimum far beyond it, the free axis
  settles where its own component of e = -K r3 is zero, so the
  identification's cross-term error times the held distance offsets it: 2.4
  codes with the optimum 20 codes beyond the bound at -15 dBFS and
  N = 1,024 (`bound_beyond_1k_d20_m15_s1_dpd1`, printed, not judged). The
  Controller Specification states the offset.
- The short-fault DC and block-level tests cannot refuse faults down to the
  size at which they reach half of one window's r3 noise, because clean
  windows of the stimulus already vary more. Lasting offsets below about 18
  counts, segment offsets below about 50 counts and raised x below about
  6 dB over a block or 11 dB over 16 pairs are left to the poor-fit test.
  Offsets of 1 to 8 counts and receiver steps of 0.1 to 0.5 dB over long
  spans reach that size (Qualifier Specification, fault sizes).
- A receiver dip inside a window's first block is judged by the block
  comparisons alone, because the spans of the block gain test start after
  the first block.
- The DC limit can refuse clean windows above -9 dBFS, up to the level at
  which the clip limit takes over (largest clean need 475 against the limit
  of 512 at -9 dBFS and N = 1,024).
- Bursts of one window alternating between -12 and -18 dBFS: 15 of 24
  (Nisida-DPD-1) and 12 of 24 (Nisida-DPD-4) windows were accepted with the
  reset scale of 15 that the rule first had; a -12 dBFS window after a
  -18 dBFS block is refused by PHI_SAT. The figures were not taken again
  with the reset scale of 0 (`phi_bursts_*` pass).
- The accuracy tests of the weakest level run at -30 dBFS (0.0316 of full
  scale rms), because the reset power limit refuses most windows at 0.031.
- The look-ahead block makes a switch drain wait up to 64 in-service pairs and
  7 cycles after the last close. The block test has its own logarithm pair
  beside the segment test's.
- The SPI frame phases, the timed SPI model's jitter and the fault draws of
  the twin and short-fault tests come from the seeded C generator, but the
  defence, element, observation, register and target tests still draw some
  stimulus from `$urandom`, whose sequence differs between the simulator and
  Verilator.
- The rejected-window proof is split at the snapshot hand-off. The solver
  side is proved by k-induction (depth 4) under the hand-off contract, and
  the contract is proved on the qualifier and correlation engine bounded to
  40 cycles from reset, because its unbounded search did not converge.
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
- Each controller bank holds 816 bits per element, against a budget of
  about 300.
- The hold-bound assertions are not checked in the reduced build, where a
  second solve can queue behind a running one.
- Hold repair after layout of release 1.0 ended at 0.14 ns (Nisida-DPD-1) and
  0.17 ns (Nisida-DPD-4) at the fast corner, below its aim of 0.2 ns but
  positive.

Not built or not run:

- The Verilator build of the present testbench ends in an internal fault of
  the tool for the four-element reduced build, and on earlier sources for
  the one-element coverage model, so the Verilator run of the lists
  (`make test`) and the coverage gate (`make coverage`) are not in the
  per-landing run. On the sources before the revised units, coverage over the
  107 tests of `dv/tests/coverage_tests.list` was 97.6 % of lines and 97.2 %
  of branches with every cover point hit but the one allowed; the new cause
  bins and the revised units have not been through a coverage run.
- The per-landing run (`.ci/run` on a clean clone with an empty HOME) took
  1,336 s on 8 cores (170 processor minutes), within the aim of 30 minutes.
  It has not been timed on 2 cores; at its processor time it would not meet
  the aim of 100 minutes there.
- Synthesis, layout and the netlist checks have not been run on the revised
  RTL, so release 1.1 is not stated.
- The nightly tests of the revisions (N = 65,536, and the four-element runs
  at N = 16,384) have not all been run on the final RTL.
- The PDK's DRC and LVS decks have not been run on the layouts; the router's
  own DRC is clean.
- `make mutant-proofs` has not been run again on the revised RTL. On release
  1.0 it proved M24, M30, M33, M02 and M36 equivalent.
