.. =============================================================================
.. overview.rst
.. Nisida-DPD block description
.. =============================================================================

#####################
Nisida-DPD Data Sheet
#####################

1. Description
==============

Nisida-DPD adapts the cubic coefficient a3 of an analog predistorter,
u = x + a3 x|x|^2, placed ahead of a power amplifier. It observes the
predistorter input x (the reference ADC) and the PA output y (the observation
ADC) as paired 10-bit complex samples at 80 MS/s, fits y = g1 x + g3 x|x|^2 by
least squares over windows of N = 2^L pairs, and drives the residual
r3 = g3/g1 to zero through the predistorter's 8-bit I and Q coefficient DACs.

Every window is qualified before it is used. A window with clipped rails
beyond the limit, too little or too much power, a crest factor out of range,
a receiver gain step, a TX gap or too little amplitude spread is refused, and
the refusal is counted by cause. The solver refuses an ill-conditioned fit, a
result out of range and a poor fit. Only solved windows reach the
coefficient controller, which updates the codes through the measured 2x2
Jacobian from codes to r3 with a quantization-aware NLMS step.

The block has one clock, clk, at 80 MHz, equal to the pair rate, and one
asynchronous active-low reset. It is configured and observed over a mode-0 SPI
slave.

2. Builds
=========

Both builds wrap the same core, nsd_core, whose parameter NUM_ELEMENTS is 1 or
4. Table 1 lists them.

.. list-table:: Table 1. Builds
   :header-rows: 1
   :widths: 20 15 65

   * - Build
     - Top level
     - Elements
   * - Nisida-DPD-1
     - nsd_dpd1
     - One predistorter, no coupler switch
   * - Nisida-DPD-4
     - nsd_dpd4
     - Four predistorters observed one at a time through a 4:1 coupler
       switch (obs_sel), with a bank and a Jacobian per element

A reduced build (parameter LOG2N_LOW = 4) lowers the shortest window to 16
pairs for proofs and overrun tests. It is not a product build.

3. Units
========

The core contains the units of Table 2, each in its own module.

.. list-table:: Table 2. Units
   :header-rows: 1
   :widths: 25 25 50

   * - Unit
     - Module
     - Function
   * - Observation front end
     - nsd_obs_frontend
     - Pair capture, DC removal, rail detection, TX-enable alignment and
       guards, settle blanking, power products, window framing
   * - Window qualifier
     - nsd_qualifier
     - Window statistics, histogram, limits, gain-step and gap detection,
       one verdict per window
   * - Correlation engine
     - nsd_corr
     - phi, products, nine 48-bit accumulators, window snapshot
   * - Solver
     - nsd_solver
     - Block-floating least-squares solve, determinant-ratio and poor-fit
       tests, r3 and rho squared, Jacobian inversion
   * - Coefficient controller
     - nsd_coef_ctrl
     - Banks, Jacobian identification, NLMS update, DAC output stage
   * - Sequencer
     - nsd_sequencer
     - Run and hold, element modes, load grants, window enable
   * - Registers
     - nsd_regs
     - SPI slave, register file, counters

The specification of each unit is a document of its own: Interface
Specification, Front End Specification, Qualifier Specification, Correlation
Engine Specification, Solver Specification, Controller Specification and
Sequencer Specification. The Verification Plan lists the tests, and the Design
Review Record the review findings with their covering tests.
