======
Solver
======

1 Design
========

The solver (nsd_solver) turns the nine window sums of an accepted window into
the cubic ratio r3, the coherence rho squared and the residual fraction, and
inverts the 2x2 Jacobian for the coefficient controller. It fits
y = h1*x + h3*phi by least squares over the window, where phi is the
correlation engine's integer cubic term at the window's phi scale, and reports
r3 = g3/g1 for the full-scale model y = g1*x + g3*x*\|x\|^2.

Each element has a poor-fit reference, a filtered residual fraction of its
clean windows. A window is a poor fit when its residual fraction exceeds the
absolute limit or a fixed multiple of its element's reference, whichever is
lower, so that a short disturbance is caught without a host calibration of the
channel's clean residual.

All products run through one pipelined 24x24 multiplier (nsd_mul24) under a
fixed micro-sequence, and all quotients through one radix-4 divider
(nsd_div_radix4). Every intermediate value is a signed integer mantissa with
an exponent held by the control, so the arithmetic below is exact integer
arithmetic that a transaction model reproduces bit for bit. The solver runs
one job at a time, a window solve or a Jacobian job, and never stalls the
sample path.

2 Ports
=======

nsd_solver has one parameter, NUM_ELEMENTS (1 or 4), the number of poor-fit
references. Table 1 lists its ports. E is NUM_ELEMENTS.

.. table:: Table 1. Solver ports

   =====================  =====  ===========  ==================================================
   Port                   Dir    Type         Description
   =====================  =====  ===========  ==================================================
   clk                    in     logic        80 MHz clock
   rst_n                  in     logic        Asynchronous reset, active low
   cfg                    in     cfg_t        Solver fields of table 2
   qual_verdict           in     verdict_t    One verdict pulse per opened window
   corr_snap_valid        in     logic        A window snapshot is held
   corr_snap              in     snapshot_t   Held snapshot with its window tag
   solver_corr_release    out    logic        One-cycle pulse that frees the snapshot
   ctrl_jac_req           in     jac_req_t    Jacobian job request, held until accepted
   solver_jac_ready       out    logic        One-cycle accept of the Jacobian request
   solver_result          out    result_t     One valid pulse per window solve or job
   solver_busy            out    logic        A solve or job runs, or an accept waits
   ctrl_solver_ref_clear  in     E x 1        One-cycle pulse that clears an element's reference
   solver_resid_ref       out    E x 16       Reference of each element, 0 while not valid
   solver_ref_valid       out    E x 1        The element's reference is seeded
   =====================  =====  ===========  ==================================================

The solver reads the configuration fields of table 2. Each is sampled in the
cycle in which a window solve or a job starts and holds for that solve.

.. table:: Table 2. Configuration fields

   ===================  =====  ===================================================
   Field                Width  Use
   ===================  =====  ===================================================
   det_tau              16     Determinant-ratio threshold, tau = det_tau * 2^-16
   resid_max            16     Absolute poor-fit limit, lambda = resid_max * 2^-16
   jac_tau              16     Jacobian conditioning threshold, jac_tau * 2^-16
   resid_ref_log2       3      r, reference filter weight 2^-r and seed count 2^r
   resid_ref_gain_log2  3      lambda_r, reference limit factor 2^lambda_r
   poor_fit_reseed      8      Consecutive poor fits that reseed, 0 never reseeds
   ===================  =====  ===================================================

3 Window join
=============

A window solve starts when the qualifier's accept and the snapshot with the
same sequence number are both present and the solver is idle. The solver
keeps the last verdict (its sequence number, accept and block_step) in a
one-entry register and compares its sequence number with the tag of the held
snapshot (corr_snap.tag.seq). The snapshot
counts as present while corr_snap_valid is high, except in the cycle in which
solver_corr_release is asserted and while the solver is reading it.

The verdict and the snapshot may arrive in either order. The snapshot of a
closed window must be presented before the verdict of the next closed
window. The qualifier's verdict of a closed window waits for the correlation
engine's close report, which comes in the cycle the snapshot is captured
(Qualifier Specification, verdict timing), so the snapshot is present before
that verdict and before the verdict of every later closed window. The
verdict of an aborted window that ends while the closed window before it
waits for its close report can arrive before that snapshot. It is then the
pending verdict when the snapshot arrives, its sequence number differs, and
it is discarded as below. The join then acts as follows.

