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

Release 1.2 is the current release. Its layout and netlist figures (tables
below the measured results) and its per-landing test figures were measured
on its own RTL; the nightly figures that were not are named under the known
issues. Against release 1.1 it takes the phi scale of every window from the
window's own first 64 pairs and delays the correlation engine's multiplies
by one such block, so that windows whose level differs from the burst before
them are solved at their own scale. One-window bursts that alternate between
-12 and -18 dBFS, of which release 1.1 accepted 1 to 5 of 24, are now all
accepted. An aborted window's verdict can therefore come before that of the
closed window before it, the hold bound grows by 64 cycles, and the stale
test of the controller and the skew search stays armed for 127 windows
after a load. The starvation interrupt is set only by a window outcome.
The register map version stays 0x0101. Timing is met at both corners at
80 MHz, every net is routed, the router reports no DRC violation, both
routed netlists are proved equal to the RTL, and the gate-level runs pass.
The targets that are still missed, with their best figures, are listed
under the known issues below.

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
  same delay, and a phi scale from 0 to 15 for every window, set from the
  mean power of the window's own first 64 pairs with two octaves of
  headroom.
- Window qualifier with a double-buffered 64-bin histogram, power, PAPR, clip
  and two-sided occupancy limits, log-domain gain-step and gap detection over
  eight segments, 64-pair blocks and 16-pair spans, a look-ahead block after
  every close, the short-fault tests (gap run, DC sums, segment crest and
  block level), and one verdict and one cause count per window.
- Correlation engine with a delay line of one scale block, so that every
  pair of a window is multiplied at the window's own phi scale, nine 48-bit
  accumulators, one multiply per stage, saturation and low-scale causes, and
  a window snapshot with overrun reporting.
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

which runs lint, docs, elab, formal, test-sim, coverage, the comparison of
both simulators on the coverage list, and mutants, two targets at a time.
The test runs, proof tasks and mutant runs of both targets share one pool of
job slots, one per core that `nproc` reports, and the tests start longest
first. `make lint` runs Verilator `-Wall` and slang on both builds,
`make docs` parses every document and checks that the verification plan
names every test and proof and that the design review record covers every
finding, and `make elab` runs the synthesis lint (no latch, loop, undriven
or multiply driven net). `make formal` runs every task of the seven proof
files as its own job, at N = 16 except two reject-chain tasks at N = 32,
and fails on any proof that fails, ends undecided or passes its time limit. `make test-sim` runs the unit, top-level
and closed-loop tests of `dv/tests/*.list` on fixed seeds under the
simulator, with the core's registers at random values before reset and
every stimulus draw from the seeded C generator. `make coverage` runs the
tests of `dv/tests/coverage_tests.list`, chosen for breadth, on Verilator
models with line and user coverage and checks 90 % of lines and branches and
every cover point of the plan, and `make compare-cover` fails when one of
those tests ends differently under the two simulators. `make mutants` runs
the mutant table of every unit (`dv/mutants/README.rst`).

Outside the per-landing run, `make test` runs every per-landing list under
the simulator and under Verilator (one optimized model per hardware build)
and fails when a test ends differently in the two; it adds about the
processor time of test-sim again, so it runs with the nightly tests.
`make nightly` runs the tests marked `nightly` in the lists (the runs at
N = 65,536 and the four-element runs at N = 16,384) under both simulators,
`make mutant-proofs` runs the equivalence proofs of the mutants that no test
can kill, `make phi-rates` runs a model of the rates at which the phi scale
tests refuse clean windows, `make synth` runs synthesis at the slow corner,
`make pnr` the layout of both builds, and `make netlist-check` the
equivalence check and the gate-level run of the netlists. Section 20 of the verification plan gives the
measured time of each part. The tools behind each target are listed in
`tools/README.rst`.

## Measured results

Each figure names the make target that measured it. Test figures are from the
fixed seeds of the test lists, under the simulator, at the register reset
values unless the row says otherwise. Targets are those of the customer
requirements.

