.. =============================================================================
.. controller.rst
.. Coefficient controller specification
.. =============================================================================

########################
Controller Specification
########################

1. Description
==============

The coefficient controller (nsd_coef_ctrl) turns solved windows into DAC
codes. It keeps one bank per element with the committed codes, two
accumulator residuals, the Jacobian J from codes to r3, its inverse K, the
identification state and the step schedule. Identification measures J by
perturbing the codes and has the solver invert it. In ADAPT and TRACK every
usable result moves an 8.12 accumulator toward the code-domain error
e = -K r3 with an NLMS step, and the committed code follows the accumulator
with hysteresis, a step limit and bounds. A filtered copy f of the error
decides when an element has converged, so that one noisy window neither holds
an element in ADAPT nor lets it leave early, and in TRACK f drives the
accumulator instead of e. Identification also measures the error at its
centre, e_c, from the mean r3 of all its windows. f starts from e_c, and e_c
is the reference of the ADAPT watchdog. In TRACK the bank saves the codes and
the metric of a converged element as last good. The watchdog compares every
update with its references, on one window's r3 and on f, and watches every
axis that sits at a bound. When the error grows it restores the last-good
codes and has the element identified again or parked.

The DAC output stage sits outside the banks. It holds the DAC registers, the
load pulses, the load counts, the load sequence numbers and the wait for an
identification centre of every element, because one load grant can update
every element at once.

The update arithmetic (products, e and the accumulator) is a separate module,
nsd_coef_update, so that proofs can leave it free. The step limit, the bounds,
the residual clamp and the watchdog thresholds are applied in nsd_ctrl_move,
the save and trip decisions are made in nsd_ctrl_watchdog, and the Jacobian
job slot is nsd_ctrl_job. The DAC output stage is nsd_ctrl_dac.

Fixed-point values below are integers. A code-domain value x stands for
x * 2^-12 codes, r3 for r3 * 2^-20 full-scale units, and J for J * 2^-24
full-scale r3 per code. floor() rounds toward minus infinity and sat_n()
saturates to the n-bit signed range.

2. Ports
========

Table 1 lists the ports. E is the NUM_ELEMENTS parameter (1 or 4).

.. list-table:: Table 1. Ports
   :header-rows: 1
   :widths: 28 6 14 52

   * - Port
     - Dir
     - Width
     - Description
   * - clk, rst_n
     - in
     - 1 each
     - Clock and asynchronous active-low reset
   * - cfg
     - in
     - cfg_t
     - Configuration from the register file
   * - solver_result
     - in
     - result_t
     - One-cycle pulse per window result or Jacobian result
   * - ctrl_jac_req
     - out
     - jac_req_t
     - Jacobian job request, valid held until accepted
   * - solver_jac_ready
     - in
     - 1
     - One-cycle accept of the job request
   * - fe_next_seq
     - in
     - 8
     - Sequence number the next window will take
   * - seq_ctrl_mode
     - in
     - E x mode_e
     - Element modes
   * - seq_ctrl_enable, seq_ctrl_ident_start, seq_ctrl_abandon
     - in
     - E each
     - One-cycle commands per element (section 8)
   * - seq_ctrl_grant
     - in
     - E
     - One-cycle load grant per element
   * - seq_ctrl_obs_elem, seq_ctrl_obs_settled
     - in
     - 2, 1
     - Observed element and switch settled
   * - ctrl_seq_ident_done, ctrl_seq_ident_fail, ctrl_seq_converge
     - out
     - E each
     - One-cycle pulses per element
   * - ctrl_seq_rollback
     - out
     - E
     - One-cycle pulse, watchdog trip with rollback (section 11)
   * - ctrl_seq_park
     - out
     - E
     - One-cycle pulse, watchdog trip that parks the element (section 11)
   * - ctrl_seq_load_pending, ctrl_seq_restore_pending
     - out
     - E each
     - A load is pending, and it is a restoring load
   * - ctrl_seq_busy
     - out
     - 1
     - A result is being processed
   * - ctrl_seq_jac_pending
     - out
     - 1
     - A Jacobian job is wanted or outstanding, or the centre error of its
       result is being computed (section 6.3)
   * - dac_i, dac_q
     - out
     - E x 8 each
     - DAC codes, offset binary
   * - dac_load
     - out
     - E
     - One-cycle pulse in the cycle an element's DAC codes change
   * - ctrl_bank_status
     - out
     - E x bank_status_t
     - Bank contents for the registers
   * - ctrl_load_count
     - out
     - E x 32
     - Loads per element, wrapping
   * - ctrl_event
     - out
     - ctrl_event_t
     - Event pulses for counters and interrupts
   * - ctrl_solver_ref_clear
     - out
     - E
     - One-cycle pulse per element that clears its poor-fit reference in the
       solver (section 8)

3. Element bank
===============

Table 2 lists the fields of one bank with their values after reset. Enable
(section 8) sets the same values except where the table says otherwise.

