======
Solver
======

1 Design
========

The solver (nsd_solver) turns the nine window sums of an accepted window into
the cubic ratio r3, the coherence rho squared and the residual fraction, and
inverts the 2x2 Jacobian for the coefficient controller. It fits
y = h1*x + h3*phi by least squares over the window, where phi is the
correlation engine's integer cubic term, and reports r3 = g3/g1 for the
full-scale model y = g1*x + g3*x*\|x\|^2.

All products run through one pipelined 24x24 multiplier (nsd_mul24) under a
fixed micro-sequence, and all quotients through one radix-4 divider
(nsd_div_radix4). Every intermediate value is a signed integer mantissa with
an exponent held by the control, so the arithmetic below is exact integer
arithmetic that a transaction model reproduces bit for bit. The solver runs
one job at a time, a window solve or a Jacobian job, and never stalls the
sample path.

2 Ports
=======

Table 1 lists the ports of nsd_solver.

.. table:: Table 1. Solver ports

   ===================  =====  ==========  ==================================================
   Port                 Dir    Type        Description
   ===================  =====  ==========  ==================================================
   clk                  in     logic       80 MHz clock
   rst_n                in     logic       Asynchronous reset, active low
   cfg                  in     cfg_t       det_tau, resid_max and jac_tau are used
   qual_verdict         in     verdict_t   One verdict pulse per opened window
   corr_snap_valid      in     logic       A window snapshot is held
   corr_snap            in     snapshot_t  Held snapshot with its window tag
   solver_corr_release  out    logic       One-cycle pulse that frees the snapshot
   ctrl_jac_req         in     jac_req_t   Jacobian job request, held until accepted
   solver_jac_ready     out    logic       One-cycle accept of the Jacobian request
   solver_result        out    result_t    One valid pulse per window solve or job
   solver_busy          out    logic       A solve or job runs, or an accept waits
   ===================  =====  ==========  ==================================================

3 Window join
=============

A window solve starts when the qualifier's accept and the snapshot with the
same sequence number are both present and the solver is idle. The solver
keeps the last verdict in a one-entry register and compares its sequence
number with the tag of the held snapshot (corr_snap.tag.seq). The snapshot
counts as present while corr_snap_valid is high, except in the cycle in which
solver_corr_release is asserted and while the solver is reading it.

The verdict and the snapshot may arrive in either order. The snapshot of a
closed window must be presented before the verdict of the next window, which
the correlation and qualifier pipelines meet with a wide margin. The join then
acts as follows.

- A matching accept starts the window solve as soon as the solver is idle. The
  snapshot is read during the three normalization cycles and released with a
  one-cycle solver_corr_release pulse in the cycle after them.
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
window solve plus a Jacobian job take far less (section 9). In a reduced build
the held snapshot makes the next closes overruns, which the qualifier rejects.

The qualifier's verdict is the outcome of every rejected window. For an
accepted window the solver's status is the outcome, and exactly one result
pulse is produced.

4 Number formats
================

Table 2 gives the formats of the solver's inputs and outputs. Full scale is
512 counts.

.. table:: Table 2. Formats

   ===============  =========================  ========================================
   Value            Width                      Meaning
   ===============  =========================  ========================================
   r3_re, r3_im     signed 24                  r3 = r3_int * 2^-20, full-scale units
   rho2             unsigned 16                rho squared = rho2 * 2^-16, saturated
   resid            unsigned 16                residual fraction = resid * 2^-16
   det_tau          unsigned 16                tau = det_tau * 2^-16
   resid_max        unsigned 16                lambda = resid_max * 2^-16
   jac_tau          unsigned 16                jac_tau * 2^-16
   jac j00 to j11   signed 24                  d r3 / d code in 2^-24 r3 per code
   kinv k00 to k11  signed 18                  K = k * 2^(k_exp - 17) codes per r3 LSB
   kinv k_exp       signed 6                   -32 to 31
   ===============  =========================  ========================================

The correlation engine forms phi = round(x*\|x\|^2 * 2^-13) in counts. With
x and y in counts, the full-scale model reads y = g1*x + g3*2^-5*phi, so the
integer fit gives h3 = g3 * 2^-5 and r3 = 32 * h3/h1.

The supported range of a3 is 2^-11 to 2^-7 full-scale r3 units per DAC code.
The smallest LSB-equivalent is therefore 2^-11, and 1/64 of it is 2^-17. The
r3 LSB of 2^-20 is 1/512 of the smallest LSB-equivalent, and the r3 range of
+-8 covers the full DAC span at the largest a3 (2^-7 * 256 = 2). A Jacobian
entry at that a3 range is 2^13 to 2^17, well inside its 24-bit format.