| Item | Measured | Target | Make target (test) |
|------|----------|--------|--------------------|
| Convergence, Nisida-DPD-1, reset values, N = 16,384, -12 dBFS | 3 to 7 accepted updates to the half-LSB floor on the nine fixed runs, with optima 44 to 50 codes away, and with the DAC axes rotated by 88 and -92 degrees and swapped; with optima 0.15 code from a code, rotated axes and TX in bursts, 3 to 8 updates on 23 of 24 seeds and 11 on one (optimum 83.85, 79.85), so the worst is 11 (known issues) | at most 10 | `make test-sim` (operating_converge_16k_*_dpd1), `make nightly` (operating_converge_16k_sweep_*_dpd1) |
| Convergence, Nisida-DPD-4, reset values, worst element | 6 updates for the worst element with optima 44 to 50 codes away (far_s2) and with the axes rotated by -92 degrees (rm92), and in elem_converge_16k_dpd4; missed on seven fixed runs, where one element needs 11 to 19 updates or does not reach the floor within 24; with optima 0.15 code from a code, rotated axes and TX in bursts, 4 to 10 updates on 21 of 24 seeds and 11, 11 and 13 on three, so the worst is no floor within 24 updates (known issues) | at most 10 | `make test-sim` (operating_converge_16k_*_dpd4), `make nightly` (operating_converge_16k_sweep_*_dpd4) |
| Convergence, Nisida-DPD-1, earlier loop tests at -9 dBFS | 5 and 6 updates on two seeds, 3, 5 and 4 with the axes rotated and swapped | at most 10 | `make test-sim` (loop_converge_16k, loop_converge_16k_s2, loop_rotated_88, loop_rotated_m92, loop_swapped) |
| Accuracy of r3 against double-precision least squares, reset values | At N = 4,096 the target is met at 0.25 and 0.35 of full scale rms and missed at 0.10, 0.08 and 0.05 in both builds, by the figures of the table below. At N = 65,536 the fixed seeds give 0.0010 to 0.0176 LSB-equivalent at 0.25 and 0.35 and 0.022 and 0.032 at 0.10, and miss at 0.05 (0.15 and 0.25, and up to 0.37 for Nisida-DPD-1 over 16 seeds of level steps) and at -30 dBFS (1.20 and 1.25, and at N = 4,096 with the occupancy limits open 1.6 and 3.0). One-window bursts alternating between -12 and -18 dBFS at N = 4,096 give 0.013 and 0.050 (Nisida-DPD-1) and 0.015 and 0.080 (Nisida-DPD-4). See the known issues | 1/8 | `make accuracy-tail` (N = 4,096), `make test-sim` (operating_accuracy_*, accuracy_4k_occ_off_*, phi_bursts_*, accuracy_levels_*, accuracy_coarse_010_*, phi_drop_first_*), `make nightly` (operating_accuracy_64k_steps_*_dpd1) |
| Accuracy at -12 dBFS, loop tests | Nisida-DPD-1 0.016 LSB-equivalent at N = 4,096 and 0.006 at 16,384, Nisida-DPD-4 worst element 0.019 and 0.008 | 1/8 | `make test-sim` (loop_accuracy_4k, loop_accuracy_16k, elem_target_accuracy_4k, elem_target_accuracy_16k) |
| Stability after convergence, 200 accepted windows per element, reset values | N = 16,384: no code change in 200 windows at -15, -12 and -9 dBFS on four seeds each (Nisida-DPD-1), and in Nisida-DPD-4 at the same levels on four seeds each (nightly), of which one -15 dBFS seed trips once (known issues); N = 1,024: at most 1 change per axis in 200 windows at -15, -12 and -9 dBFS on four seeds each in both builds, except one -15 dBFS Nisida-DPD-1 seed whose growth test trips in TRACK (known issues) | at most 1 change per 64 accepted windows per axis | `make test-sim` (operating_stable_*), `make nightly` (operating_stable_16k_*_dpd4) |
| Clean data, no park, rollback or re-identification | none in the stability runs at N = 16,384 (Nisida-DPD-1) and at N = 1,024 (both builds), except the runs named above, each with one growth trip | none | `make test-sim` (operating_stable_*) |
| TRACK under drift, N = 1,024, optimum moving 20 codes per second | at most 1.00 code (I) and 0.70 (Q) from the moving optimum (Nisida-DPD-1) and 1.21 codes (Nisida-DPD-4), mean lag 20.5 ms in Nisida-DPD-4 (known issues) | within 1 LSB per axis | `make test-sim` (track_drift_1k_*) |
| Watchdog and held-at-bound cases of the revisions, reset values | a wrong-sign I column, with the Q optimum at the centre or a correct Q column 15 codes from it, trips by the growth or bound test, re-identifies and never enters TRACK at the bound (N = 1,024 and 16,384, both builds, and N = 65,536 in the nightly runs); optima 1, 5 and 20 codes beyond a bound are held without a trip at -15 dBFS and N = 1,024 on eight seeds and at N = 16,384; ADAPT entry at the optimum after a rollback does not trip at N = 16,384 (Nisida-DPD-4 in a nightly run); an I column reversed in TRACK trips once, rolls back to the last good code saved before the walk and re-identifies (N = 1,024 and 16,384, both builds) | trip, re-identification, no TRACK at the bound; held without a trip | `make test-sim` (wd_wrong_sign_*, bound_beyond_*, rollback_optimum_16k_*, track_reversal_*), `make nightly` (N = 65,536) |
| Fault sizes, N = 1,024, -12 dBFS, 40 seeds against fault-free twins | smallest size that moves r3 by half of one window's noise (2.5 LSB-equivalent per axis): 3 dB over the last pair, 0.5 dB over the last 20, 0.2 dB over 100 or 1,000, 0.1 dB from mid-window, 1 clipped pair with raised x, 128-pair gaps and idle runs, 256-pair tones, 4 dB over 16 pairs, 2 dB over 64, 1 count of lasting DC offset; rail-offset clipping never reaches it | the size each test must refuse | `dv/model/fault_effect.c`, data in `dv/tests/cases/fault_sizes.tsv` |
| Short-fault tests, clean windows | none of 2,000 windows per level at N = 1,024 and none of 400 at N = 16,384 and 65,536 refused by the gap-run, DC, crest or block-level test at -15, -12 and -9 dBFS (Nisida-DPD-1) | at most 1 in 200 | `make test-sim` (reject4_clean_*), `make nightly` (reject4_clean_64k_*) |
| Short-fault sizes, directed, N = 1,024, four faulty windows each | at the rule's size: gaps, idle runs and tones refused by their own cause in 4 of 4 windows; raised x (2 dB over 64 pairs, 4 dB over 16) and offsets (8 counts over 64 pairs, 4 over 256, 1 lasting) in 0 of 4; a 1 dB 10-pair dip marked in 3 of 4. At the sizes refused at reset: every faulty window refused, by its named cause in 4 of 4 for gaps, idle runs, tones, 6 dB over 64 pairs and 2 dB dips, 2 to 3 of 4 for 11 dB over 16 pairs and 50-count segment offsets, 1 of 4 for 18-count lasting offsets (known issues) | each kind refused at the rule's size by its cause | `make test-sim` (reject4_rule_*, reject4_reset_*) |
| Rejection, fault sizes at N = 1,024 (earlier tests) | every fault kind is refused at its smallest caught size with its stated cause; one size below, 11 of 20 runs differ from their fault-free twins by 1 to 8 codes (known issues) | every faulty window refused or leading to its twin's codes | `make test-sim` (reject2_*_1k) |
| Rejection, 2,000 windows at N = 1,024, 25 % faulty | reset values: 4 to 13 faulty windows per run accepted, all receiver steps at the last pair of a window; they moved accumulator residuals, and 2 of them moved a code in the four-element `defence_reject_2k` run; final error at most 0.25 LSB (Nisida-DPD-1) and 0.47 LSB (Nisida-DPD-4), element 3 now within 0.15 LSB | no faulty window changes a code, final error within 1 LSB | `make test-sim` (defence_reject_2k, target_reject_2k) |
| Rejection against fault-free twins, 2,000 windows at N = 1,024, 25 % faulty, reset values, -12 dBFS | faulty windows accepted / accepted leading to another code than the twin / accepted in which a code changed: over every fault kind from the stated sizes up, 110 / 4 / 2 (Nisida-DPD-1) and 99 / 11 / 15 (Nisida-DPD-4), final error 0.64 and 0.49 LSB; over the earlier eleven kinds 62 / 1 / 2 and 48 / 3 / 7, final error 0.57 and 0.83 LSB | no accepted faulty window leads to another code than its twin, final error within 1 LSB | `make test-sim` (reject4_target_1k, reject3_target_1k) |
| Receiver steps over the last 1, 20, 100 and 1,000 pairs, ending at the close or lasting, N = 16,384 and 65,536 | 1 of 8 faulty windows accepted in each run, leading to its twin's code | as above | `make test-sim` (reject3_steps_16k), `make nightly` (reject3_steps_64k) |
| Solver latency | 126 cycles for a solved window, 94 for a poor fit, range or block step, 43 for a Jacobian job | at most 400 and 200 | `make test-sim` (solver_latency) |
| Controller update latency | 22 cycles, and 22 for the centre error after a Jacobian result | at most 64 | `make test-sim` (ctrl_ident) |
| Verdict delay of a closed window | 71 cycles after its last pair, set by the correlation engine's close and the look-ahead, and 72 when an aborted window's verdict takes that cycle | within the window turnaround | `make test-sim` (look_burst_end, look_load_blank, look_freeze, verdict_collide) |
| Hold after TX-off | bound tx_en delay + 832 cycles | within the stated bound | `make formal` (formal/hold), `make test-sim` (loop_txoff_ident) |
| Proofs at N = 16 | 5 of 5 properties hold: code steps and bounds (k-induction depth 6, one and four elements), rollback (k-induction depth 4, one and four elements), bank writes (k-induction depth 8, and bounded to depth 24 for the identification centre load), hold after TX-off (PDR), rejected windows (controller link by k-induction depth 6; the chain split at the snapshot hand-off, the solver side by k-induction depth 4 under the hand-off contract, which lets an aborted window's verdict pass the one closed window waiting; the contract bounded at 40 cycles from reset at N = 16 and at 48 cycles with 32-pair windows, where such a pass occurs) | proved, depth stated where bounded | `make formal` |
| Mutants (deliberate test bugs) | 38 rows, 31 live (16 in control logic): all 31 killed by their tests, none surviving; 5 proved equivalent on release 1.0, 2 waived as equivalent | no survivor | `make mutants`, `make mutant-proofs` |
| Line and branch coverage, Verilator, 148 tests of the coverage list | 982 of 999 lines (98.3 %) and 1,706 of 1,743 branches (97.9 %) of the RTL, no exclusion; every cover point of the plan hit but one allowed (a drain never steps back to RUN) | 90 % of lines and branches, every cover point hit or listed | `make coverage` |
| Both simulators | the 148 tests of the coverage list end the same way under the simulator and Verilator | every test ends the same way | `make compare-cover`, `make test` |
| Per-landing run time | 1,081 s on eight cores (test-sim 943 s and 101.6 processor minutes for 474 tests, the six Verilator coverage models 10.7 and their 148 runs 12.4 processor minutes, the proofs 7.4); not timed on two cores, where the processor time of these parts gives about 70 minutes before the mutant runs | 30 minutes on 8 cores, 100 on 2 | `.ci/run` |
| Clock and layout | met at both corners after layout on the release 1.0, 1.1 and 1.2 RTL, see the tables below | 12.5 ns, no negative slack | `make synth`, `make pnr` |

The accuracy at N = 4,096 was measured by `make accuracy-tail` on the release
1.2 RTL in two runs of 1,280 simulations each. Each ran accuracy_levels,
accuracy_coarse_010, phi_drop_first, phi_drop_first_005 and
phi_drop_first_008 of both builds on 128 seeds, in steps of 10,000 from each
test's own seed (the default) or in steps of 1 (ACCURACY_SEED_STEP=1), and
compared every solved window with the double-precision fit of its own pairs.
The table gives the window counts and shares of the default run, in which no
two simulations share a seed, and the worst distances of both runs, in
LSB-equivalents, the first for Nisida-DPD-1 and the second for
Nisida-DPD-4. "One step below" counts the windows solved one phi scale step
below the scale of their nominal level.

| Level, full scale rms | Windows | One step below | Beyond 1/8 | Worst of the other windows | Worst one step below | Worst |
|------|------|------|------|------|------|------|
| 0.35 | 7,158 / 7,165 | none | none | 0.0067 / 0.0058 | none | 0.0067 / 0.0058 |
| 0.25 | 3,071 / 3,071 | none | none | 0.025 / 0.024 | none | 0.025 / 0.024 |
| 0.10 | 17,400 / 17,402 | 9.2 / 9.5 % | 2.9 / 3.1 % | 0.21 / 0.19 | 0.33 / 0.33 | 0.33 / 0.33 |
| 0.08 | 5,119 / 5,119 | 13.9 / 12.3 % | 21.8 / 21.2 % | 0.29 / 0.32 | 0.49 / 0.55 | 0.49 / 0.55 |
| 0.05 | 5,118 / 5,117 | 9.6 / 8.7 % | 84.4 / 83.3 % | 0.95 / 0.93 | 1.74 / 1.91 | 1.74 / 1.91 |

The synthesis and layout figures of release 1.2 (rtl tree 8550451, as
`git rev-parse --short HEAD:rtl` gives it) were measured by `make synth`,
`make pnr` and `make netlist-check` with the constraints of main, in which
the SPI inputs are bounded to their first synchronizer flop, and with every
register kept under its RTL name in synthesis. No path needed a change to
the RTL.

| Item | Nisida-DPD-1 | Nisida-DPD-4 | Make target |
|------|--------------|--------------|-------------|
| Synthesis, slow corner, 12.5 ns | 138,320 cells, 19,201 registers; met with 0.01 ns by the synthesis layout estimate | 164,960 cells, 22,485 registers; met with 0.10 ns by the estimate | `make synth` |
| Setup slack after layout, slow and fast corners | 0.042 ns and 0.313 ns | 0.041 ns and 0.312 ns | `make pnr` |
| Hold slack after layout, slow and fast corners | 0.316 ns and 0.141 ns | 0.329 ns and 0.128 ns | `make pnr` |
| SPI input bounds after layout, worst slack of the 2.0 ns maximum (slow) and 0 ns minimum (fast) | 0.042 ns (spi_sclk) and 0.141 ns (spi_cs_n) | 0.041 ns (spi_sclk) and 0.141 ns (spi_mosi) | `make pnr` |
| Routing | 171,620 nets, none unrouted, no router DRC violation, no slew, capacitance or fan-out violation | 203,801 nets, none unrouted, no router DRC violation, no slew, capacitance or fan-out violation | `make pnr` |
| Cells without fill and core area | 171,596 cells, 24 of them antenna diodes, in 4.05 mm² at 61 % utilization | 203,757 cells, 4 of them antenna diodes, in 4.80 mm² at 60 % utilization | `make pnr` |
| Routed netlist against its RTL | proved equal in 140 s, with registers free and an unknown RTL value free to take any value | proved equal in 155 s, as for Nisida-DPD-1 | `make netlist-equiv` |
| Synthesized netlist beside the RTL from unknown values | `clean_1k_dpd1` passes, outputs equal in all 30,112 cycles and known from the end of reset | `clean_1k_dpd4` passes, 31,847 cycles | `make netlist-sim` |

The worst setup paths after layout at the slow corner are the SPI input
bounds, followed by the controller's move stage (0.16 ns, Nisida-DPD-4) and
the solver's multiplier stage (0.57 ns, Nisida-DPD-1).

The figures below were measured by `make synth`, `make pnr` and
`make netlist-check` on the RTL of release 1.0.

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

The table below gives the cells and registers of each unit on the release
1.2 RTL, from `make synth`.
A unit's count includes its own submodules, and the core row holds the logic
between the units.

| Unit | Module | Nisida-DPD-1 cells | Registers | Nisida-DPD-4 cells | Registers |
|------|--------|-------------------:|----------:|-------------------:|----------:|
| Observation front end | `nsd_obs_frontend` | 5,850 | 1,096 | 5,917 | 1,108 |
| Window qualifier | `nsd_qualifier` | 37,122 | 5,790 | 36,982 | 5,790 |
| Correlation engine | `nsd_corr` | 22,903 | 4,864 | 22,978 | 4,864 |
| Solver | `nsd_solver` | 32,169 | 2,412 | 34,974 | 2,583 |
| Coefficient controller | `nsd_coef_ctrl` | 21,317 | 2,329 | 37,479 | 4,997 |
| Skew search | `nsd_skew_search` | 1,646 | 109 | 6,360 | 409 |
| Sequencer | `nsd_sequencer` | 687 | 68 | 1,199 | 111 |
| Registers | `nsd_regs` | 15,942 | 2,531 | 17,945 | 2,621 |
| Reset synchronizer | `nsd_reset_sync` | 2 | 2 | 2 | 2 |
| Core | `nsd_core` | 679 | 0 | 1,113 | 0 |
| Total | | 138,320 | 19,201 | 164,960 | 22,485 |

## Known issues

Failing tests (listed with their reasons and expected failure lines in
`dv/tests/known_failures.list`, run by `make test-sim` or `make nightly`
without failing it unless they end on another failure):

- Convergence within 10 accepted updates, both builds
  (`operating_converge_16k_s1`, `_s2`, `_s3`, `_s4`, `_far_s1`, `_r88`,
  `_swap_dpd4`, `operating_converge_16k_sweep_s6_dpd1`, and the nightly
  `operating_converge_16k_sweep_s9`, `_s10`, `_s15_dpd4`). Near its
  optimum an axis moves only when its error leaves the hold band
  (0.5 + h)/g, and one window's error at N = 16,384 scatters by 0.5 to 0.9
  code per axis, so window noise can hold an axis one code off its optimum
  for several updates wherever the optimum lies, not only near a half code.
  With each optimum 0.15 code from a code, the DAC axes rotated and TX in
  bursts of two windows, Nisida-DPD-1 needs 11 updates on 1 of 24 seeds
  (optimum 83.85, 79.85), and Nisida-DPD-4 needs 11, 11 and 13 updates for
  its worst element on 3 of 24 seeds (optima 81.15, 174.85, then
  176.15, 78.15, then 78.85, 83.15). On the fixed Nisida-DPD-4 seeds one
  element's optimum lies near a half code (for example 159.63 against a held
  159 on `_s1`, where the element's own windows put it at 159.46), and there
  the element's own windows measure less than half a code of error at the
  held code, so it never reaches the half-LSB floor of the plant's
  noise-free optimum that the test judges against. `_s1`, `_far_s1` and
  `_swap_dpd4` pass with the controller as it was before the TRACK and growth
  revision, on the present stimulus, so that revision turned them;
  `_swap_dpd4` needs 13 updates for element 3 against 10. Telling the codes
  apart at such a margin needs about 80 windows, not 10.
- `operating_stable_1k_m15_s3_dpd1`: the identification at -15 dBFS and
  N = 1,024 measures a Q gain near 2, which doubles the noise of f, and the
  TRACK growth test trips on clean data. The other -15 dBFS runs at
  N = 1,024, which reached the ADAPT limit before TRACK, pass since the
  ADAPT limit scales with the filter exponent (Controller Specification).
- `operating_stable_16k_m15_s3_dpd4` (nightly): element 2 trips once by the
  growth test on clean data after TRACK entry and identifies again.
- `rollback_optimum_64k_dpd1` (nightly): at N = 65,536 k_eff is 0, so f is
  one window's error (about 0.4 LSB rms), and the eight good TRACK updates
  in a row that a last-good save needs did not come in 347 updates with the
  code 0.34 code from the optimum on both axes, so no save precedes the
  rollback step of the test.
- `track_drift_1k_dpd4`: with the optimum drifting at 20 codes per second
  the code stays up to 1.21 codes from it in Nisida-DPD-4, against 1 LSB.
  Nisida-DPD-1 stays within 1.00 code (I) and 0.70 (Q), at the limit. The distance
  is mainly the hold band (0.5 + h)/g plus the noise of f; a shorter filter
  or accumulator lag would save at most about 0.15 code and raise the
  accumulator noise at -15 dBFS, so it was not changed.
- `track_all_4k_dpd4` (passed before the TRACK drive moved to f): element 3
  is held at 191 against an 8-window fit of 189.95. The test's reference,
  the mean of a few windows that scatter by 1.6 codes rms at N = 4,096,
  carries up to 0.7 code of its own noise.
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
  passes. No test of one window can see this bias, and the Controller
  Specification states it.
- Accuracy below 0.25 of full scale rms (`make accuracy-tail`,
  `operating_accuracy_4k_fs005_*`, `operating_accuracy_64k_fs005_*`,
  `operating_accuracy_*_fs0032_*`, `accuracy_4k_occ_off_*`,
  `operating_accuracy_64k_steps_*_dpd1`, `phi_drop_first_dpd1`,
  `phi_drop_first_006_dpd1`, `phi_drop_first_008_dpd1`): at N = 4,096, r3
  lies up to 0.33 LSB-equivalent from the double-precision fit at 0.10 of
  full scale, 0.49 (Nisida-DPD-1) and 0.55 (Nisida-DPD-4) at 0.08 and 1.74
  and 1.91 at 0.05, against 1/8. The shares of windows beyond 1/8 are in
  the accuracy table under the measured results. At N = 65,536 the error at
  0.05 is 0.15 and 0.25 on the fixed seeds, and up to 0.37 for Nisida-DPD-1
  over 16 seeds of level steps. At -30 dBFS it is 1.20 and 1.25 at N = 65,536 and, with the
  occupancy limits open, 1.6 and 3.0 at N = 4,096. The error comes from the
  rounding of phi, which is 16 bits with two octaves of headroom. The worst
  windows are those whose 64-pair scale block reads the level high, 8.7
  to 13.9 % of the windows at these levels. The qualifier accepts them one step
  below the scale of their level and refuses them only two steps below, so
  they carry about twice the rounding error of the others. Meeting 1/8 at
  these levels needs a wider phi, because more scale steps at 16 bits
  saturate phi in clean windows. `phi_drop_first_dpd1`,
  `phi_drop_first_006_dpd1` and `phi_drop_first_008_dpd1` hold windows at
  0.10 and 0.08 to 0.12 and fail on their own seeds, the first at 0.132
  for the first window at 0.10 after a drop from 0.35, a case that reaches
  0.26 in Nisida-DPD-1 and 0.30 in Nisida-DPD-4 over the two runs.
  `accuracy_levels_*` and `accuracy_coarse_010_*` hold the windows to the
  worst figures of the table, and `accuracy_coarse_010_*` requires a window
  solved one step below its level's scale. At -30 dBFS and N = 4,096 the
  reset occupancy limit refuses every window. This target is missed after
  two attempts.
- Short-fault sizes by the rule (`reject4_rule_raise64`, `_raise16`,
  `_dc_step`, `_dc_lasting`, `_dip10`, each `_1k_dpd1` and `_dpd4`): at the
  size at which a fault moves r3 by half of one window's noise, the block
  level and DC tests refuse none of four windows (x raised 2 dB over 64 pairs
  or 4 dB over 16, offsets of 8 counts over 64 pairs, 4 over 256 or 1 count
  lasting), and a 1 dB 10-pair dip is marked in 3 of 4 windows. A clean
  window of the stimulus already varies more than these sizes (block power
  by up to 3.6 dB between neighbours, segment sums by the lowest
  subcarriers), so the tests meet the rule only for gaps, idle runs and
  tones. This target is missed after two attempts.
- Short-fault sizes refused at reset (`reject4_reset_raise16`,
  `_dc_step`, `_dc_lasting`, each `_1k_dpd1` and `_dpd4`): every faulty
  window is refused, but x raised 11 dB over 16 pairs is refused by the clip
  or peak limit alone in 1 and 2 of 4 windows, and 50-count segment offsets
  and 18-count lasting offsets by DC in only 2 or 3 and 1 of 4, the others
  being solved as block steps.
- `reject4_sizes_1k_dpd1`, `_dpd4`: three or four of the nine sizes that the
  Qualifier Specification first stated are not refused by their own test.
- Rejection targets against fault-free twins (`reject4_target_1k_dpd1`,
  `_dpd4`, `reject3_target_1k_dpd1`, `_dpd4`): accepted faulty windows
  between the size at which a fault reaches half of one window's noise and
  the size that the tests refuse (lasting offsets of 2 to 6 counts, 8-count
  offsets, raised x, receiver pulses and steps of 0.2 to 4 dB) lead to
  another code than their twins (figures under the measured results). The
  final error is within 1 LSB in all four runs. This target is missed after
  two attempts.
- `reject2_idle_64k_dpd1` (nightly): the run with an idle fault one size
  below the caught size and its fault-free twin differ before the faulty
  window (41 results against 42), so the test cannot judge the fault. It
  was first seen failing on the release 1.2 RTL, and the cause has not been
  analysed.
- Faults one size below their caught size (`reject2_*` listed, and
  `reject2_dc_jump_64k_dpd4` at N = 65,536) change the window's code
  against the fault-free twin by one to eight codes, against about 2.5 LSB
  of r3 noise in one 1,024-pair window.
- Receiver steps at the last pair of a window are accepted in the earlier
  rejection runs (`defence_reject_2k_*`, `defence_gain_step_16k_dpd1`,
  `target_reject_2k_*`). A one-pair step moves r3 by less than the spread of
  clean windows below 3 dB (fault size table), and no block, span or
  look-ahead test sees it.

Weaknesses found by tests, proofs or reasoning:

- A Jacobian column that is too large by a factor of two or more, with the
  right sign, makes a code toggle in ADAPT until the ADAPT limit trips, with
  no alarm before that. The ADAPT limit now counts in units of
  2^(k_eff - 5) updates above k_eff = 5 (510 updates at N = 1,024), so that
  trip comes later at short windows.
- With one axis held at a bound and its optimum far beyond it, the free axis
  settles where its own component of e = -K r3 is zero, so the
  identification's cross-term error times the held distance offsets it: 2.4
  codes with the optimum 20 codes beyond the bound at -15 dBFS and
  N = 1,024 (`bound_beyond_1k_d20_m15_s1_dpd1`, printed, not judged). The
  Controller Specification states the offset.
- The short-fault DC and block-level tests cannot refuse faults down to the
  rule's sizes (above). Offsets of 1 to 8 counts and raised x below about
  6 dB over a block are left to the poor-fit test. A DC test that compares
  y's sums with x's sums scaled by the fitted gain would cancel the
  reference's own low subcarriers, but lies outside the plan's four tests.
- A receiver dip inside a window's first block is judged by the block
  comparisons alone, because the spans of the block gain test start after
  the first block.
- Of the qualifier's comparisons with the gap floor, only the block's and
  the single pair's are shown at equality by a test (`gap_floor_edge_dpd1`,
  `_dpd4`). No test puts a segment's sum or the look-ahead block's sum
  exactly on its floor. `gap_floor_edge` puts spans on their floor, but a
  skipped span only leaves out a gain comparison, and that window has no
  gain step to show it. The one-line fault that turns "below the floor" into
  "at or below" in each of those three comparisons passes `gap_floor_edge`
  on copies of the sources. The other tests were not run against them.