.. list-table:: Table 2. Bank fields
   :header-rows: 1
   :widths: 24 12 14 50

   * - Field
     - Bits
     - Reset
     - Content
   * - code_i, code_q
     - 8 each
     - 128
     - Committed codes. Enable loads the start codes.
   * - res_i, res_q
     - 14 each, signed
     - 0
     - Accumulator residuals, 12 fraction bits
   * - err_i, err_q
     - 21 each, signed
     - 0
     - Code-domain error e of the last update, 12 fraction bits
   * - filt_i, filt_q
     - 21 each, signed
     - 0
     - Filtered error f (section 5.4), 12 fraction bits
   * - jac
     - 4 x 24
     - 0
     - Jacobian J (jmat_t). Kept by enable.
   * - kinv
     - 4 x 18 + 6
     - 0
     - Inverse K (kmat_t). Kept by enable.
   * - ident_step
     - 3
     - IDLE
     - Identification step (Table 5). The bank holds CENTRE from the K write
       to the centre error write, and the output stage holds the wait for
       the centre load after it.
   * - centre_i, centre_q
     - 8 each
     - 128
     - Identification centre
   * - ident_count
     - 8
     - 0
     - Results taken at the current point, or hold-off results left
   * - ident_avg_log2
     - 3
     - 0
     - Averaging exponent a of the identification, taken from
       cfg.ident_avg_log2 at its start (section 6.1). Kept by enable.
   * - ident_sum_re, ident_sum_im
     - 32 each, signed
     - 0
     - Sum of r3 at c + delta minus sum at c - delta
   * - centre_sum_re, centre_sum_im
     - 33 each, signed
     - 0
     - Sum of r3 over every window of the identification (section 6.2)
   * - centre_err_i, centre_err_q
     - 21 each, signed
     - 0
     - Error at the identification centre e_c, 12 fraction bits (section 6.3)
   * - centre_fmetric
     - 32
     - 0
     - fmetric of e_c (section 5.4), reference of the ADAPT growth test
   * - mu_log2
     - 3
     - 0
     - Current step exponent m
   * - halve_count
     - 8
     - 0
     - Updates since the last halving
   * - good_run
     - 8
     - 0
     - Consecutive good updates, toward TRACK entry in ADAPT and toward a
       save in TRACK
   * - adapt_ref, adapt_ref_valid
     - 32, 1
     - 0
     - Metric of r3 at the identification centre (section 6.3)
   * - held_i, held_q
     - 1 each
     - 0
     - Axis held at a bound at the last update (section 5.5)
   * - settle_i, settle_q
     - 8 each
     - 0
     - Updates since the axis's last walking move (section 5.6)
   * - last_move_i, last_move_q
     - 2 each
     - NONE
     - Direction of the axis's last move since the identification start
       (NONE 0, UP 1, DOWN 2)
   * - still_i, still_q
     - 8 each
     - 0
     - Updates since the axis's last move (section 5.6)
   * - alarm
     - 1
     - 0
     - Set by a rejected Jacobian or a watchdog trip, cleared by enable and
       by a RES_JAC_OK result
   * - good_i, good_q, good_metric
     - 8, 8, 32
     - 128, 128, 0
     - Last-good codes, and the largest metric of the save run. Enable loads
       the start codes and a zero metric.
   * - good_fmetric
     - 32
     - 0
     - Largest fmetric of the save run, reference of the TRACK growth test
   * - run_metric, run_fmetric
     - 32 each
     - 0
     - Largest metric and fmetric of the current good run (section 11.1)
   * - wd_armed
     - 1
     - 0
     - The TRACK tests of the watchdog are armed
   * - wd_run
     - 8
     - 0
     - Consecutive updates above the one-window threshold
   * - growth_run
     - 8
     - 0
     - Consecutive updates above the growth threshold (section 11.2)
   * - bound_run_i, bound_run_q
     - 8 each
     - 0
     - Consecutive updates with the axis at a bound, f outward and not held
   * - adapt_count
     - 10
     - 0
     - ADAPT updates since the identification start
   * - trip_count
     - 4
     - 0
     - Watchdog trips since the last save or enable
   * - trip_cause
     - 3
     - TRIP_NONE
     - Test that caused the last trip (trip_cause_e, section 11.2). Cleared
       only by enable.

The output stage holds, per element, the fields of Table 3.

.. list-table:: Table 3. Output stage fields
   :header-rows: 1
   :widths: 24 12 14 50

   * - Field
     - Bits
     - Reset
     - Content
   * - dac_i, dac_q
     - 8 each
     - 128
     - Codes on the DAC pins
   * - force_load
     - 1
     - 0
     - Set by enable, so that the start codes load even where they equal
       the DAC codes
   * - restore
     - 1
     - 0
     - The pending change is a restoring load
   * - load_seq
     - 8
     - 0
     - fe_next_seq sampled at the last load
   * - seq_check
     - 1
     - 0
     - The stale test on sequence numbers is armed
   * - load_count
     - 32
     - 0
     - Loads of this element, wrapping
   * - centre_wait
     - 1
     - 0
     - K is written and the identification centre waits for its load
       (section 6.3)

A load is pending for an element when force_load is set or its committed
codes differ from its DAC codes.

A bank is written only by seq_ctrl_enable, by seq_ctrl_abandon, or in a cycle
in which seq_ctrl_obs_settled is high and seq_ctrl_obs_elem names the
element. Writes of the last kind are made from a result (section 4),
including the centre error write that follows a RES_JAC_OK result while
ctrl_seq_busy and ctrl_seq_jac_pending keep the switch still, by
seq_ctrl_ident_start, which the sequencer issues only for the observed
element, and by the restart at the end of a hold-off. The restart comes at
most two cycles after the result that ends the hold-off, before the switch
can move, because the sequencer waits for four idle cycles. A grant changes only the
output stage, whichever element is observed.

4. Result intake
================

A result is taken in the cycle of its solver_result pulse (cycle R). A window
result (jacobian = 0) is used only when every condition below holds.

- Its status is RES_OK. RES_SINGULAR, RES_RANGE, RES_RESIDUAL and
  RES_BLOCK_STEP results never change a code, a residual, J or an
  identification sum.
- tag.elem equals seq_ctrl_obs_elem and seq_ctrl_obs_settled is high. This is
  the bank-write rule, and it applies to every bank write made from a result,
  including a Jacobian result (checked against the job's element) and the
  hold-off count.
- The element is in IDENTIFY with an identification point running, or in
  ADAPT or TRACK with ident_step IDLE and result.seeding clear.
- The result is fresh.

result.seeding marks a window judged by the absolute poor-fit limit alone
while the solver collects the element's reference. Such a result is never
applied as an ADAPT or TRACK update. It is dropped without an event and
changes no field, including the watchdog counts. Identification takes it like
any other result, because identification moves no code on its error.

A result is stale when its element has a load pending, or when seq_check is
set and the window opened before the element's last load. The second test
takes d = (tag.seq - load_seq) mod 256 and calls the window older than the
load when d >= 128. seq_check is set at every load and cleared once
(fe_next_seq - load_seq) mod 256 >= 127, that is, once 127 windows have opened
since the load. The result of a window opened before the load can come up to
about 260 cycles after the load, while 127 windows take at least 254 slots
after the settle blank, so the test is still armed when that result arrives.
Because 127 is below 128, the check never mistakes a window for an old one
after the sequence numbers wrap. ctrl_event.stale is raised only by a RES_OK
result that meets the bank-write rule and would otherwise be used (IDENTIFY
with an identification point running, or ADAPT or TRACK with ident_step IDLE
and result.seeding clear) when it is stale or, in ADAPT or TRACK, arrives
while an update runs. Such a result is dropped. Other dropped results raise
nothing.

The sample taken at a load is the value of fe_next_seq in the grant cycle, the
clock edge at which dac_i and dac_q change. A window that opens in the first
cycles after a load still holds pairs sampled before it, and the settle blank
of the front end aborts it. That requires a window longer than the tx_en delay
plus one, which every product build meets and which the reduced build must
keep by its tx_en delay setting.

Results must arrive at least 32 cycles apart. The solver's own latency gives
that spacing, because its shortest item, the Jacobian job, takes longer. The
assertion checker flags a window result that arrives while an update is still
running.

5. Update
=========

5.1 Error
---------

The code-domain error is computed from the 24-bit r3 and the bank's K.
With kexp the signed exponent of K and s = kexp - 5,

::

    x_i = -(k00 * r3_re + k01 * r3_im)
    x_q = -(k10 * r3_re + k11 * r3_im)
    e   = sat_21(x * 2^s)                        for s >= 0
    e   = sat_21(floor((x + 2^(-s-1)) / 2^-s))   for s < 0

so e is rounded to the nearest 2^-12 code with ties toward plus infinity and
saturated to +-256 codes. The four products, the two squares of the metric
below, the square of the growth floor and the two squares of fmetric
(section 5.4) are made one per cycle on one 24 x 24 multiplier.

The metric of a result is

::

    metric = min(2^32 - 1, floor((r3_re^2 + r3_im^2) / 2^12))

5.2 Accumulator and code
------------------------

Each axis keeps its committed code c and residual res. The accumulator is
driven by u, which is e of section 5.1 in ADAPT and the filtered error fm of
section 5.4 in TRACK. In TRACK a code change therefore needs a shift of the
optimum that lasts for about 2^keff windows, and the noise that reaches the
accumulator does not grow as N falls. With the step exponent m and the
hysteresis threshold T = 2048 + h, where h is 0 in ADAPT and cfg.track_hyst in
TRACK, one update computes

::

    diff = u - res
    step = diff                                  for m = 0
    step = floor((diff + 2^(m-1)) / 2^m)         for m >= 1
    acc  = res + step

If ``|acc| <= T``, res takes acc and the code stays. Otherwise the code moves.

::

    q    = floor((acc + 2048) / 4096)
    move = max(-step_max, min(step_max, q))
    c'   = max(code_min, min(code_max, c + move))
    res' = max(-T, min(T, acc - 4096 * (c' - c)))

