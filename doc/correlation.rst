.. =============================================================================
.. correlation.rst
.. Correlation engine specification
.. =============================================================================

##################################
Correlation Engine Specification
##################################

1. Description
==============

The correlation engine (nsd_corr) forms the cubic regressor phi = x\|x\|^2 for
every pair of a window and accumulates the Gram terms, the cross terms and the
observation power that the solver needs for the least-squares fit
y = g1 x + g3 phi. It takes one pair every cycle from the front-end bus and
never stalls. The pairs first pass a delay line as long as the front end's
phi scale block, so that every pair of a window, including the pairs of the
block, is multiplied at the window's own scale. At the close of a window the
nine sums are moved into a snapshot register, which is held until the solver
releases it.

Each multiply sits in its own pipeline stage, and the only 48-bit adds are the
accumulator updates in the last stage. The unit has no configuration
registers. The window length, the element and the sequence number travel with
the pairs in the window tag.

2. Ports
========

Table 1 lists the ports of nsd_corr. The build parameter LOG2N_LOW, 10 in the
product builds and 4 in the reduced build, sets the length of the delay line
(section 5).

.. list-table:: Table 1. Ports
   :header-rows: 1
   :widths: 24 8 18 50

   * - Port
     - Dir
     - Type
     - Description
   * - clk
     - in
     - 1
     - Clock, one pair slot per cycle
   * - rst_n
     - in
     - 1
     - Asynchronous reset, active low
   * - fe_bus
     - in
     - sample_bus_t
     - Pairs, window flags and clamp margin from the front end
   * - corr_close
     - out
     - corr_close_t
     - One-cycle close report with the overrun flag and window tag
   * - corr_snap_valid
     - out
     - 1
     - A snapshot is held
   * - corr_snap
     - out
     - snapshot_t
     - Held window sums and tag
   * - solver_corr_release
     - in
     - 1
     - One-cycle pulse that frees the held snapshot
   * - corr_seq_busy
     - out
     - 1
     - A close is in the pipeline or a snapshot is held

3. Regressor
============

The front end delivers x and y as 10-bit two's complement words after DC
removal, \|x\|^2 as a 20-bit unsigned word (fe_bus.x_pow), the phi scale p
of the window in fe_bus.tag.phi_shift (0 to 15) and its clamp margin m in
fe_bus.phi_margin (0 to 2). The engine takes p and m once per window, with
the window tag (section 5). With the product
v = x * \|x\|^2 per component, a 30-bit signed word, the regressor is

    phi_full = floor((v * 2^p + 2^12) / 2^13)

    phi = min(max(phi_full, -32768), 32767)

per component, which is rounding to nearest with ties toward plus infinity,
then saturation to 16 bits. For p of 13 and above the division is exact and
phi_full = v * 2^(p - 13). At
p = 0 every 10-bit x gives phi_full within [-32768, 32641], so phi saturates
only for p >= 1.

A component saturates when phi_full lies outside [-32768, 32767]. A pair
saturates when either component does. The window flag phi_sat is set when any
unclipped pair of the window saturates. Clipped pairs never set it, because
they add nothing to the sums. p scales phi and therefore B, C and c2 by 2^p,
2^2p and 2^p. The solver removes the scale from r3 (Solver Specification).

The peak phi of a window is the largest \|phi\|^2 = phi_r^2 + phi_i^2 over
its unclipped pairs, taken from the saturated phi, which is the per-pair term
of C. The window flag phi_low is set when

    p < 15 and every unclipped pair of the window has phi_r^2 + phi_i^2 < 2^(18 + 2 m)