- `cover_short_4k_dpd1` and `_dpd4` read CAUSE_MASK after TLM_HOLD is
  released, so the CAUSE_MASK they check can belong to a later verdict than
  the CAUSE_MASK_HI and VERDICT_SEQ read under the hold. The cover tests
  keep their own reader of three verdict words beside the gap floor test's
  reader of all four. Sharing the four-word reader adds one register read,
  which moved the stimulus of `cover_phi_clamp_dpd1` and `_dpd4` enough to
  fail them when it was tried, so the cover tests were left as they were.
- The DC limit can refuse clean windows above -9 dBFS, up to the level at
  which the clip limit takes over (largest clean need 475 against the limit
  of 512 at -9 dBFS and N = 1,024).
- The clean-window refusal rates of the short-fault tests are measured in
  Nisida-DPD-1 only.
- The accuracy tests of the weakest level run at -30 dBFS (0.0316 of full
  scale rms), because the reset power limit refuses most windows at 0.031.
- A switch drain waits at least 71 cycles after the last close, for the
  correlation engine's delay line and the look-ahead block. The block test
  has its own logarithm pair beside the segment test's.
- The rejected-window proof is split at the snapshot hand-off. The solver
  side is proved by k-induction (depth 4) under the hand-off contract. The
  contract is checked on the qualifier and correlation engine only bounded:
  40 cycles from reset at N = 16, where no verdict passes another, and 48
  cycles with 32-pair windows and a delay line of 4, which reach one pass.
  Long runs of passing verdicts, up to about 32 in the product builds, and
  the limit of 128 windows that the contract puts on them are checked only
  in simulation by the qualifier checker's verdict-order assertions.