- A matching accept starts the window solve as soon as the solver is idle. The
  snapshot is read in the three cycles after the start cycle, and
  solver_corr_release pulses for one cycle in the fourth cycle after the
  start.
- A matching reject releases the snapshot in the next cycle, whether or not the
  solver is busy, and produces no result.
- A pending verdict whose sequence number differs from that of a present
  snapshot belongs to an aborted or overrun window, which has no snapshot. It
  is discarded without a result. Such a verdict is also overwritten by the next
  verdict.
- A verdict that arrives while a matching accept waits for the solver is
  discarded. It cannot own a snapshot, because the snapshot register is still
  held, so it is always an overrun or abort reject.

An accept that finds the solver busy waits with its snapshot held. With
L >= 10 this never happens, because a window lasts at least 1,024 cycles and a
window solve plus a Jacobian job take far less (section 10). In a reduced build
the held snapshot makes the next closes overruns, which the qualifier rejects.

The qualifier's verdict is the outcome of every rejected window. For an
accepted window the solver's status is the outcome, and exactly one result
pulse is produced.

4 Number formats
================

Table 3 gives the formats of the solver's inputs and outputs. Full scale is
512 counts.

.. table:: Table 3. Formats

   ==================  =============  ==========================================
   Value               Width          Meaning
   ==================  =============  ==========================================
   r3_re, r3_im        signed 24      r3 = r3_int * 2^-20, full-scale units
   rho2                unsigned 16    rho squared = rho2 * 2^-16, saturated
   resid               unsigned 16    residual fraction = resid * 2^-16
   solver_resid_ref    unsigned 16    same format as resid
   tag.phi_shift       unsigned 4     p, phi scale of the window, 0 to 15
   det_tau             unsigned 16    tau = det_tau * 2^-16
   resid_max           unsigned 16    lambda = resid_max * 2^-16
   jac_tau             unsigned 16    jac_tau * 2^-16
   jac j00 to j11      signed 24      d r3 / d code in 2^-24 r3 per code
   kinv k00 to k11     signed 18      K = k * 2^(k_exp - 17) codes per r3 LSB
   kinv k_exp          signed 6       -32 to 31
   ==================  =============  ==========================================

The correlation engine forms phi = round(x*\|x\|^2 * 2^-(13-p)) in counts,
with p = tag.phi_shift chosen by the front end for each window. With x and y
in counts, the full-scale model reads y = g1*x + g3*2^-(5+p)*phi, so the
integer fit gives h3 = g3 * 2^-(5+p) and r3 = 2^(5+p) * h3/h1. p only moves
the exponent of the phi column (section 6.1). The r3 format and every other
result are the same at every p.

The supported range of a3 is 2^-11 to 2^-7 full-scale r3 units per DAC code,
at every p from 0 to 15. The smallest LSB-equivalent is therefore 2^-11, and
1/64 of it is 2^-17. The r3 LSB of 2^-20 is 1/512 of the smallest
LSB-equivalent, and the r3 range of +-8 covers the full DAC span at the
largest a3 (2^-7 * 256 = 2). A Jacobian entry at that a3 range is 2^13 to
2^17, well inside its 24-bit format.

p does not change the precision of the solve. The normalization takes s from
the lengths of A and C, and C grows by about 2^(2p), so s + p, the final shift
of r3, stays where it is at p = 0 for the same x. What p changes is the
rounding of phi in the correlation engine, whose error relative to phi falls by
2^p.

The final shift grows as x weakens, about as 1/E\|x\|^2, and num = A*c2 -
conj(B)*c1 is a small difference of two large terms. With plain 24-bit
products, as in the first build, the solve alone missed 1/8 LSB-equivalent of
the double-precision solve of the same sums at weak input. The solver
therefore forms num from 47-bit operands with three products per term
(section 6.2) and normalizes num apart from den before the quotient
(section 6.3). Its distance from the double-precision solve of the same sums
is then at most 0.024 LSB-equivalent at the smallest a3 from 0.03 to 0.40 of
full scale rms, at every p from 0 to 15 (make test, unit test
solver_phi_scale).