5 Arithmetic primitives
=======================

Three operations define every value in sections 6 and 7.

- Signed length. L(v) is the bit length of v for v >= 0 and of -v-1 for
  v < 0, so a value fits a signed field of L(v)+1 bits. L(0) = 0. The length
  of a group is the largest L over its members.
- Normalization. norm(v, k) = floor(v * 2^-k). A right shift (k > 0) is an
  arithmetic shift that truncates toward minus infinity. A left shift is exact.
- Product. prod(a, b) = min(floor(a*b * 2^-23), 2^23 - 1), with
  \|a*b\| <= 2^46. Every product is truncated this way, none is rounded, and the
  upper limit only acts on the square of -2^23.

Mantissas lie in [-2^23, 2^23), so they use the full signed 24-bit operand
range.

The multiplier (nsd_mul24) takes two signed 24-bit operands and returns the
exact 48-bit product after three cycles. One product is issued each cycle.
The solver keeps bits 47 to 23 of each product and adds it into one of its
27-bit accumulators.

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

B, c1 and c2 are normalized per component. Because LC + 2s is LA or LA - 1,
Am and Cm lie below 2^23, and the Cauchy-Schwarz bound \|B\|^2 <= A*C keeps
\|Bm\| at or below 2^23. A window with A = 0 or C = 0 is rejected as
RES_SINGULAR at once.

6.2 First product pass
----------------------

Table 3 lists the products of the first pass. A term in column Sign is added
to or subtracted from its accumulator, and the last row uses the result of
the first.

.. table:: Table 3. First pass, in issue order

   =====  ========================  ==========  =====
   Issue  Product                   Into        Sign
   =====  ========================  ==========  =====
   0      prod(Am, Cm)              ac, det     \+
   1      prod(Bm_re, Bm_re)        det         \-
   2      prod(Bm_im, Bm_im)        det         \-
   3      prod(Am, c2m_re)          num_re      \+
   4      prod(Bm_re, c1m_re)       num_re      \-
   5      prod(Bm_im, c1m_im)       num_re      \-
   6      prod(Am, c2m_im)          num_im      \+
   7      prod(Bm_re, c1m_im)       num_im      \-
   8      prod(Bm_im, c1m_re)       num_im      \+
   9      prod(Cm, c1m_re)          den_re      \+
   10     prod(Bm_re, c2m_re)       den_re      \-
   11     prod(Bm_im, c2m_im)       den_re      \+
   12     prod(Cm, c1m_im)          den_im      \+
   13     prod(Bm_re, c2m_im)       den_im      \-
   14     prod(Bm_im, c2m_re)       den_im      \-
   15     prod(c1m_re, c1m_re)      n1          \+
   16     prod(c1m_im, c1m_im)      n1          \+
   17     prod(Am, Pm)              apy         \+
   18     prod(128*det_tau, ac)     tac         \+
   =====  ========================  ==========  =====

Product 0 is stored both in ac and as the first term of det. The pass gives
det = det(G), num = A*c2 - conj(B)*c1 and den = C*c1 - B*c2 in mantissa
scale, so that r3 = 32 * 2^s * num/den, with the group exponents cancelled.

6.3 Determinant test
--------------------

The window is rejected as RES_SINGULAR when det <= 0 or det < tac, which is
det(G) < tau*A*C with tau = det_tau * 2^-16. The solve never reaches a
division in that case. Constant-envelope input makes phi proportional to x
and is rejected here.

Then det and the group (num_re, num_im, den_re, den_im) are renormalized:

.. code-block:: text

   ed = L(det) - 23                     Dn = norm(det, ed)
   en = L(num_re, num_im, den_re, den_im) - 23
   Nm = norm(num, en)                   Em = norm(den, en)

6.4 Second product pass
-----------------------

Table 4 lists the products of the second pass.

.. table:: Table 4. Second pass, in issue order

   =====  =====================================  ==========  =====
   Issue  Product                                Into        Sign
   =====  =====================================  ==========  =====
   0      prod(Dn, Pm)                           dp, lm      \+
   1      prod(Nm_re, Em_re)                     p_re        \+
   2      prod(Nm_im, Em_im)                     p_re        \+
   3      prod(Nm_im, Em_re)                     p_im        \+
   4      prod(Nm_re, Em_im)                     p_im        \-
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
p = num*conj(den) and dd = \|den\|^2, so num/den = p/dd. The value q is
Q = C*\|c1\|^2 + A*\|c2\|^2 - 2*Re(conj(c1)*B*c2), written as
Re(conj(c1)*den) + Re(conj(c2)*num) so that no triple product is needed. The
explained fraction Q/(det(G)*Py) equals (q/dp) * 2^-d with