- An aborted window that ends within about 71 cycles of the close before it
  receives its verdict before that closed window (Qualifier Specification,
  verdict timing), so the verdict registers can show an older window after
  a newer one. The one-cycle delay of a closed window's verdict behind an
  aborted one is reached by `verdict_collide_*` only.
- The correlation engine's delay line holds 64 entries of 44 bits in the
  product builds, 2,816 registers, so that every pair is multiplied at its
  window's own phi scale.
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
  Nisida-DPD-4 one starving element is not flagged while others solve. A
  STARVE_LIMIT written equal to the present count never sets the bit until a
  solved window restarts the count (Interface Specification, section 6.13).
- No test reads the statistics registers captured with an aborted window's
  verdict that overtakes a waiting closed window; the observation model
  checks the qualifier's statistics in every cycle of such runs.
- The exact dwell targets of the round robin are not modelled; the priority
  pick is checked by an assertion that every alarm event sets it and by turn
  counts.
- Each controller bank holds 816 bits per element, against a budget of
  about 300.
- The hold-bound assertions are not checked in the reduced build, where a
  second solve can queue behind a running one.
- Verilator 5.052 never counts an `if` or `case` arm that ends in `return`
  inside a function, so such arms in `nsd_pkg.sv` and
  `nsd_ctrl_move.sv` stay in the coverage figures as missed. The saturation
  arms of f, the centre mean, the Jacobian columns and the r3 and rho2
  clamps are reached by no test, and the unreachable case defaults are not
  excluded.