5 Arithmetic primitives
=======================

The following operations define every value in sections 6 and 7.

- Signed length. L(v) is the bit length of v for v >= 0 and of -v-1 for
  v < 0, so a value fits a signed field of L(v)+1 bits. L(0) = 0. The length
  of a group is the largest L over its members.
- Normalization. norm(v, k) = floor(v * 2^-k). A right shift (k > 0) is an
  arithmetic shift that truncates toward minus infinity. A left shift is exact.
- Product. prod(a, b) = min(floor(a*b * 2^-23), 2^23 - 1), with
  \|a*b\| <= 2^46. Every product is truncated this way, none is rounded, and the
  upper limit only acts on the square of -2^23.
- Extended mantissa. For a sum v normalized by k, vx = norm(v, k - 23),
  vm = floor(vx * 2^-23) = norm(v, k) and vl = vx - vm * 2^23, so vl lies in
  [0, 2^23) and enters the multiplier as a positive 24-bit operand.
- Wide product. wprod(a, b) = am*bm + floor(am*bl * 2^-23) +
  floor(al*bm * 2^-23), three multiplier products added without truncation of
  the first. It is a*b * 2^-23 in units of 2^-23 of a prod() result, and the
  term al*bl is dropped.

Mantissas lie in [-2^23, 2^23), so they use the full signed 24-bit operand
range.

The multiplier (nsd_mul24) takes two signed 24-bit operands and returns the
exact 48-bit product after three cycles. One product is issued each cycle.
The solver keeps bits 47 to 23 of each product and adds it into one of its
27-bit accumulators, except that the terms of a wide product go to one of two
50-bit accumulators, am*bm whole and the two others as bits 47 to 23.

The divider (nsd_div_radix4) computes floor(Y/D) for a 48-bit dividend Y and a
24-bit divisor D with Y < D * 2^24, producing two quotient bits a cycle in 12
steps. Every quotient below is either produced by the divider or decided by a
comparison, and the solver has no divide operator.

6 Window solve
==============

6.1 Normalization
-----------------

The phi column is rescaled by 2^s so that C*2^(2s) is close to A, and the
Gram group (A, B*2^s, C*2^(2s)) and the cross group (c1, c2*2^s) are each
brought to 24-bit mantissas by one shift. Py gets its own exponent.

.. code-block:: text

   LA = L(A)        LC = L(C)
   s  = floor((LA - LC) / 2)
   eg = LA - 23
   ec = max(L(c1_re, c1_im), L(c2_re, c2_im) + s) - 23
   ep = L(Py) - 23

   Am  = norm(A, eg)          Bm = norm(B, eg - s)      Cm = norm(C, eg - 2s)
   c1m = norm(c1, ec)         c2m = norm(c2, ec - s)    Pm = norm(Py, ep)

B, c1 and c2 are normalized per component. A, B, c1 and c2 also get their
extended mantissas with the same k (Al, Bl, c1l, c2l). Because LC + 2s is LA
or LA - 1,
Am and Cm lie below 2^23, and the Cauchy-Schwarz bound \|B\|^2 <= A*C keeps
\|Bm\| at or below 2^23. A window with A = 0 or C = 0 is rejected as
RES_SINGULAR at once.

The phi column then carries the exponent t = s + p, with p = tag.phi_shift of
the snapshot. s and the mantissas do not depend on p except through the sums
themselves, and t replaces s only in the r3 exponent u (section 6.3). s lies
in -24 to 23, so t lies in -24 to 38. The exponents are held in 10-bit
signed registers, which cover this range and every exponent derived from it.

6.2 First product pass
----------------------

Table 4 lists the products of the first pass. A term in column Sign is added
to or subtracted from its accumulator, and the last row uses the result of
the first.