that is, when the peak \|phi\| lies below 2^(9 + m). A window with no
unclipped pair has phi_low = 1 unless p = 15. The front end predicts a peak
\|phi\| between 2^(12 + m) and 2^(13 + m) from the window's first pairs,
where m > 0 only when the scale of those pairs was clamped at p = 0 (Front
End Specification, section 9), so a window with phi_low set lies below that
prediction by more than the two octaves of headroom plus one step. Its phi
carries more rounding error than its own level needs, at least three bits
more when m = 0, and the qualifier refuses it with CAUSE_PHI_SCALE. A window
at p = 15 cannot be scaled further and never sets phi_low. No window has both
flags, because a saturated pair has a \|phi\| of at least 2^15 - 1, above the
highest threshold of 2^11.

4. Products and accumulators
============================

Per pair, the engine forms the terms of Table 2. conj() is the complex
conjugate, and the subscripts r and i denote the real and imaginary parts.

.. list-table:: Table 2. Per-pair terms
   :header-rows: 1
   :widths: 12 44 16 28

   * - Sum
     - Term per pair
     - Term width
     - Products
   * - A
     - x_pow
     - 20 unsigned
     - from the front end
   * - B
     - conj(x) phi = (x_r phi_r + x_i phi_i) + j (x_r phi_i - x_i phi_r)
     - 27 signed each
     - four 10 x 16
   * - C
     - phi_r^2 + phi_i^2
     - 32 unsigned
     - two 16 x 16
   * - c1
     - conj(x) y = (x_r y_r + x_i y_i) + j (x_r y_i - x_i y_r)
     - 21 signed each
     - four 10 x 10
   * - c2
     - conj(phi) y = (phi_r y_r + phi_i y_i) + j (phi_r y_i - phi_i y_r)
     - 27 signed each
     - four 16 x 10
   * - Py
     - y_pow
     - 20 unsigned
     - from the front end

Every sum is a 48-bit register. A, C and Py are unsigned, and the real and
imaginary parts of B, c1 and c2 are two's complement. The terms are exact, so
the sums are exact. With at most 2^16 pairs per window the magnitudes stay
below the bounds of Table 3, and no sum can overflow.

.. list-table:: Table 3. Accumulator bounds
   :header-rows: 1
   :widths: 30 30 40

   * - Sum
     - Bound
     - Registers
   * - A, Py
     - 2^35
     - a, py
   * - c1
     - 2^35
     - c1_re, c1_im
   * - B, c2
     - 2^41
     - b_re, b_im, c2_re, c2_im
   * - C
     - 2^47
     - c

The bounds hold for every p, because phi stays within 16 bits and Table 2
gives the term widths from that limit. A pair flagged as clipped (fe_bus.clip)
contributes zero to every sum but
still counts toward N. The first pair of a window (fe_bus.first) loads its
term into each accumulator instead of adding it, so back-to-back windows need
no clear cycle. A clipped first pair loads zero. Pairs of a window that aborts
are accumulated and then abandoned, because the next first pair overwrites
the sums.

5. Pipeline
===========

A delay line of D = 2^s entries is placed between fe_bus and the first
stage, with s = min(6, LOG2N_LOW - 3), the length exponent of the front
end's phi scale block (Front End Specification, section 9). D is 64 in the
product builds and 2 in the reduced build. Each entry holds the flags pair,
first, last and clip and the four 10-bit components of x and y, 44 bits in
all, so the line holds 2,816 bits in the product builds. x_pow and y_pow are
not stored. They are formed again from the delayed x and y before the input
register, with the values that fe_bus carried, because four 10-bit squares
cost less than the 40 bits per entry (2,560 bits in the product builds) that
storing them would add. The line loads in
every cycle and never stalls. Its flag bits are reset and its data bits are
not.

A pair on fe_bus in cycle t leaves the line in cycle t + D and then passes
the stages of Table 4. Each stage ends in a register, and the stage is named
after the cycle in which its register output is valid.