The rounding of c + acc is to the nearest code with ties toward plus infinity.
Because ``|acc| > T >= 2048``, q is never zero. A code held by step_max = 0 or by
a bound leaves res at +-T. The residual never leaves +-(0.5 + h) codes after an
update, with h the value that update used, and e, diff and acc are wide enough
that no sum wraps. h is read from cfg.track_hyst at each update, so a write of
the field applies from the next update of each element. A residual left by an
earlier update can lie outside the new band until then, and that update brings
it inside.

With a Jacobian that is off, e is a scaled distance. On an axis with loop
gain g (g = 1 for an exact J, and K J differs from the identity by the
identification error), the accumulator settles on g times the distance from
the code to the optimum, and TRACK moves the code only when that exceeds
0.5 + h. TRACK can therefore hold a code up to (0.5 + h) / g codes from the
optimum, and ADAPT up to 0.5 / g.

In TRACK the code follows a drifting optimum with a lag of about
2^keff + 2^m updates of the element, the filter's and the accumulator's time
constants. A drift of v codes per second, with T seconds between updates of
the element, adds about v T (2^keff + 2^m) codes to the distance that TRACK
holds. An axis in TRACK therefore stays within (0.5 + h) / g of the optimum,
plus twice the noise of f (Table 4), plus that drift term. The drift term
stays below 0.1 code up to 20 codes per second at N = 1,024 and 2 codes per
second at N = 16,384 at reset values, in both builds (about 0.03 and 0.13
code at N = 1,024 in Nisida-DPD-1 and Nisida-DPD-4, whose element is observed
one quarter of the time), and these are the supported drift rates. The hold
band (0.5 + h) / g is the same without drift, so a drifting axis stays within
1 LSB only where g and the noise of f leave room for it, as in section 12 for
track_hyst.

The accumulator follows the mean of u, so an axis is held at the code nearest
to the optimum as the windows measure it. That estimate carries the noise of
the averaged windows and any offset of r3 itself. Where the optimum lies close
to a half code, the noise decides which of the two neighbouring codes is held,
and either one stays, because the distance measured at it is below 0.5 + h.

5.3 Step schedule
-----------------

The step exponent comes from cfg.mu_adapt_log2 and cfg.mu_track_log2, where a
value of 7 acts as 6. Identification done sets mu_log2 to the adapt exponent
and clears halve_count. Each ADAPT update uses mu_log2 and then increments
halve_count. When halve_count equals cfg.mu_halve_updates, it returns to zero
and mu_log2 increments if it is below the track exponent. The 8-bit count
wraps at 256, so a value written below the count acts after the wrap. A
cfg.mu_halve_updates of zero stops the halving. A TRACK update uses the track
exponent and writes it to mu_log2.

5.4 Filtered error
------------------

Each axis keeps a filtered error f in the format of e (21 bits signed, 12
fraction bits). Its weight comes from the filter exponent k
(cfg.conv_filt_log2) and from the window size of the result, L = tag.log2n,
so that the filtered noise is about the same at every N:

::

    keff = max(0, k - max(0, L - 10))

One update, with e the error of section 5.1 and f the stored value, forms

::

    fm    = e                                          when adapt_ref_valid is clear
    fm    = f + d                                      otherwise
    d     = e - f                                      for keff = 0
    d     = floor((e - f + 2^(keff-1)) / 2^keff)       for keff >= 1
    f'    = sat_21(fm - 4096 * (c' - c))

where c and c' are the code before and after the update on the same axis
(section 5.2), so f stays an estimate of the distance from the committed code
to the optimum. fm is formed before the accumulator step, which uses it in
TRACK. f is loaded with the centre error e_c when K is written (section 6.3),
which also sets adapt_ref_valid, so every ADAPT update starts from the
identification. An update with adapt_ref_valid clear, which the sequencer
never issues because ADAPT follows identification, loads f with its own e as
above. fm always lies between f and e, so it needs no saturation. A tripping
update writes zero to f instead of f' (section 11.3), and an enable zeroes
it. Measurement windows leave f unchanged.

The good test, TRACK entry, the save and the tests of sections 5.5 and 11.2
use fm, the filtered distance from the code the window was measured at. With
k = 0, fm equals e at every update.

The growth tests compare the squared magnitude of fm over both axes, in units
of 2^-12 codes squared:

::

    fmetric = floor((fm_i^2 + fm_q^2) / 2^12)

fmetric is below 2^30 and needs no saturation. Its floor comes from
cfg.wd_floor_f, a magnitude in codes with 12 fraction bits:

::

    x       = max(0, max(0, L - 10) - k)
    floor_f = floor(wd_floor_f^2 / 2^(12 + x))

x is zero while keff > 0, where the filter keeps the noise of f the same at
every N, so the floor is then constant in codes. Only where keff is zero
does the noise of fm fall as 1/sqrt(N), and the floor's square falls with it.

With the error noise sigma_e of one window on one axis and the weight
a = 2^-keff, the filtered noise is sigma_e * sqrt(a / (2 - a)). Table 4
gives it for the default stimulus (-12 dBFS rms, 35 dB observation SNR, the
testbench plant of 1/512 full-scale a3 per code) at the reset value k = 6.