.. table:: Table 4. First pass, in issue order

   ========  ========================  ==========  =====
   Issue     Product                   Into        Sign
   ========  ========================  ==========  =====
   0         prod(Am, Cm)              ac, det     \+
   1         prod(Bm_re, Bm_re)        det         \-
   2         prod(Bm_im, Bm_im)        det         \-
   3 to 5    wprod(A, c2_re)           num_re      \+
   6 to 8    wprod(B_re, c1_re)        num_re      \-
   9 to 11   wprod(B_im, c1_im)        num_re      \-
   12 to 14  wprod(A, c2_im)           num_im      \+
   15 to 17  wprod(B_re, c1_im)        num_im      \-
   18 to 20  wprod(B_im, c1_re)        num_im      \+
   21        prod(Cm, c1m_re)          den_re      \+
   22        prod(Bm_re, c2m_re)       den_re      \-
   23        prod(Bm_im, c2m_im)       den_re      \+
   24        prod(Cm, c1m_im)          den_im      \+
   25        prod(Bm_re, c2m_im)       den_im      \-
   26        prod(Bm_im, c2m_re)       den_im      \-
   27        prod(c1m_re, c1m_re)      n1          \+
   28        prod(c1m_im, c1m_im)      n1          \+
   29        prod(Am, Pm)              apy         \+
   30        prod(128*det_tau, ac)     tac         \+
   ========  ========================  ==========  =====

Product 0 is stored both in ac and as the first term of det. A wide product
takes three issues in the order am*bm, am*bl, al*bm, and its sign applies to
each. The pass gives det = det(G), num = A*c2 - conj(B)*c1 and
den = C*c1 - B*c2 in mantissa scale, num in units 2^23 times finer than den,
so that r3 = 2^(5+t) * 2^-23 * num/den, with the group exponents cancelled.

6.3 Determinant test
--------------------

The window is rejected as RES_SINGULAR when det <= 0 or det < tac, which is
det(G) < tau*A*C with tau = det_tau * 2^-16. The solve never reaches a
division in that case. Constant-envelope input makes phi proportional to x
and is rejected here.

Then det, the group (num, den * 2^23) and num alone are renormalized, in
that order:

.. code-block:: text

   ed = L(det) - 23                     Dn = norm(det, ed)
   en = L(num_re, num_im, den_re * 2^23, den_im * 2^23) - 23
   Nm = norm(num, en)                   Em = norm(den, en - 23)
   ea = L(num_re, num_im) - 23          Na = norm(num, ea)
   u  = t + ea - en

Nm shares the exponent of Em and serves the poor-fit value q. Na keeps 24
bits of num however small it is against den, and serves the quotient, whose
exponent is u.

6.4 Second product pass
-----------------------

Table 5 lists the products of the second pass.

.. table:: Table 5. Second pass, in issue order

   =====  =====================================  ==========  =====
   Issue  Product                                Into        Sign
   =====  =====================================  ==========  =====
   0      prod(Dn, Pm)                           dp, lm      \+
   1      prod(Na_re, Em_re)                     p_re        \+
   2      prod(Na_im, Em_im)                     p_re        \+
   3      prod(Na_im, Em_re)                     p_im        \+
   4      prod(Na_re, Em_im)                     p_im        \-
   5      prod(Em_re, Em_re)                     dd          \+
   6      prod(Em_im, Em_im)                     dd          \+
   7      prod(c1m_re, Em_re)                    q           \+
   8      prod(c1m_im, Em_im)                    q           \+
   9      prod(c2m_re, Nm_re)                    q           \+
   10     prod(c2m_im, Nm_im)                    q           \+
   11     prod(128*resid_max, dp)                lm          \-
   =====  =====================================  ==========  =====

Product 0 is stored in dp and as the first term of lm, so
lm = dp - prod(128*resid_max, dp), which is (1 - lambda)*dp.
p = num*conj(den) and dd = \|den\|^2 at the exponents of Na and Em, so
r3 = 2^(5+u) * p/dd. The value q is
Q = C*\|c1\|^2 + A*\|c2\|^2 - 2*Re(conj(c1)*B*c2), written as
Re(conj(c1)*den) + Re(conj(c2)*num) so that no triple product is needed. The
explained fraction Q/(det(G)*Py) equals (q/dp) * 2^-d with

.. code-block:: text

   d = eg + ed + ep - 2*ec - en + 23

6.5 Window status
-----------------

The status of a window is the first of the following that holds:

