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
  same delay.
- Window qualifier with a double-buffered 64-bin histogram, power, PAPR, clip
  and occupancy limits, log-domain gain-step and gap detection, and one
  verdict and one cause count per window.
- Correlation engine with nine 48-bit accumulators, one multiply per stage,
  and a window snapshot with overrun reporting.
- Solver with block-floating normalization, one pipelined 24x24 multiplier, a
  radix-4 divider, the determinant-ratio and poor-fit tests, and the Jacobian
  inversion job.
- Coefficient controller with Jacobian identification, the residual-form NLMS
  update, hysteresis, step limit and bounds, and a DAC output stage.
- Sequencer with RUN, DRAIN and HOLD, element modes, load grants in TX-off
  gaps or at a commanded boundary, and freeze handling.
- Mode-0 SPI slave with a fixed register map, a C register header
  (`sw/nsd_regs.h`) and a SystemVerilog register package.

## Repository

| Folder   | Contents |
|----------|----------|
| `rtl/`   | RTL and the file lists `nsd_dpd1.f` and `nsd_dpd4.f` |
| `doc/`   | Data sheet in reStructuredText: interface and unit specifications, verification plan, design review record |
| `dv/`    | Testbench, C reference model, plant models, stimulus generator, assertion checkers, test lists, mutant table |
| `formal/`| Proofs (SymbiYosys) |
| `syn/`   | Timing constraints |
| `sw/`    | C register header |
| `tools/` | Commands of the simulator and synthesis tools, and their versions |

## Running the checks

The continuous-integration run and the test command are

```
make lint docs elab test mutants
```

`make lint` runs Verilator `-Wall` and slang on both builds, `make docs`
parses every document, `make elab` runs the synthesis lint (no latch, loop,
undriven or multiply driven net), `make test` runs the self-checking unit,
top-level and closed-loop tests of `dv/tests/*.list` on fixed seeds, and
`make mutants` runs the mutants of the units whose own tests pass
(`dv/mutants/README.rst`). `make formal` runs the proofs and `make synth`
synthesis at the slow corner; neither is part of the per-landing run yet. The tools behind each target are listed in
`tools/README.rst`.

## Measured results

Each figure names the make target that measured it. Test figures are from the
fixed seeds of the test lists, under the simulator.

| Item | Measured | Target | Make target (test) |
|------|----------|--------|--------------------|
| Convergence, Nisida-DPD-1, N = 16,384, 35 dB | 7, 7, 8 and 11 accepted updates to the half-LSB floor on four seeds | at most 10 | `make test` (loop_converge_16k_dpd1, loop_converge_16k_s2_dpd1, loop_rotated_88_dpd1, loop_rotated_m92_dpd1) |
| Accuracy of r3 against the double-precision least-squares reference | 0.029 LSB-equivalent at N = 4,096, 0.015 at N = 16,384 | 1/8 | `make test` (loop_accuracy_4k_dpd1, loop_accuracy_16k_dpd1) |
| Stability once converged, optimum at c + 0.3 and c + 0.5 | 0 code changes per 64 accepted windows per axis | at most 1 | `make test` (loop_optimum_c03_dpd1, loop_optimum_c05_dpd1) |
| Clock, Nisida-DPD-1, slow corner, synthesis estimate | 12.5 ns met, 0.003 ns slack, 96,312 cells | 12.5 ns | `make synth` |
| Clock, Nisida-DPD-4, slow corner, synthesis estimate | 12.5 ns met, 0.03 ns slack, 113,844 cells | 12.5 ns | `make synth` |
| Solver latency, window solve | 112 cycles (solved) | at most 400 | `make test` (solver_latency) |
| Solver latency, Jacobian job | 43 cycles | at most 200 | `make test` (solver_latency) |
| Controller update latency | 16 cycles | at most 64 | `make test` (ctrl_ident) |
| Mutants of the solver and the controller | 13 of 15 killed, 2 waived as equivalent | no survivor | `make mutants` |

Synthesis trades spare time for area, so the slack it reports is small by
design. The timing figures are synthesis estimates. No layout has been run.

## Known issues

- `loop_converge_16k_s2_dpd1` takes 11 accepted updates to the half-LSB floor
  on its seed, one more than the target of 10.
- `clean_1k_dpd4` and `dc_steps_dpd4` were written before the four-element
  round robin and do not expect its dwell ends and switch halts.
- `obs_random_dpd1`, `obs_random_dpd4` and `obs_random_dpd1r` write
  TX_DELAY while windows run, and assertions of the sequencer (pipeline
  drain) and of the front end (pair alignment in the reduced build) fire.
- Under Verilator from a random initial state, the reset assertions of the
  front end and the sequencer can fire at the first clock edge, because the
  synchronized reset may start low without a falling edge.
- At the default stimulus level (-12 dBFS) the per-window r3 noise at
  N = 16,384 is close to the default good threshold of half an LSB, so TRACK
  entry is rare, the ADAPT limit trips and the element can park. The loop
  tests run at -9 dBFS.
- The solver's 24-bit arithmetic misses 1/8 LSB-equivalent at the smallest a3
  per code when x is weak: 0.22 LSB-equivalent at 0.10 of full scale rms and
  0.89 at 0.05, against less than 0.08 from 0.15 of full scale up.
- The DC estimate freezes on a raw word within the rail margin rather than on
  a corrected word that saturates, so that a stale estimate after a large
  offset step cannot freeze itself (Front End Specification, DC removal).
- The starvation interrupt counts all elements together, so in
  Nisida-DPD-4 one starving element is not flagged while others solve.
- Each controller bank holds about 460 bits per element, against a budget of
  about 300.
- `nsd_coef_ctrl.sv`, `nsd_solver.sv` and `nsd_regs_cfg.sv` are a little past
  600 lines of logic.
- The hold-bound assertions are not checked in the reduced build, where a
  second solve can queue behind a running one.
- Not yet part of the per-landing run, by plan: line and branch coverage, the
  proofs (`make formal`, which passes) and the mutants of the units whose own
  tests do not pass yet. The layout flow (`make pnr`) is not built.