.. list-table:: Table 4. Filter noise at the default level, k = 6
   :header-rows: 1
   :widths: 16 16 16 26 26

   * - N
     - L
     - keff
     - sigma_e of one window (LSB)
     - sigma of f (LSB)
   * - 1,024
     - 10
     - 6
     - 2
     - 0.18
   * - 4,096
     - 12
     - 4
     - 1
     - 0.18
   * - 16,384
     - 14
     - 2
     - 0.5
     - 0.19
   * - 65,536
     - 16
     - 0
     - 0.25
     - 0.25

The error noise grows as the stimulus falls, to about 5 LSB at -15 dBFS and
N = 1,024, so the filtered noise there is near 0.45 LSB.

5.5 TRACK entry
---------------

An axis is at its bound, pointing outward, when c = code_max and fm > 0, or
c = code_min and fm < 0, where c is the code before the update. Such an axis
is held when the identification's error pointed the same way, its own error
has shrunk since then by more than a quarter of delta and, in TRACK, the
element's error has not grown since the last save:

::

    held = outward and sign(centre_err) = sign(fm)
                   and |fm| < |centre_err| - 1024 * 2^d
                   and not (TRACK and growth_above)

centre_err is the axis's e_c (section 6.3), 1024 * 2^d is delta / 4 in the
format of fm (d as in section 6.1), and growth_above is the TRACK growth
test of section 11.2 at the same update. A correct Jacobian reaches a bound
beyond which its optimum lies with an error at least delta smaller than at
the centre, because the centre lies at least delta inside the bounds, and
the noise of e_c is below delta / 4 (Table 10, ident_avg_log2), and it
reaches the bound that e_c points to. A wrong-sign column arrives there with
a larger error, or at the other bound where e_c itself was measured across a
plant change (the mean r3 then mixes windows before and after the change),
and neither counts as held. A correct column whose e_c on this axis was
turned inward by a large error on the other axis also fails the held test at
the bound, trips and identifies again from there. An axis at its bound,
outward and not held counts toward the bound test of section 11.2. held_i
and held_q report the held test of the last update.

While one axis is held at its bound, the other axis settles where its own
component of e = -K r3 is zero. The r3 left by the held axis reaches that
component through the cross term of K J, which is the identification's
error, so the free axis settles about eps * D codes from its own optimum,
where D is the held axis's distance to its optimum and eps the cross term.
The rms of eps is the column error of Table 10 (delta_log2), 16 percent at
-15 dBFS and N = 1,024 and about 3 percent at N = 16,384, so an optimum
20 codes beyond a bound leaves the free axis about 3 codes rms from its
optimum at N = 1,024 and 0.6 code at N = 16,384. Forming the free axis's
error with the held axis's share removed does not help, because that share
is known only through the measured column, and K times the measured J is
the identity. The cost in r3 is of second order. With columns near
orthogonal, a free axis 2.4 codes off beside a held axis 20 codes off
raises ``|r3|^2`` by about 1.5 percent over its least value.

An axis is good at an update when its settle count after the update (section
5.6) is at least 2^keff and either ``|fm| <= cfg.good_thresh`` or the axis is
held.

In ADAPT, good_run counts updates in which both axes are good, saturating at
255, and returns to zero at any other update. An update meets the TRACK entry
condition when both axes are good, the incremented good_run is at least
cfg.track_count (zero acts as one), and the incremented adapt_count (section
11.2) is at least 2^keff. At such an update ctrl_seq_converge pulses for the
element and good_run returns to zero, unless the watchdog trips at that
update (section 11.2). The sequencer then moves the element to TRACK. In
TRACK good_run counts toward a save (section 11.1).

5.6 Settle count
----------------

f is shifted by every code move on the assumption that the move went toward
the optimum. Under a wrong-sign column each move goes the other way, so f
falls by the moved distance while the true error grows by it. A column that
walks the code one step at a time keeps f near zero for as long as the walk
lasts, and at a bound f then rises through zero toward the true error. In both
intervals ``|fm|`` is small and the axis would pass the good test. Each axis
therefore keeps a settle count, and the good test waits until f has had
2^keff updates, its own time constant, to follow the windows since the last
move that could have biased it.

At an update with the move m = c' - c on the axis (section 5.2, before a trip
replaces the codes), the settle count

- returns to zero when ``|m| >= 2``,
- returns to zero when ``|m| = 1`` and last_move of the axis has the same
  direction as m, or the axis has not moved in the 2^keff updates before this
  one (still >= 2^keff),
- returns to zero when the axis is at its bound with fm pointing inward by
  more than the growth floor (c = code_max and fm < -wd_floor_f, or
  c = code_min and fm > wd_floor_f),
- otherwise increments, saturating at 255.

When m is not zero, last_move takes its direction and still returns to zero.
Otherwise still increments, saturating at 255. The identification start, a
trip and an enable zero the three fields.

The first move of a walk comes after a rest, and under a wrong-sign column it
leaves f near zero while the true error has grown by two codes, so it clears
the count. So does every later step of the walk, which goes in the same
direction. A walk that ends at a bound leaves f inward by about twice the
walked distance, and f then rises through zero toward the outward error with
the filter's time constant. That takes longer than 2^keff updates when the
walk was long, so the count restarts for as long as f stays inward by more
than the growth floor, where a correct Jacobian would already have moved the
code off the bound.

A move back in the other direction soon after a move does not clear the
count. A code near a half code dithers between two neighbours in ADAPT, whose
hysteresis is zero, at -15 dBFS and N = 1,024 about once in 20 updates, and
every such pair of moves leaves f unbiased under a correct Jacobian. Only the
first move after a rest of 2^keff updates, about once in 200 updates there,
clears the count, so the count does not hold such an element in ADAPT until
its ADAPT limit. A TRACK move that follows drift also clears it and defers
the next save by 2^keff updates.

6. Identification
=================

6.1 Steps
---------

Identification runs while the element is in IDENTIFY. Table 5 lists the steps
of ident_step. With delta = 2^d, where d is cfg.delta_log2 and values above 4
act as 4, M = 2^a, where a is the bank's ident_avg_log2, and centre (ci, cq),
each step commits the code of the next point as it starts.