1. RES_SINGULAR, the determinant test of section 6.3 fails (or A or C is 0).
2. RES_RANGE, the range test fails.
3. RES_BLOCK_STEP, the verdict has block_step set.
4. RES_RESIDUAL, the absolute poor-fit test fails, or the element's reference
   is valid and resid > ref * 2^lambda_r (section 7).
5. RES_OK.

The absolute poor-fit test rejects the window when the residual power exceeds
lambda*Py, that is det(G)*Py - Q > lambda*det(G)*Py with
lambda = resid_max * 2^-16. It compares q with lm without division:

.. code-block:: text

   poor = (q <= 0) or (q * 2^max(-d, 0) < lm * 2^max(d, 0))

The comparison is exact. The hardware limits the shift to 31, which does not
change the outcome because q < 2^25 and 32 <= lm <= 2^23 whenever Py > 0.

The range test rejects the window when either component of r3 has a magnitude
of 8 or more:

.. code-block:: text

   range = (|p_re| * 2^(2+u) >= dd) or (|p_im| * 2^(2+u) >= dd)

Negative exponents shift the other side, so the comparison is exact, and
dd = 0 always fails. The hardware limits that shift to 31, which does not
change the outcome because \|p\| < 2^26.

The reference test uses the 16-bit resid of section 6.6, so together the two
poor-fit tests reject a window whose residual fraction exceeds
min(lambda, ref * 2^(lambda_r - 16)), each side at its own resolution. The
reference and the limit are those of the element at the start of the solve
(section 7.3).

6.6 Quotients
-------------

Four quotients follow, in the order rho2, resid, r3_re, r3_im. The two
fractions are always computed once the determinant test has passed, so
RES_RANGE, RES_BLOCK_STEP and RES_RESIDUAL windows still report them. The
reference test is decided with resid, and r3 is computed only for a window
whose status is then RES_OK.

A fraction F(n, v, D) with n >= 0 is

.. code-block:: text

   Y = floor(n * 2^v)
   F = 0                       if n = 0
   F = 2^17                    if Y >= 2^48, D = 0 or Y >= D * 2^17
   F = floor(Y / D)            otherwise (divider)

.. code-block:: text

   rho2  = min(F(n1, 16 + 2*ec - eg - ep, apy), 65535)
   e     = F(max(q, 0), 16 - d, dp)
   resid = min(max(65536 - e, 0), 65535)

For each component of r3 the divider forms the doubled quotient and rounds
half away from zero:

.. code-block:: text

   Y  = floor(|p| * 2^(26 + u))          (Y < dd * 2^24 after the range test)
   m  = min(floor((floor(Y / dd) + 1) / 2), 2^23 - 1)
   r3 = -m if p < 0, else m

This is round(2^(25+u) * p/dd) = round(r3 * 2^20) when 26 + u >= 0. A
negative 26 + u only occurs when r3 is below 2^-20 in magnitude, and Y is then
truncated as written.

6.7 Result
----------

Table 6 gives the result fields for each window status.

.. table:: Table 6. Window result fields

   ==============  ==========  ===============  ===================
   Status          r3          rho2, resid      tag
   ==============  ==========  ===============  ===================
   RES_OK          computed    computed         snapshot tag
   RES_BLOCK_STEP  0           computed         snapshot tag
   RES_RESIDUAL    0           computed         snapshot tag
   RES_RANGE       0           computed         snapshot tag
   RES_SINGULAR    0           0                snapshot tag
   ==============  ==========  ===============  ===================

jacobian is 0 and kinv is 0 in a window result. seeding is 1 when the
element's reference was not valid at the start of the solve, whatever the
status, and reseed is set as section 7.2 describes.

A RES_BLOCK_STEP window is one that the qualifier accepted but whose
short-block gain test failed. It is solved like any other window. The
controller never uses it, and the skew search takes its rho2 as it does for
RES_RESIDUAL. It neither feeds nor counts against the reference.

7 Poor-fit reference
====================

7.1 State
---------

The reference of each element lives in the solver. Table 7 lists its state,
one set per element, all cleared by reset and by a ctrl_solver_ref_clear pulse
of that element. A window result belongs to element tag.elem mod NUM_ELEMENTS.