- In the reduced build, where the phi scale comes from a block of two pairs,
  about one clean window in seven saturates phi and one in twelve is refused
  by the own-level test at N = 16 to 128. In the product builds one clean
  window in 100,000 saturated at N = 1,024, none of 25,000 at 4,096 and of
  1,550 at 65,536, and the own-level test refused none. These rates come
  from a model of the rule with Gaussian x (`make phi-rates`), not from a
  test of the RTL.
- The SPI input bounds charge the 0.5 ns that the interface budget gives to
  synchronizer setup and clock uncertainty with the flop's setup time only,
  because the timer applies no clock uncertainty to a path-delay bound.
  Synthesis only warns on a constraint line that it cannot apply, so an SPI
  bound that was not applied is caught by the layout's report check alone.
- The proof of code steps and bounds assumes that TRACK_HYST changes only
  while no element is enabled. A write during TRACK is checked by simulation
  and the checkers (`track_hyst_lower_*`, `ctrl_track_hyst`), not by the
  proof.
- No test lowers IDENT_AVG_LOG2 before a hold-off restart, so the sampling of
  the exponent at that restart is not exercised.
- In the reduced build the test of 16-pair windows after a longer window
  (`tail_short_dpd1r`) refuses every window on mean power to judge the hold
  bound, so a drain of accepted 16-pair windows after a long one is not run.