.. list-table:: Table 5. Identification steps
   :header-rows: 1
   :widths: 12 10 24 54

   * - Step
     - Value
     - Committed code
     - Ends when
   * - IDLE
     - 0
     - unchanged
     - seq_ctrl_ident_start
   * - PLUS_I
     - 1
     - (ci + delta, cq)
     - M results taken
   * - MINUS_I
     - 2
     - (ci - delta, cq)
     - M results taken. J column 0 is written.
   * - PLUS_Q
     - 3
     - (ci, cq + delta)
     - M results taken
   * - MINUS_Q
     - 4
     - (ci, cq - delta)
     - M results taken. J column 1 is written.
   * - JOB
     - 5
     - (ci, cq)
     - The Jacobian result arrives
   * - CENTRE
     - 6
     - (ci, cq)
     - The centre error is written and the centre code has loaded
   * - HOLDOFF
     - 7
     - (ci, cq)
     - cfg.ident_holdoff window results have passed

seq_ctrl_ident_start takes the centre from the committed code moved inside
[code_min + delta, code_max - delta] on each axis, zeroes the residuals, the
sums, the centre sums, ident_count, adapt_ref_valid, wd_armed, wd_run,
growth_run, bound_run_i and bound_run_q, adapt_count, the settle counts and
last_move, sets ident_avg_log2 to cfg.ident_avg_log2, and enters PLUS_I. A
restart after the hold-off does the same. A start during a running
identification restarts it around the stored centre.

The field is sampled in the cycle of the start, and only there, so every
identification uses one M from its first result to its centre error. Every
reader of a takes the bank's value: the end of each point in Table 5, the
column scale of section 6.2 and the centre mean of section 6.3. A write of
cfg.ident_avg_log2 therefore applies from the next start or restart of each
element, and never changes a running identification. In Nisida-DPD-4 each
element samples the field at its own start.

6.2 Measurement
---------------

Each point takes the next M results that are used (section 4). Because every
point commits a new code, its first results wait for the load and for windows
that open after it. A result at a plus point adds r3_re and r3_im to the sums
and a result at a minus point subtracts them. After the minus point of an axis
the column of J is written from the sums D and the sums return to zero.

::

    s = 3 - d - a
    J = sat_24(D * 2^s)                          for s >= 0
    J = sat_24(floor((D + 2^(-s-1)) / 2^-s))     for s < 0

Row 0 of the column comes from the r3_re sum and row 1 from the r3_im sum.

Every result taken at any of the four points also adds r3_re and r3_im to
centre_sum_re and centre_sum_im, plus and minus points alike. The plus and
minus points of each axis lie symmetrically about the centre, so the mean of
r3 over the 4M windows is r3 at the centre, with the noise of 4M windows.
The sums hold 4M results of 24 bits for every a from 0 to 7 without
wrapping.

6.3 Jacobian job
----------------

After the last point the centre is committed and the element requests a
Jacobian job. The controller keeps one job outstanding at a time and requests
for the lowest-numbered element in JOB. ctrl_jac_req.valid is held with the
element and J until solver_jac_ready, and the job is then outstanding until
its result (jacobian = 1) arrives. ctrl_seq_jac_pending is high while any
element is in JOB or holds CENTRE in its bank, or a job is outstanding.

A RES_JAC_OK result writes K, sets ident_step to CENTRE, sets mu_log2 and
halve_count as in section 5.3, and clears good_run and the alarm. The
controller then computes the error at the centre with the new K. With a
the bank's ident_avg_log2 (section 6.1), it forms

::

    r3_c = sat_24(floor((centre_sum + 2^(a+1)) / 2^(a+2)))     per component
    e_c  = -K r3_c                                              section 5.1

with the arithmetic, rounding and saturation of section 5.1, on the update's
multiplier. Its write sets centre_err_i and centre_err_q to e_c, loads f with
e_c on both axes, sets adapt_ref to the metric of r3_c (section 5.1) and
adapt_ref_valid, sets centre_fmetric to the fmetric of e_c (section 5.4),
and returns ident_step to IDLE. The first ADAPT update therefore starts from
the identification, and both ADAPT references have the noise of 4M windows
instead of one. While the computation runs, ctrl_seq_busy and
ctrl_seq_jac_pending are high, and results of the element are not used,
because it is in IDENTIFY with ident_step CENTRE. Table 8 gives the latency.

When the centre has already loaded at the centre error write,
ctrl_seq_ident_done pulses with the write. Otherwise centre_wait is set and
the element stays in CENTRE until the grant that loads the centre. That load clears centre_wait and pulses
ctrl_seq_ident_done in the cycle after dac_load, and no bank is written,
because the element need not be observed at its load. An enable, abandon or
identification start of the element in the grant cycle or the cycle after
clears centre_wait without the pulse, and one during the centre error
computation discards it. ctrl_bank_status reports ident_step CENTRE while
the bank holds it or centre_wait is set. A RES_JAC_ILL result keeps the old K, pulses
ctrl_seq_ident_fail with ctrl_event.alarm, sets the alarm and enters
HOLDOFF with ident_count = cfg.ident_holdoff. Every window result of the
element that passes the bank-write rule, of any status, counts one down.
At zero the identification restarts around the stored centre, so a hold-off
of zero restarts at once. A Jacobian result that fails the bank-write rule is
dropped and the element requests the job again.

6.4 Abandon
-----------

seq_ctrl_abandon during a running identification, CENTRE included, commits
the centre, marks the pending change as a restoring load, clears centre_wait
and returns the element to IDLE without ctrl_seq_ident_done. An outstanding
job for the element is cancelled, and so is one of an element that is enabled
or starts a new identification. A request not yet accepted stays up until the
solver accepts it, so the handshake is kept, and the result of a cancelled
job is discarded. An abandon in IDLE without centre_wait changes nothing.

7. DAC output stage
===================

seq_ctrl_grant[e] loads element e if it has a load pending. The DAC codes take
the committed codes, dac_load[e] pulses in the cycle they change, load_count
increments, load_seq samples fe_next_seq, seq_check is set, and force_load and
restore clear. A grant to an element with nothing pending does nothing. A
commit in the grant cycle lands after the load and leaves a new load pending.

ctrl_seq_load_pending[e] is the pending condition of section 3, and
ctrl_seq_restore_pending[e] is that condition with restore set. restore is set
by an abandon and by a watchdog trip, and cleared by a load or by any other
commit. A load of an element in CENTRE ends its identification as section 6.3
describes.

8. Commands
===========

seq_ctrl_enable[e] loads the committed codes and the last-good codes from the
start codes, zeroes the residuals, the errors, the filtered errors and
good_metric, clears the
identification, schedule, status and watchdog fields of Table 2, and sets
force_load, so a load is pending. The sequencer checks the bounds and delta
before it issues the enable. An update for the element still in flight when it
is enabled, or when it starts or abandons an identification, is discarded.