.. table:: Table 7. Reference state per element

   =========  =====  =========================================================
   Name       Width  Meaning
   =========  =====  =========================================================
   valid      1      The reference is seeded
   count      8      RES_OK results collected while not valid
   sum        23     Seed sum, then the filter state, in resid units
   ref        16     Reference, resid format, reported as solver_resid_ref
   poor_run   8      Consecutive RES_RESIDUAL results while valid
   =========  =====  =========================================================

7.2 Update
----------

In the cycle of a window result the element's state is updated from the
result's status and resid with the r, lambda_r and poor_fit_reseed sampled at
the start of its solve. Table 8 gives the update. Values not named keep their
value.

.. table:: Table 8. Reference update at a window result

   ============  =======  ================================================================
   Status        valid    Update
   ============  =======  ================================================================
   RES_OK        0        sum += resid, count += 1. When count reaches 2^r,
                          ref = min(floor(sum * 2^-r), 65535) and valid = 1.
   RES_OK        1        sum = sum - floor(sum * 2^-r) + resid,
                          ref = min(floor(sum * 2^-r), 65535) with the new sum,
                          poor_run = 0
   RES_RESIDUAL  1        poor_run += 1 (saturating at 255). When poor_fit_reseed is not 0
                          and poor_run reaches it, the result carries reseed = 1 and the
                          state is cleared.
   other         either   none
   ============  =======  ================================================================

The seed is therefore the mean of the first 2^r RES_OK results after a clear
or a reseed, rounded down, and the filter is ref <- ref + (resid - ref) * 2^-r
kept with r fraction bits in sum. While r is constant, sum stays below
2^(16+r) and the limit of 65535 never acts. It can only act after r is
lowered. A RES_RESIDUAL result while the reference is collecting is judged by
the absolute limit alone and leaves the state as it is. A reseed
result has seeding = 0, and the results after it have seeding = 1 until 2^r
RES_OK results have been collected again. If r changes while the reference
collects, the seed ends at the first result whose count reaches 2^r of the
new value.

7.3 Timing of reads, writes and clears
--------------------------------------

The element's valid and its limit ref * 2^lambda_r (23 bits, no saturation)
are read in the cycle in which the window solve starts, and the state is
written in the result cycle. A clear pulse of an element takes effect at the
next clock edge. A clear of the result's element in any cycle from the start
of its solve up to and including its result cycle cancels that result's
update, and the result keeps the seeding, reseed and status that the state
at its start gave it. reseed is therefore 1 when the status is RES_RESIDUAL,
the reference was valid at the start, poor_fit_reseed is not 0 and
min(poor_run + 1, 255) reaches it.

Nothing else touches the references. A Jacobian job reads and writes none of
them. The state of an element persists while other elements are observed, so
an element switch needs no action, and a rollback clears the element only
through the controller's pulse.

7.4 Operating values
--------------------

Table 9 gives the reset values of the solver's fields with the reason for
each. A clean window at 35 dB SNR has a residual fraction of about -35 dB
(resid about 21), and a 6 dB receiver step 20 pairs before the close of a
1,024-pair window about -23 dB (resid about 330).

.. table:: Table 9. Reset values

   ===================  =========  =============================================================
   Field                Value      Reason
   ===================  =========  =============================================================
   det_tau              0x0400     tau = 1/64. Gaussian-like input gives det(G)/(A*C) near 1/3
                                   and constant envelope near 0.
   resid_max            0x0080     lambda = 2^-9, about -27 dB. It alone judges the seeding
                                   windows, so it must keep a -23 dB step out of the seed while
                                   it passes a clean -35 dB channel with 8 dB to spare.
   jac_tau              0x1000     1/16. A rotation gives 1/2 and two equal columns 0.
   resid_ref_log2       3          Seed of 8 RES_OK windows, half of the 16 identification
                                   windows at reset, so the seed ends within identification
                                   with 8 windows to spare for rejects.
   resid_ref_gain_log2  2          Limit 4 times (6 dB above) the reference, about -29 dB on a
                                   clean -35 dB channel. It leaves room for power and noise
                                   changes between windows and rejects the -23 dB step.
   poor_fit_reseed      16         At 25% faulty windows a run of 16 happens about once in
                                   4 * 10^9 windows, while a plant change that raises the clean
                                   residual stops updates for only 16 windows plus the seed.
   ===================  =========  =============================================================