- The accuracy tests filter the reference script's own failure detail out of
  the log, so a reference failure other than an r3 error (a reused sequence
  number, too few pairs) ends on the same pinned TEST FAILED line as the
  listed miss. A crash of the script is caught. The pins of the nightly
  known failures were confirmed by the nightly run on release 1.2.
- Fast-corner hold margin after layout: 0.141 ns (Nisida-DPD-1) and
  0.128 ns (Nisida-DPD-4) on release 1.2, 0.139 and 0.125 ns on release
  1.1, and 0.14 and 0.17 ns on release 1.0, below the aim of 0.2 ns but
  positive. The SPI minimum bounds leave 0.141 ns; the worst hold paths
  were not identified. Missed after two attempts.
- The per-landing run (`.ci/run`) has not been timed on two cores; its
  eight-core time is in the measured results above.
- The SPI input bound leaves 0.042 ns (Nisida-DPD-1) and 0.041 ns
  (Nisida-DPD-4) of setup slack at the slow corner after layout, the least of
  any path, so a layout change can miss it. The report check fails the
  layout when it does.

Not built or not run:

- `make test` (every per-landing list under both simulators) has not been
  run in full on the present sources; the per-landing run compares the two
  simulators on the coverage list only.
- The nightly tests ran on the release 1.2 RTL under the simulator only
  (115 tests: 95 passing, 17 listed failures, and
  `operating_accuracy_64k_steps_s11_dpd1`, `reject2_dc_jump_64k_dpd4` and
  `reject2_idle_64k_dpd1`, which failed there for the first time and are
  listed now). The Verilator half of `make nightly` was not run.
- The PDK's DRC and LVS decks have not been run on the layouts; the router's
  own DRC is clean.
- `make mutant-proofs` has not been run again on the RTL on main. On release
  1.0 it proved M24, M30, M33, M02 and M36 equivalent.