ctrl_solver_ref_clear[e] pulses for one cycle in the cycle after
seq_ctrl_enable[e], after seq_ctrl_ident_start[e], after a hold-off restart of
element e (section 6.3), and together with ctrl_seq_rollback[e] or
ctrl_seq_park[e] after a trip. An abandon does not clear the reference.
Identification start and restart therefore clear it before the first
measurement, so the solver seeds the reference from identification windows,
which move no code. Pulses that fall in one cycle for one element give one
pulse.

Table 6 gives the priority of the commands when they meet in one cycle for one
element.

.. list-table:: Table 6. Command priority
   :header-rows: 1
   :widths: 10 90

   * - Order
     - Command
   * - 1
     - seq_ctrl_enable
   * - 2
     - seq_ctrl_abandon
   * - 3
     - seq_ctrl_ident_start
   * - 4
     - A result or a hold-off restart

9. Status and events
====================

ctrl_bank_status carries the bank fields of the same names, among them
centre_err_i, centre_err_q and trip_cause, with load_pending from the output
stage. ctrl_event is registered, and each of its
bits, listed in Table 7, is a one-cycle pulse. Several elements can raise a pulse in one
cycle (a load grant loads every pending element), so each bit is the OR over
the elements, and elem names the element of an update or a stale result when
there is one, otherwise the lowest element with a pulse.

.. list-table:: Table 7. ctrl_event
   :header-rows: 1
   :widths: 20 80

   * - Bit
     - Pulse
   * - update
     - An update was written to a bank
   * - stale
     - A solved result was dropped as stale or while an update ran
   * - ident_done, ident_fail
     - As ctrl_seq_ident_done and ctrl_seq_ident_fail
   * - converge
     - As ctrl_seq_converge
   * - rollback
     - A watchdog trip, with rollback or parking
   * - alarm
     - A rejected Jacobian or a watchdog trip
   * - load
     - Some element loaded, in the cycle of its dac_load

10. Timing
==========

Table 8 gives the latencies, counted from the result pulse in cycle R. A
value is visible in the cycle given.

.. list-table:: Table 8. Latencies
   :header-rows: 1
   :widths: 60 40

   * - Event
     - Cycle
   * - K written and ident_step CENTRE after a RES_JAC_OK result,
       ctrl_seq_ident_fail after a RES_JAC_ILL result
     - R + 1
   * - Sums, counts, J column and next point of an identification result,
       ctrl_event.stale
     - R + 2
   * - Centre error, f, adapt_ref and centre_fmetric after a RES_JAC_OK
       result, ident_step IDLE, and ctrl_seq_ident_done when the centre has
       loaded
     - R + 22
   * - Codes, residuals, e, f and schedule of an update, last good and
       watchdog fields, ctrl_event.update, ctrl_seq_converge,
       ctrl_seq_rollback, ctrl_seq_park, ctrl_solver_ref_clear of a trip
     - R + 22
   * - ctrl_seq_ident_done after the centre loads
     - one cycle after dac_load
   * - ctrl_solver_ref_clear after an enable, an identification start or a
       hold-off restart
     - one cycle after the command or the restart

ctrl_seq_busy is high in cycles R + 1 to R + 21 for an update and for a
RES_JAC_OK result, and in cycle R + 1 for any other result, so it is never
high for more than 21 cycles in a row while results keep the spacing of
section 4. The update fits the controller's budget of 64 cycles.

11. Last good and watchdog
==========================

11.1 Save
---------

The metric of section 5.1 is an unsigned 32-bit integer. With r3_re and r3_im
the 24-bit integers of the result, one metric LSB stands for 2^-28 in units
of full-scale r3 squared, and the value saturates at 2^32 - 1.

With S = cfg.save_count not zero, good_run counts consecutive TRACK updates in
which both axes are good (section 5.5, including the held test) and returns
to zero at any other TRACK update. run_metric and run_fmetric hold the
largest metric and fmetric of the updates that good_run counts. An update in
which both axes are good sets them to its own metric and fmetric when the
good_run before it was zero, and to the larger of the held and its own
values otherwise. Other updates leave them unchanged. The references of the
TRACK tests are therefore the largest values of the save run rather than of
one window, so an element held at a bound with an optimum 20 codes beyond it
is not judged against a window that happened to be small. When it reaches S at an update that does
not trip, good_run returns to zero and the update saves last good:

- good_i and good_q take the codes committed before the update, which are
  the codes the window was measured at,
- good_metric and good_fmetric take run_metric and run_fmetric after the
  update,
- wd_armed is set and trip_count returns to zero.

The rest of the update is applied as usual, so the committed codes can move
away from the saved ones in the same update. S = 0 turns saving off. good_run
then stays at zero in TRACK, last good keeps the start codes and the TRACK
tests of section 11.2 are never armed.

11.2 Watchdog
-------------

Only updates are tested. A result that section 4 does not use for an update,
for any reason, changes no field of this section. The watchdog has four
tests. Two compare the element's error with a reference, once on one
window's metric and once on the filtered error, the third watches the axes
at a bound, and the fourth limits the time in ADAPT. With
g = cfg.wd_gain_log2, the threshold of a reference ref over a floor fl is

::

    thr(ref, fl) = max(fl, min(2^32 - 1, ref * 2^g))

Each update is above the one-window threshold or not, by the mode it was
taken in (cycle R):

- ADAPT: the metric exceeds thr(adapt_ref, cfg.wd_floor). An update with
  adapt_ref_valid clear uses its own metric as adapt_ref.
- TRACK with wd_armed set: the metric exceeds thr(good_metric, cfg.wd_floor),
  with good_metric as held before the update.
- TRACK with wd_armed clear: never above.

In the same way each update is above the growth threshold or not
(growth_above), with fmetric and floor_f of section 5.4:

- ADAPT: fmetric exceeds thr(centre_fmetric, floor_a). An update with
  adapt_ref_valid clear uses its own fmetric as centre_fmetric.
  floor_a = floor_f * 2^j with j = max(0, mu_track - mu), where mu is the
  step exponent of the update (mu_log2 before the halving of section 5.3)
  and mu_track the track exponent.
- TRACK with wd_armed set: fmetric exceeds thr(good_fmetric, floor_f), with
  good_fmetric as held before the update.
- TRACK with wd_armed clear: never above.

The one-window test catches a gross jump of r3 at once. The growth test sees
a slow walk that stays below the one-window floor, such as a wrong-sign
column that drives a code 12 codes into a bound, and its floor is in codes,
so it does not depend on N.