.. list-table:: Table 4. Pipeline stages
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Operation
   * - t + D + 1
     - Input register of x, y, x_pow, y_pow, the pair flags and the window
       tag
   * - t + D + 2
     - Multiply x_r x_pow and x_i x_pow, and the four c1 products
   * - t + D + 3
     - Scale by 2^p, round and saturate to phi, and add the c1 products into
       the c1 term
   * - t + D + 4
     - Multiply the four B, two C and four c2 products
   * - t + D + 5
     - Add the products into the B, C and c2 terms, and compare the C term
       with 2^(18 + 2 m)
   * - t + D + 6
     - Accumulate, collect phi_sat and phi_low, capture the snapshot and
       report the close

The window tag (seq, elem, log2n and phi_shift) and phi_margin are taken
from fe_bus in cycle t0 + D, in which the line presents the window's first
pair, with t0 the cycle of that pair on fe_bus. The fe_bus entry of that
cycle is the window's slot f + 2^s, a pair or the abort of the same window,
because the pairs of a window lie in consecutive slots and a window is
longer than its scale block. It is the first entry that carries the window's
p and m (Front End Specification, section 9.3). Every pair of the window is
scaled with that p, phi_low uses that p and m, and corr_close.tag and
corr_snap.tag carry that tag. When a window aborts before slot f + 2^s, the
engine takes whatever fe_bus shows in cycle t0 + D, and the tag is never
used because the window does not close. The tag and phi_margin of the
delayed pairs themselves are not read.

6. Snapshot and close
=====================

The pair with fe_bus.last in cycle t closes the window. In cycle t + D + 6,
corr_close.valid is asserted for one cycle with the tag of that window and
its phi_sat and phi_low flags (section 3), and the sums including the last
pair are captured in corr_snap, unless the close is an overrun. corr_snap.tag
holds the tag of the captured window, including p. corr_close.phi_sat and
corr_close.phi_low are also reported for an overrun close. Table 5 lists the
fields of corr_close, which hold their value between reports.

.. list-table:: Table 5. corr_close fields
   :header-rows: 1
   :widths: 16 12 72

   * - Field
     - Width
     - Meaning
   * - valid
     - 1
     - One close report, for exactly one cycle per closed window
   * - overrun
     - 1
     - The window was dropped because the snapshot was still held
   * - phi_sat
     - 1
     - An unclipped pair of the window had a saturated phi component
   * - phi_low
     - 1
     - The peak phi of the window lies below 2^(9 + m) with p below 15
   * - tag
     - 19
     - Tag of the closed window

The snapshot is held, with corr_snap_valid asserted, until solver_corr_release
is asserted. A release is ignored while no snapshot is held. The solver
releases the snapshot after it has taken the sums for an accepted window, and
also when the window of the held snapshot is rejected. The solver releases
only the snapshot whose sequence number matches the verdict. This matters for
an overrun, because the overrun window's reject verdict has a sequence number
that differs from the held one.

A close is an overrun when corr_snap_valid is asserted and
solver_corr_release is not asserted in cycle t + D + 5. The held snapshot is
then kept unchanged, and corr_close is asserted in cycle t + D + 6 with
overrun set and the tag of the dropped window. The qualifier turns this
report into the overrun reject of that window, so the window still has
exactly one outcome. A release in cycle t + D + 5 frees the old snapshot in
time, and the new one is captured in cycle t + D + 6 with corr_snap_valid
staying asserted.

Windows shorter than the solver latency can only occur in the reduced build
(N = 16). In the product builds the shortest window (1,024 pairs) is longer
than the solver's latency, so an overrun cannot occur there.

7. Busy
=======

corr_seq_busy is asserted while a snapshot is held and while the last pair of
a window is in the delay line or the stages, that is in cycles t + 1 to
t + D + 5 for a last pair on fe_bus in cycle t. The sequencer uses it when it
drains the engine before an element switch or HOLD.

8. Reset
========

rst_n clears corr_snap_valid, corr_close, the flag bits of the delay line
and the pipeline valid flags, and clears corr_snap to zero. An open window is lost, and the front end, which is
in the same reset domain, starts a new one after reset. The accumulators and
the product registers are not reset. They are loaded by the first pair of
every window before they are read.