8 Jacobian job
==============

The controller requests a job with ctrl_jac_req.valid, the element and J. The
solver takes the request with a one-cycle solver_jac_ready pulse when it is
idle. A job waits for a window solve in progress and is never dropped. It
runs in RUN and HOLD alike, because the solver does not see the run state.
The solver has no cancel input. When the element is frozen or disabled while
its job runs, the controller discards the returned K.

.. code-block:: text

   ej   = L(j00, j01, j10, j11) - 22          jm = norm(j, ej)
   detj = prod(j00m, j11m) - prod(j01m, j10m)
   fro  = prod(j00m, j00m) + prod(j01m, j01m) + prod(j10m, j10m) + prod(j11m, j11m)
   jt   = prod(128*jac_tau, fro)

The job is rejected as RES_JAC_ILL when J is all zero, detj = 0 or
\|detj\| < jt, which is \|det J\| < jac_tau * 2^-16 * \|\|J\|\|_F^2. Otherwise:

.. code-block:: text

   edj = L(|detj|) - 23                  dn = norm(|detj|, edj)
   rd  = floor(2^44 / dn)                (divider, 2^21 < rd <= 2^22)
   k00' = prod(j11m,  sd*rd)             k01' = prod(j01m, -sd*rd)
   k10' = prod(j10m, -sd*rd)             k11' = prod(j00m,  sd*rd)
   sk  = L(k00', k01', k10', k11') - 17  k = norm(k', sk)
   k_exp = sk - 23 - edj - ej

sd is the sign of detj (+1 or -1). The largest \|k\| lies in [2^16, 2^17] and
K = adj(J)/det(J) in codes per r3 LSB (2^-20) equals k * 2^(k_exp - 17). A
k_exp outside -32 to 31 rejects the job as RES_JAC_ILL.

The job result has jacobian = 1, status RES_JAC_OK or RES_JAC_ILL, tag.elem
set to the requested element, tag.seq and tag.log2n zero, kinv valid for
RES_JAC_OK and zero otherwise, and r3, rho2 and resid zero.

9 Assertions
============

The checker nsd_solver_sva is bound to nsd_solver and asserts the following:

- solver_result.valid and solver_corr_release are one-cycle pulses.
- A window result carries the tag of the snapshot that started it, and
  exactly one result follows each start.
- A window solve and a job never run together, and each ends within its
  latency in section 10.
- solver_jac_ready is asserted only with ctrl_jac_req.valid, and the request
  stays valid and stable until it is accepted.
- A verdict discarded by the join is a reject.
- A present snapshot is never older than the pending verdict, unless that
  verdict is the ABORT or HALT reject of a later window.
- A window result has seeding equal to the inverse of its element's valid at
  the start of its solve, and reseed only with RES_RESIDUAL.
- solver_resid_ref is 0 while its element's reference is not valid.

10 Timing
=========

Table 10 gives the latencies in clk cycles, counted from the start cycle to the
cycle of the result pulse. A window solve starts in the cycle in which the join
finds a matching accept with the solver idle. A job starts in the cycle of
solver_jac_ready. The divider runs its 12 steps for every quotient, including
those decided by a comparison, so the latency of a case does not depend on the
data. The checker asserts these values.

.. table:: Table 10. Latencies

   ========================================================  ======  =====
   Case                                                      Cycles  Limit
   ========================================================  ======  =====
   Window solve, RES_OK                                      126     400
   Window solve, RES_RANGE, RES_BLOCK_STEP or RES_RESIDUAL   94      400
   Window solve, RES_SINGULAR by det test                    39      400
   Window solve, RES_SINGULAR with A or C zero               4       400
   Jacobian job, RES_JAC_OK or exponent reject               43      200
   Jacobian job, RES_JAC_ILL by det test                     15      200
   ========================================================  ======  =====

solver_busy is asserted from the cycle after a start up to and including the
result pulse, and from the cycle after an accept verdict until its solve
starts. When a matching accept and a job request meet at an idle solver, the
window solve goes first, unless the job was already requested when the
previous window solve started. A job therefore waits for at most one window solve, and an accept for at most one
job.