The ADAPT floor grows with the step because the adapt step itself moves the
code by noise. A step of 2^-mu driven by e moves the code by about
sigma_e * sqrt(2^-mu / (2 - 2^-mu)) per axis, and f is shifted by every
move, so it reports that distance. At the adapt step of 1 this is one
window's error, 2 codes per axis at -12 dBFS and 5 at -15 dBFS at N = 1,024,
and an element that enters ADAPT at its optimum (after a rollback, where
e_c is near zero) would otherwise exceed floor_f for three updates in a
row and trip. The variance of that move falls about as 2^-mu, so floor_a,
a square, doubles for each step below the track step (16 codes at mu = 0,
8 codes at mu = 2 and floor_f from mu = mu_track at reset values). A walk
under a wrong-sign column still trips the growth test once the step has
halved a few times, or the bound test of section 5.5 where it reaches a
bound. In TRACK the floor is floor_f.

With W = cfg.wd_count, three counters run side by side:

- wd_run counts consecutive updates above the one-window threshold,
- growth_run counts consecutive updates above the growth threshold,
- bound_run_i and bound_run_q count, per axis, consecutive updates at which
  the axis is at its bound, pointing outward and not held (section 5.5).

Each counter increments at an update that meets its condition, saturating at
255, and returns to zero at any other update. Its test fails at an update
that meets the condition and brings the counter to W or more. W = 0 turns
these three tests off and keeps their counters at zero.

Every ADAPT update increments adapt_count, which saturates at 1,023. With
A = cfg.adapt_limit and the filter exponent keff of the update (section 5.4),
the limit test fails at an ADAPT update that brings adapt_count to
A * 2^s or more, where s = max(0, keff - 5), unless that update meets the
TRACK entry condition of section 5.5. A = 0 turns the limit test off.

TRACK entry waits for f to settle within good_thresh and for every axis to
rest for 2^keff updates, and both times scale with 2^keff. The limit therefore
scales with 2^keff where an 8-bit A would leave fewer than about four time
constants of f. At N = 1,024 and the reset k = 6 the limit is 510 updates.
An identification at -15 dBFS can measure a column with a gain g of two, and
f, which every move shifts by the moved distance, then stands off the error at
the optimum by (g - 1) times the distance the code was moved (section 5.4),
12 codes in one such run. Decaying that offset and resting both axes took 250
to 260 updates in such runs
(operating_stable_1k_m15_s3_dpd1 and rollback_optimum_1k_m15_s1_dpd1 of
make test-sim).

The watchdog trips at an update where any test fails, and trip_cause records
the first failing test of the list below, which is the order of
trip_cause_e. A trip takes precedence over TRACK entry and over a save, so a
tripping update pulses no ctrl_seq_converge and does not save.

1. TRIP_METRIC (1), the one-window test
2. TRIP_LIMIT (2), the ADAPT limit
3. TRIP_GROWTH (3), the growth test
4. TRIP_BOUND (4), the bound test of either axis

11.3 Trip
---------

A tripping update is applied as in section 5, except for the fields below.

.. list-table:: Table 9. Fields after a trip
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Value
   * - code_i, code_q
     - good_i and good_q, exactly. The step limit and the bounds are not
       applied, and last good always lies within the bounds.
   * - res_i, res_q
     - 0
   * - filt_i, filt_q
     - 0
   * - good_run, wd_run, growth_run, bound_run_i, bound_run_q, adapt_count
     - 0
   * - settle_i, settle_q, still_i, still_q, last_move_i, last_move_q
     - 0, 0 and NONE
   * - wd_armed
     - 0
   * - trip_cause
     - The first failing test (section 11.2)
   * - trip_count
     - Incremented, saturating at 15
   * - alarm
     - Set
   * - good_i, good_q, good_metric, good_fmetric
     - Unchanged

err_i, err_q, held_i, held_q, mu_log2 and halve_count take their update
values, and centre_err, centre_fmetric and adapt_ref are unchanged. The change is marked as a restoring load, so it is granted
while the engine is frozen or the element is disabled or parked.
ctrl_event.rollback and ctrl_event.alarm pulse.

With P = cfg.trip_limit, the trip parks the element when P is not zero and
the incremented trip_count is P or more. A parking trip pulses
ctrl_seq_park[e], and any other trip pulses ctrl_seq_rollback[e]. The two are
never high together. After a rollback the sequencer returns the element to
IDENTIFY, and its next seq_ctrl_ident_start takes the centre from the
restored codes. A parked element takes no results until it is enabled again.

An update that was in flight when its element was disabled is still applied
(section 8), and it can trip. The sequencer then ignores the pulse, and the
restoring load is still granted.

12. Reset values
================

The reset value of every controller register is the operating
configuration, and the targets are measured with it. Table 10 lists the
values and the reason for each. Noise figures are those of section 5.4 for the
testbench plant (1/512 full-scale a3 per code, so a metric of 1,024 is one
LSB squared).