.. code-block:: text

   d = eg + ed + ep - 2*ec - en

6.5 Poor-fit and range tests
----------------------------

The tests are applied in this order, and the first that fails sets the
status:

1. Determinant test (section 6.3), RES_SINGULAR.
2. Poor-fit test, RES_RESIDUAL.
3. Range test, RES_RANGE.

The poor-fit test rejects the window when the residual power exceeds
lambda*Py, that is det(G)*Py - Q > lambda*det(G)*Py with
lambda = resid_max * 2^-16. It compares q with lm without division:

.. code-block:: text

   poor = (q <= 0) or (q * 2^max(-d, 0) < lm * 2^max(d, 0))

The comparison is exact. The hardware limits the shift to 31, which does not
change the outcome because q < 2^25 and 32 <= lm <= 2^23 whenever Py > 0.

The range test rejects the window when either component of r3 has a magnitude
of 8 or more:

.. code-block:: text

   range = (|p_re| * 2^(2+s) >= dd) or (|p_im| * 2^(2+s) >= dd)

Negative exponents shift the other side, so the comparison is exact, and
dd = 0 always fails.

6.6 Quotients
-------------

Four quotients follow, in the order rho2, resid, r3_re, r3_im. The two
fractions are always computed once the determinant test has passed, so a poor
fit and an out-of-range window still report them. r3 is computed only for a
window that passed all three tests.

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

   Y  = |p| * 2^(26 + s)                 (Y < dd * 2^24 after the range test)
   m  = min(floor((floor(Y / dd) + 1) / 2), 2^23 - 1)
   r3 = -m if p < 0, else m

This is round(2^(25+s) * p/dd) = round(r3 * 2^20). The exponent 26 + s is at
least 2, because s >= -24.

6.7 Result
----------

Table 5 gives the result fields for each window status.

.. table:: Table 5. Window result fields

   ==============  ==========  ===============  ===================
   Status          r3          rho2, resid      tag
   ==============  ==========  ===============  ===================
   RES_OK          computed    computed         snapshot tag
   RES_RESIDUAL    0           computed         snapshot tag
   RES_RANGE       0           computed         snapshot tag
   RES_SINGULAR    0           0                snapshot tag
   ==============  ==========  ===============  ===================

jacobian is 0 and kinv is 0 in a window result.

7 Jacobian job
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

8 Assertions
============

The checker nsd_solver_sva is bound to nsd_solver and asserts the following:

- solver_result.valid and solver_corr_release are one-cycle pulses.
- A window result carries the tag of the snapshot that started it, and
  exactly one result follows each start.
- A window solve and a job never run together, and each ends within its
  latency in section 9.
- solver_jac_ready is asserted only with ctrl_jac_req.valid, and the request
  stays valid and stable until it is accepted.
- A verdict discarded by the join is a reject.
- A present snapshot is never older than the pending verdict.

9 Timing
========

Table 6 gives the latencies in clk cycles, counted from the start cycle to the
cycle of the result pulse. A window solve starts in the cycle in which the join
finds a matching accept with the solver idle. A job starts in the cycle of
solver_jac_ready. The divider runs its 12 steps for every quotient, including
those decided by a comparison, so the latency of a case does not depend on the
data. The checker asserts these values.

.. table:: Table 6. Latencies

   ============================================  ======  =====
   Case                                          Cycles  Limit
   ============================================  ======  =====
   Window solve, RES_OK                          112     400
   Window solve, RES_RESIDUAL or RES_RANGE       80      400
   Window solve, RES_SINGULAR by det test        27      400
   Window solve, RES_SINGULAR with A or C zero   4       400
   Jacobian job, RES_JAC_OK or exponent reject   43      200
   Jacobian job, RES_JAC_ILL by det test         15      200
   ============================================  ======  =====

solver_busy is asserted from the cycle after a start up to and including the
result pulse, and from the cycle after an accept verdict until its solve
starts. When a matching accept and a job request meet at an idle solver, the
window solve goes first, unless the job was already requested when the
previous window solve started. A job
therefore waits for at most one window solve, and an accept for at most one
job.