.. list-table:: Table 10. Controller reset values
   :header-rows: 1
   :widths: 22 12 66

   * - Register
     - Reset
     - Reason
   * - start_i, start_q
     - 128
     - Mid-scale, the start that the convergence target assumes
   * - code_min_i, code_min_q
     - 0
     - Full DAC range, so no optimum is cut off
   * - code_max_i, code_max_q
     - 255
     - Full DAC range
   * - step_max
     - 15
     - The largest value of the field. An optimum 50 codes from the start is
       reached in four updates at the adapt step of 1, leaving room within
       the target of 10 updates for the Jacobian error and the noise. With 8
       the same optimum needs 7 updates before noise and halving are counted.
   * - delta_log2
     - 3
     - delta = 8 codes. A J column is the difference of two means of M
       windows over 2 delta, so its rms error is
       sigma_e * sqrt(2 / M) / (2 delta), sigma_e / 32 codes per code with
       M = 8. At -15 dBFS and N = 1,024 (sigma_e about 5 LSB) that is
       16 percent of the slope, where delta = 4 left 30 percent and now and
       then a column near zero, whose K multiplies the window noise and
       holds the element in ADAPT until the ADAPT limit rolls it back.
       delta = 16 would halve the error again, but a plant step of about
       26 LSB between the plus and minus points of an axis would then no
       longer turn the column's sign, and the ADAPT watchdog would not see
       the fault that it exists for
   * - ident_avg_log2
     - 3
     - M = 8 windows per point keeps identification at 32 windows. The
       centre error e_c averages all 4M windows, so its noise is
       sigma_e / sqrt(4M), and it must stay below delta / 4 so that the held
       test of section 5.5 tells a correct column, which reaches a bound
       with an error at least delta below e_c, from a wrong-sign one. That
       asks for M > 4 sigma_e^2 / delta^2. At N = 1,024 and -15 dBFS, the
       weakest level of the stability target (sigma_e about 5 LSB), the
       minimum M is 2 with delta = 8. M = 8 gives 0.88 LSB there, and meets
       the rule up to sigma_e = 11 LSB, about -18 dBFS at N = 1,024 or
       -24 dBFS at N = 16,384. Below that level the J columns themselves
       carry more than 30 percent of error at N = 1,024, and the window
       must be longer
   * - mu_adapt_log2
     - 0
     - An adapt step of 1 moves the code to the estimated optimum at once
   * - mu_halve_updates
     - 4
     - The step halves after the four updates that a 50-code move takes,
       so the noise of later updates is averaged
   * - mu_track_log2
     - 6
     - The smallest step. In TRACK the accumulator follows fm, whose noise
       is near 0.2 LSB at the default level at every N (Table 4), and a
       step of 2^-6 leaves about 0.09 of that, 0.02 LSB
   * - track_hyst
     - 0x400
     - 0.25 code. An optimum at a half code then has 0.25 code of margin
       before the code moves, about six times the accumulator noise at
       N = 16,384, where the stability target is measured. TRACK holds a
       code up to (0.5 + h) / g codes from the optimum plus twice the
       noise of f (section 5.2). h = 0.25 keeps the hold band
       (0.5 + h) / g within 1 LSB for a loop gain g of 0.75 or more, and
       the noise of f adds up to twice its value in Table 4 (0.36 code at
       N = 1,024). At N = 1,024 the margin is only 1.4 times the
       accumulator noise at the default level, and code changes there can
       come more often than once in 64 windows
   * - good_thresh
     - 0x0900
     - 0.5625 code, just above the half-LSB quantization floor. TRACK
       holds a code that is off by less than 0.5 + h, so a threshold of
       0.75 let elements enter TRACK one code from the optimum (0.57 to
       0.78 code off) before the ADAPT accumulator had moved them, and the
       convergence target was missed. With sigma of f near 0.19 LSB at
       N = 16,384, a code 0.7 code off now passes in about one update in
       four, and a code at the nearest code with the optimum at a half code
       in about two in three
   * - track_count
     - 4
     - Four consecutive good updates on top of the filter
   * - conv_filt_log2
     - 6
     - k = 6 keeps sigma of f near 0.18 LSB at every N from 1,024 to 16,384
       at the default level (Table 4) and needs 64 updates before TRACK at
       N = 1,024 and 4 at N = 16,384
   * - save_count
     - 8
     - A save needs eight consecutive good TRACK updates
   * - ident_holdoff
     - 16
     - Sixteen windows before a new identification after a rejected
       Jacobian
   * - wd_gain_log2
     - 2
     - A fourfold growth of the metric or of fmetric over its reference,
       twice the error, counts as growth
   * - wd_floor
     - 0x4_0000
     - 256 LSB squared, an r3 magnitude of 16 LSB. A clean window at
       -15 dBFS and N = 1,024 (about 5 LSB of r3 noise per axis) has a
       mean metric near 50 LSB squared, so it exceeds the floor with a
       probability of about e^-5 per window
   * - wd_floor_f
     - 0x2000
     - 2 codes. TRACK holds f within 0.5 + h = 0.75 code on each axis
       (1.06 codes for the element), and a code up to (0.5 + h) / g from
       the optimum plus twice the noise of f (section 5.2). It follows a
       drift with a lag of 2^keff windows, and at -15 dBFS and N = 1,024
       the noise of f is near 0.45 LSB per axis. 2 codes keeps a clean
       element more than two sigma above its largest offset, and the walk
       of a wrong-sign column to a bound (8 codes or more from a centre
       delta inside it) still crosses the floor within about 20 updates at
       N = 1,024. 1.5 codes would leave about one sigma at the largest
       offset at -15 dBFS
   * - wd_count
     - 3
     - Three consecutive windows above the threshold. With the floor above,
       a clean run at -15 dBFS and N = 1,024 trips with a probability near
       10^-3 in 2,000 windows, and far less at higher levels or longer
       windows. In ADAPT the adapt step of 1 and a step limit of 15 follow
       a plant step, so the metric stays above the floor for only about
       (D - 16) / 15 + 1 updates after a step of D LSB. Three updates
       catch a step of about 46 LSB or more in ADAPT, such as a step of 0.1
       in a3 (about 51 LSB). In TRACK the step of 2^-6 follows slowly, and
       any step that lifts r3 past 16 LSB trips once the watchdog is armed
   * - adapt_limit
     - 255
     - The largest value of the field. TRACK entry needs 2^keff updates
       after the last walking move of each axis (section 5.6), and at
       -15 dBFS and N = 1,024 the filter's noise can hold fm above
       good_thresh for a while after that, so TRACK entry can come well
       after the 64 updates that the minimum asks for. Above keff = 5 the
       limit counts in units of 2^(keff - 5) updates (section 11.2), 510
       updates at N = 1,024
   * - trip_limit
     - 3
     - Three trips without a save park the element

13. Verification
================

The bound checker nsd_coef_ctrl_sva asserts the residual bounds of section
5.2, each against the h of the update that wrote the residual, the step limit and bounds of every update that does not trip, the bounds
of the last-good codes, that a result other than RES_OK never reaches an
update or an identification sum, that last good changes only at an enable or
a save, that a trip restores the last-good codes with zero residuals as a
restoring load, the load rules of section 7, that an element in CENTRE
has a load pending, that a seeding result never reaches an update, that
enable, identification start and every trip pulse ctrl_solver_ref_clear, that
no axis counts as good before its settle count reaches 2^keff, and that a
trip records a cause.

Three proofs (make formal) run the controller with the update arithmetic left
free, so the error, the accumulator, the filtered error and both metrics take
any value in every cycle, including those of a centre error computation. The sequencer commands, the grants and the results are free inputs.
The steps and rollback proofs run by k-induction for one and for four
elements, and the bank proof for four. Table 11 lists them.

.. list-table:: Table 11. Controller proofs
   :header-rows: 1
   :widths: 16 64 20

   * - Proof
     - Property
     - Induction depth
   * - steps
     - Committed and last-good codes stay within the bounds, every update
       that does not trip moves a code by at most step_max, and the residuals
       stay within 0.5 + h. Assumes that bounds, step limit, delta, start
       codes and hysteresis change only while no element is enabled, and
       that an enable comes only with the checks of section 8 met.
     - 6
   * - rollback
     - A trip leaves exactly the previous last-good codes committed, with
       zero residuals, the alarm set and the pending load marked restoring,
       and the next load of the element puts exactly those codes on the DAC
       unless another commit came first. No assumptions.
     - 4
   * - bank
     - Every bank write other than an enable or an abandon is made while
       seq_ctrl_obs_settled is high and seq_ctrl_obs_elem names the
       element (section 3). Assumes that the switch moves only after four
       cycles with the controller and the job slot idle and unsettles as
       it moves, that no result arrives while it settles, and that an
       identification starts only on the observed element.
     - 8, and a bounded run to depth 24
