.. =============================================================================
.. qualifier.rst
.. Window qualifier specification
.. =============================================================================

############################
Qualifier Specification
############################

1. Description
==============

The window qualifier (nsd_qualifier) decides whether a window of N = 2^L
pairs is fit to be solved. It takes one pair every cycle from the front-end
bus, alongside the correlation engine, and never stalls. For every window it
accumulates power, peak and clip statistics, a 64-bin histogram of \|x\|^2 and
the x and y power of eight equal segments. At the close it applies the power,
crest-factor, clip and occupancy limits, checks the segments for a gain step
or a data gap, and joins the result with the front end's tail event and the
correlation engine's close report. Every window that the front end opens
produces exactly one verdict, whether it closed or aborted. Verdicts are
in sequence order, except that an aborted window's verdict can precede that
of a closed window still waiting for its close report (section 10.3).

Beside the segments, a short-block gain test compares the power ratio of
every block of up to 64 pairs, and of overlapping 16-pair spans, with the
block before it. After each close a
look-ahead block is formed from the service pairs that follow, and is
compared with the last block of the closed window, so that a receiver step
in the last pairs of a window is seen. The closed window's verdict waits for
the look-ahead, which ends within one block. A block-test failure does not
reject the window. It marks an accepted window with block_step, and the
solver then solves the window without letting it update a code.

Four short-fault tests look for faults that cover only part of a window: a
run of pairs without signal, a DC offset on any rail, a segment without the
peaks of a modulated signal, and a block of raised or lowered x power. They
are running sums and comparisons, and they reject the window with a cause of
their own.

The verdict carries accept, block_step, one primary cause, the mask of every
failed test and the window tag. The solver starts only on an accept, and the
registers count each verdict under its primary cause.

2. Ports
========

Table 1 lists the ports of nsd_qualifier.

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
   * - cfg
     - in
     - cfg_t
     - Configuration from the register file
   * - fe_bus
     - in
     - sample_bus_t
     - Pairs, window flags and aborts from the front end
   * - fe_tail
     - in
     - tail_event_t
     - End of the tail guard of a closed window
   * - corr_close
     - in
     - corr_close_t
     - Close report of the correlation engine, with the overrun flag
   * - regs_qual_hist_addr
     - in
     - 6
     - Histogram bin to read
   * - qual_regs_hist_data
     - out
     - 17
     - Count of that bin in the readable copy, same cycle
   * - qual_verdict
     - out
     - verdict_t
     - One-cycle verdict per window
   * - qual_stats
     - out
     - qual_stats_t
     - Statistics of the last closed window
   * - qual_seq_busy
     - out
     - 1
     - A window end is waiting for its verdict

3. Configuration
================

The limit fields of Table 2 are sampled in the cycle in which the first pair
of a window is on fe_bus, and hold for the whole window, so a register write
during a window affects the next one. L is taken from the window tag
(fe_bus.tag.log2n), which the front end has already raised to the build's
minimum.

.. list-table:: Table 2. Configuration fields
   :header-rows: 1
   :widths: 16 10 74

   * - Field
     - Width
     - Use
   * - hist_shift
     - 5
     - Histogram bin scale
   * - occ_bin
     - 6
     - Lowest bin counted as occupied
   * - occ_min
     - 17
     - Minimum occupied count
   * - pwr_min
     - 20
     - Minimum mean \|x\|^2, in counts squared
   * - pwr_max
     - 20
     - Maximum mean \|x\|^2, in counts squared
   * - papr_min
     - 8
     - Minimum peak-to-average ratio, unsigned with 3 fraction bits
   * - papr_max
     - 8
     - Maximum peak-to-average ratio, unsigned with 3 fraction bits
   * - clip_frac
     - 16
     - Maximum clipped fraction of N, in units of 2^-16
   * - gain_tol
     - 8
     - Gain-step tolerance, in units of 1/64 octave of power ratio
   * - gap_floor
     - 20
     - Minimum segment and block mean \|x\|^2, in counts squared
   * - block_tol
     - 8
     - Block gain-step tolerance, in units of 1/64 octave of power ratio
   * - gap_run
     - 10
     - Shortest refused run of pairs below the gap floor (section 9.1)
   * - dc_limit
     - 16
     - DC limit of the rail sums, in counts times the square root of the
       pair count (section 9.2)
   * - crest_min
     - 8
     - Minimum segment peak-to-mean ratio, unsigned with 3 fraction bits
       (section 9.3)
   * - level_tol
     - 8
     - Block level tolerance, in units of 1/64 octave of power (section 9.4)

cfg.tlm_hold is not sampled per window. It acts on the histogram copy in the
cycle described in section 5.

4. Window statistics
====================

The qualifier counts every pair of the window toward N, and excludes a pair
flagged as clipped (fe_bus.clip) from every statistic except the clip counts.
The first pair of a window loads each statistic instead of adding to it.
Table 3 defines the statistics. x_pow and y_pow are the 20-bit \|x\|^2 and
\|y\|^2 words of fe_bus, and the sums run over the unclipped pairs of the window
unless stated otherwise.

.. list-table:: Table 3. Statistics
   :header-rows: 1
   :widths: 18 10 72

   * - Name
     - Width
     - Definition
   * - sum_x
     - 36
     - Sum of x_pow
   * - sum_y
     - 36
     - Sum of y_pow
   * - pwr_x
     - 20
     - floor(sum_x / 2^L), the mean \|x\|^2 over N
   * - pwr_y
     - 20
     - floor(sum_y / 2^L)
   * - peak_x
     - 20
     - Largest x_pow, zero if every pair is clipped
   * - clip_rail[r]
     - 17
     - Pairs of the window, clipped or not, with fe_bus.rail_hit[r] set
   * - clip_pair
     - 17
     - Pairs of the window with fe_bus.clip set
   * - occ_count
     - 17
     - Pairs whose histogram bin is occ_bin or above
   * - seg_x[s]
     - 33
     - Sum of x_pow over segment s
   * - seg_y[s]
     - 33
     - Sum of y_pow over segment s

Note that the means divide by N and not by the number of unclipped pairs, so
clipped pairs lower pwr_x. The rail index r follows the rail order of
nsd_pkg (reference I, reference Q, observation I, observation Q).

The eight segments split the window by pair position, with clipped pairs
counted. Segment s (0 to 7) holds the pairs with index i (0 to N - 1 from the
first pair) for which floor(i / 2^(L-3)) = s, so every segment holds 2^(L-3)
pairs. Table 4 gives the segment length for some window lengths.

.. list-table:: Table 4. Segment length
   :header-rows: 1
   :widths: 30 30 40

   * - L
     - N
     - Pairs per segment
   * - 4 (reduced build)
     - 16
     - 2
   * - 10
     - 1,024
     - 128
   * - 14
     - 16,384
     - 2,048
   * - 16
     - 65,536
     - 8,192

5. Histogram
============

Each unclipped pair adds one to bin min(63, floor(x_pow / 2^hist_shift)) of
the active histogram, which holds 64 counts of 17 bits. The occupancy count
occ_count counts the same pairs whose bin is occ_bin or above, as the pairs
arrive, so no test reads the bins.

The histogram is double-buffered in flops. When a window closes, the active
counts including the last pair are copied into the readable copy, and the
next window reuses the active histogram, whose first pair loads every bin.
With the last pair on fe_bus in cycle t, the copy is taken at the end of
cycle t + 1 and can be read from cycle t + 2. The copy is not taken if
cfg.tlm_hold is set in cycle t + 1, so the host sees a stable histogram for
as long as it keeps the hold. An aborted window is never copied. The copy
therefore holds the last closed window before the hold, whether that window
was accepted or not.

qual_regs_hist_data returns the count of bin regs_qual_hist_addr of the
readable copy in the same cycle. Reset clears the readable copy to zero.

6. Limit tests
==============

Every test of Table 5 is evaluated for every closed window, and each failed
test sets its bit in the cause mask. The tests use exact integer arithmetic,
without division.

.. list-table:: Table 5. Limit tests
   :header-rows: 1
   :widths: 22 78

   * - Cause
     - The window fails when
   * - CAUSE_POWER_LOW
     - pwr_x < pwr_min
   * - CAUSE_POWER_HIGH
     - pwr_x > pwr_max
   * - CAUSE_PAPR_LOW
     - peak_x * 2^(L+3) < papr_min * sum_x
   * - CAUSE_PAPR_HIGH
     - peak_x * 2^(L+3) > papr_max * sum_x
   * - CAUSE_CLIP
     - clip_pair * 2^(16-L) > clip_frac
   * - CAUSE_OCCUPANCY
     - occ_count < occ_min, or N - clip_pair - occ_count < occ_min
   * - CAUSE_GAP
     - seg_x[s] < gap_floor * 2^(L-3) for any segment s, or skip[k] = 1 for
       any block k of the window (section 8.1)
   * - CAUSE_GAIN_STEP
     - abs(d[s]) > gain_tol for any segment s from 1 to 7 (section 7)
   * - CAUSE_GAP_RUN
     - A run of pairs below the gap floor reaches its limit (section 9.1)
   * - CAUSE_DC
     - A rail sum of the window or of a segment exceeds its limit
       (section 9.2)
   * - CAUSE_CREST
     - A segment peak lies below crest_min times the segment mean
       (section 9.3)
   * - CAUSE_BLOCK_LEVEL
     - The x power of a block differs from the block before by more than
       the tolerance (section 9.4)
   * - CAUSE_PHI_SCALE
     - p <= 13 and 3 (lg16(pwr_x) + K(L)) + 32 (p + 2) <= 832

The occupancy test needs occ_min unclipped pairs on each side of the edge of
bin occ_bin, so it refuses a window whose envelope stays on one side of the
edge, as a constant envelope does over most of a window, at any level.

At the reset values (Interface Specification) the power and occupancy limits
set the weakest window that is accepted. pwr_min = 256 refuses windows below
0.031 of full scale rms (16 counts). With hist_shift = 11, occ_bin = 1 and
occ_min = 16, the edge lies at \|x\|^2 = 2,048 (\|x\| = 45 counts). For a
Gaussian-like OFDM window of mean power P the count above the edge is about
N exp(-2,048 / P), so the occupancy limit lies near 0.043 of full scale rms at
N = 1,024 and 0.038 at N = 4,096. The count below the edge is about
N (1 - exp(-2,048 / P)), which stays above 16 up to about 0.7 of full scale
rms at N = 1,024. Clean windows from 0.05 of full scale rms (-26 dBFS) up
therefore pass at every N. Idle windows fail the power and occupancy limits,
and constant-envelope windows fail PAPR_LOW and the occupancy limit at every
level.

The phi scale test refuses a window that was solved too coarsely for its
own level. p is the phi scale of the window, taken from the tag of its last
pair (fe_bus.tag.phi_shift), and lg16() and K(L) are those of the front
end's scale (Front End Specification, section 9.2). The test is the same as
q_w >= p + 2, where q_w = floor((832 - 3 z_w) / 32) with
z_w = lg16(pwr_x) + K(L) is the scale that the window's own mean level would
set. A window is therefore accepted at most one step below its own scale.

p is set from the window's first 2^s pairs, its scale block, so the test
acts on a window whose level falls after that block, by about 4 dB or more
in its mean. A window at a steady level is refused only when its scale block
reads the level high by about two steps or more, whatever the level of the
window before it.

For Gaussian-like x at a steady level from 0.03 to 0.35 of full scale rms,
a model of the rule (make phi-rates) refuses no clean window in 100,000 at
L = 10, 25,000 at L = 12 and 1,550 at L = 16, but about one in twelve at
L = 4 to 7 in the reduced build, where p comes from a block of two pairs.

The PAPR tests compare peak_x * N / sum_x with papr / 8, so papr_min and
papr_max are unsigned with 3 fraction bits and range from 0 to 31.875. A
window whose every pair is clipped has peak_x = sum_x = 0 and fails neither
PAPR test. The clip test fails when the clipped fraction clip_pair / N
exceeds clip_frac / 2^16, so clip_frac = 0 rejects any clipped pair. The gap
test is the same as floor(seg_x[s] / 2^(L-3)) < gap_floor, the segment mean
of \|x\|^2 below the floor. The block form applies the same floor to every
block of B pairs, so a gap that covers a whole block fails even when the
rest of its segment keeps the segment mean above the floor. A gap covers a
whole block once it spans 2B - 1 pairs (127 at B = 64), wherever it lies.

7. Gain-step detection
======================

The gain test compares the power ratio y over x of every segment with that
of segment 0, in a base-2 logarithm taken by a leading-one detector and a
constant mantissa table. For an unsigned value v the logarithm lg(v), in
units of 1/64 octave, is

* e = floor(log2(v)) for v >= 1, and e = 0 for v = 0,
* m = floor(v * 2^(6-e)) - 64 for v >= 1, and m = 0 for v = 0, the six bits
  that follow the leading one (v is shifted left where e < 6),
* lg(v) = 64 e + T[m].

T has 64 entries, T[m] = round(64 log2(1 + (2m + 1) / 128)), which is the
logarithm at the midpoint of the mantissa interval. No entry lies within 0.01
of a rounding tie, so a double-precision evaluation gives the table exactly.
T runs from 1 to 64, and lg(v) fits 12 bits. The table is generated into
rtl/nsd_qual_log2_table.sv by scripts/gen_log2_table.py.

For every segment s the qualifier forms

* r[s] = lg(seg_y[s]) - lg(seg_x[s]),
* d[s] = r[s] - r[0],

and the window fails the gain test when abs(d[s]) > gain_tol for any s.
One unit of gain_tol is 3.01/64 dB (about 0.047 dB), so the register spans
0 to 12 dB. The statistic gain_dev_max reports the d[s] of largest magnitude,
taking the lowest s on a tie, saturated to the signed 8-bit range -128 to
127.

8. Short-block gain test
========================

8.1 Blocks
----------

The block test looks for a gain step too short for the eight segments. A
window of N = 2^L pairs is split by pair position into blocks of
B = 2^min(6, L-3) pairs, so B is 64 for L >= 9, equal to the segment length
below that, and 2 in the reduced build at L = 4. Block k holds the pairs with
index i for which floor(i / B) = k, clipped pairs included. For every block
the qualifier forms

* bx[k] and by[k], the sums of x_pow and y_pow over the unclipped pairs of
  the block (26 bits each),
* skip[k] = 1 when bx[k] < gap_floor * B, a block mean below the gap floor,
* r[k] = lg(by[k]) - lg(bx[k]), with lg() of section 7.

Blocks with skip[k] = 1 take no part in the gain comparisons, and they fail
the window with CAUSE_GAP (section 6). Every other block is compared with
the previous block of the same window that was not skipped, when there is
one:

* d = r[k] - r[j], with j the latest unskipped block before k,
* the comparison fails when abs(d) > block_tol.

The first unskipped block of a window is compared with nothing. gap_floor
and block_tol are the window's own, sampled with its first pair (section 3).
A window below the gap floor throughout fails CAUSE_GAP, and its block test
makes no comparison. The look-ahead block never sets CAUSE_GAP.

8.2 Look-ahead block
--------------------

Every closed window n, whatever its other results, gets one look-ahead block.
It is formed from the fe_bus entries that follow the close, whether or not
another window opens, and uses B, gap_floor and block_tol of window n. Let t
be the cycle in which the last pair of window n is on fe_bus. The look-ahead
is active from the entry of cycle t + 1 on and treats each entry in turn:

1. An entry with service = 0 ends the look-ahead and is not taken.
2. Otherwise the entry is taken. The count m rises by one, and its x_pow and
   y_pow are added to bx_a and by_a unless clip is set.
3. The look-ahead then ends if m = B, or if the entry ends a window
   (fe_bus.last, or fe_bus.abort of a halt in a switch drain).

Let a be the cycle of the entry that ended the look-ahead, so t + 1 <= a <= t
+ B. The look-ahead block is compared with window n's last unskipped block j
when all of the following hold, and is skipped otherwise:

* m >= M, with M = max(2, B / 4), which is 16 at B = 64,
* bx_a >= gap_floor * m,
* window n has an unskipped block.

The comparison is d_a = lg(by_a) - lg(bx_a) - r[j], and it fails when
abs(d_a) > block_tol. The ratio of the two sums needs no scaling for m < B.

The look-ahead ends at the first entry without service, so a burst end, a
settle blank, a freeze or a hold entry after a close ends it at once, and its
length never depends on a new window. It also ends with the entry that ends
the next window. This matters only in the reduced build, where a window can
be shorter than the block of the window before, and it keeps one look-ahead
running at a time.

8.3 Shared logarithm
--------------------

The block test has one logarithm pair (x and y, the circuit of section 7),
which takes one pair of sums a clock and serves every block and every
look-ahead block in time. A block's sums are ready two cycles after its last
pair is on fe_bus, and so are a look-ahead's sums after its entry a. The
look-ahead has priority, and a block that meets it waits one cycle. The
logarithm takes three cycles and the comparison one more. A look-ahead that
collected fewer than M pairs does not use the logarithm, and its result is
delayed to the same cycle. The look-ahead result of window n is therefore
ready in cycle a + 6, and the result of its last block no later than t + 7.
The segment test and the spans of section 8.5 keep logarithm pairs of their
own, so their timing is unchanged.

8.4 Window result
-----------------

The block test of window n fails when any of its comparisons fails,
including the look-ahead comparison and the span comparisons of section 8.5.
Its deviation block_dev is the d of largest magnitude over the block
comparisons in order of the blocks, with d_a last, taking the first on a
tie, and 0 when no comparison was made. The span deviations do not enter
block_dev.
qual_stats.block_dev_max reports block_dev saturated to -128 to 127.

The test is not a cause of rejection. verdict.block_step is set when the
window is accepted and its block test failed, and is 0 in every other
verdict. The solver solves such a window and reports it with its own status,
which the controller never uses.

One unit of block_tol is 3.01/64 dB. A step in the observation gain by a
factor g that covers a whole block changes its r[k] by 64 log2(g), 64 units
for 3 dB. A step of duration D pairs that straddles two blocks evenly gives
each of them the ratio change 64 log2(1 + (g - 1) D / (2B)). A step that
begins inside the last block of a window and persists raises the look-ahead
against that block by the rest of 64 log2(g). Table 6 gives the smallest
steps that are caught anywhere in a window for four tolerances, assuming a
clean block spread far below the tolerance.

.. list-table:: Table 6. Smallest steps caught at B = 64
   :header-rows: 1
   :widths: 16 28 28 28

   * - block_tol
     - 64-pair step, gain up
     - 64-pair step, gain down
     - 3 dB step, shortest duration (up, down)
   * - 8
     - 0.72 dB
     - 0.79 dB
     - 12 pairs, 22 pairs
   * - 16
     - 1.39 dB
     - 1.66 dB
     - 25 pairs, 41 pairs
   * - 20
     - 1.71 dB
     - 2.14 dB
     - 31 pairs, 50 pairs
   * - 24
     - 2.02 dB
     - 2.66 dB
     - 38 pairs, 59 pairs

A 3 dB step that lasts 64 pairs or more gives some comparison at least
26.6 units in the worst placement (gain down, straddling two blocks evenly),
and a 3 dB step that begins in the last block and persists gives the last
block or the look-ahead at least 32 units when 16 or more service pairs
follow. A step that starts
and ends inside the last block of a window and stays below the tolerance
there is not caught, and neither is a step followed by fewer than M service
pairs.

The reset value of block_tol is 8 (0.38 dB). The clean spread of d at
-12 dBFS rms and 35 dB SNR is set mostly by the quantization of lg(), whose
four terms in d add about 0.8 units rms, while noise adds about 0.4 units
rms over 64 pairs, so a clean comparison beyond 8 units needs an error of
about nine times its rms value. A persistent step of 0.4 dB already moves r3
by more than the noise of one 1,024-pair window, and the tolerance is set as
low as the clean spread allows so that steps near that size are caught. It
lies 18 units below the 26.6 units of the worst-placed 64-pair 3 dB step,
which covers a step that falls on the weaker samples of the two blocks it
straddles and changes their power ratios by less than its share of the
pairs.

8.5 Spans
---------

A short receiver dip changes the power ratio of its 64-pair block too little
to pass block_tol when it falls on weak pairs or straddles two blocks. The
block test therefore also compares spans of 16 pairs, one ending every 8
pairs, with the blocks. Spans exist only when B = 64 (L >= 9).

Span m (m >= 1) holds the pairs with index i from 8 (m - 1) to 8 m + 7, so
it ends at pair e = 8 m + 7 and two consecutive spans share 8 pairs. For
every span the qualifier forms sx[m] and sy[m], the sums of x_pow and y_pow
over its unclipped pairs. Span m is compared when all of the following
hold:

* its last pair e lies outside the first block of the window (e >= 64),
* sx[m] >= gap_floor * 16,
* the window has an unskipped block whose last pair comes before e, and j is
  the latest such block.

The comparison is ds = lg(sy[m]) - lg(sx[m]) - r[j], and it fails when
abs(ds) > S, with

    S = T + floor(T * max(0, L - 10) / 16), T = block_tol + floor(block_tol / 4),

so S is 10 at the reset block_tol of 8 for L up to 11, 12 at L = 14 and 13
at L = 16. The block j is the one before the block that holds
e, or an earlier one when that block is skipped, so a span that ends with a
block is compared with the block before it and not with its own. A failed
span comparison fails the window's block test like any other comparison
(section 8.4). Spans take no part in the look-ahead, the level test of
section 9.4 or CAUSE_GAP.

At least 9 pairs of any run of 10 pairs lie in one span, so a 10-pair dip of
6 dB lowers the ratio of that span by about 64 log2(1 - 0.75 * 9 / 16) = 51
units for pairs of average power, wherever the dip falls after the first
block. A dip inside the first block of a window is judged by the block
comparisons alone, because no earlier block exists to compare a span with.

The clean spread of ds at 35 dB SNR is about 1.2 units rms, from the four
table roundings and the noise over 16 pairs, so S lies about eight times
that spread above zero at L = 10. A span inside a receiver step of 0.5 dB
gives 10.6 units and one inside a step of 0.6 dB gives 12.8, so a step of
0.6 dB over the last 20 pairs of a window, which changes the ratio of the
last block by only 4 units, is marked. S widens with L as V of section 9.4
does, because a window makes 2^(L-3) span comparisons and a fault of fixed
size moves r3 as 1 / sqrt(N).

The spans have a logarithm pair of their own. The result of a span that
ends with the last pair of a window, in cycle t, is ready in cycle t + 5,
no later than the block result of section 8.3, so the verdict timing is
unchanged.

9. Short-fault tests
====================

The four tests of this section are made on every closed window. Each has its
own limit field, sampled with the first pair of the window (section 3), and a
limit of 0 turns the test off. A failed test sets its own bit in the cause
mask, so it rejects the window. An aborted window carries its abort cause
alone (section 10.1), and none of the four tests applies to it. The tests
are running sums and comparisons that finish within the existing verdict
path, so the verdict timing of section 10.3 holds with every limit set.

9.1 Gap run
-----------

A pair of the window is low when it is not clipped and x_pow < gap_floor.
The run length is counted over the pairs of the window in order. It is 0
before the first pair, rises by one at every low pair and returns to 0 at
every other pair, clipped pairs included. The run limit is

    R = gap_run * 2^w, with w = floor(max(0, L - 10) / 2),

so R is gap_run for L up to 11 and 8 gap_run at L = 16. The window fails
with CAUSE_GAP_RUN when gap_run is not 0 and the run length reaches R at any
pair. A run does not carry over from one window to the next, and a run that
ends with the window counts.

The limit widens with L because a fault of a fixed number of pairs moves r3
as 1 / sqrt(N), and R doubles for every factor of four in N. Unlike the
segment and block forms of CAUSE_GAP (section 6), the run finds a gap
wherever it lies.

9.2 DC
------

For each rail (x.re, x.im, y.re and y.im of fe_bus, the DC-corrected words
of the front end) the qualifier forms the sum of the word over the unclipped
pairs of the window, S[r], and over the unclipped pairs of each segment s,
S[r][s]. The sums are signed and exact, 26 bits for the window and 23 bits
for a segment. A sum over 2^l pairs, with l = L for the window and l = L - 3
for a segment, has the limit

    D(l) = floor(dc_limit * K * 2^floor(l / 2) / 128),

with K = 128 for even l and K = 181 for odd l, so D(l) equals
dc_limit * sqrt(2^l) within 0.01 %. The window fails with CAUSE_DC when
dc_limit is not 0 and abs(S[r]) > D(L) for any rail, or abs(S[r][s]) >
D(L - 3) for any rail and segment.

dc_limit bounds a rail mean over n pairs by dc_limit / sqrt(n) counts. An
offset of a counts over the last m pairs of a window adds a * m to the
window sums and up to a * 2^(L-3) to a segment sum. The window sum is the
more sensitive form for an offset that covers more than about a third of the
window, and the segment sums for a shorter one. The reference stimulus
carries no energy at DC, so the clean sums grow more slowly than sqrt(n),
and the limit is set by the shortest window.

9.3 Segment crest
-----------------

For each segment s the qualifier keeps peak_seg[s], the largest x_pow over
the unclipped pairs of the segment, and 0 if every pair is clipped. The
window fails with CAUSE_CREST when crest_min is not 0, L >= 10, and

    peak_seg[s] * 2^L < crest_min * seg_x[s]

for any segment s. This is the peak-to-mean ratio of the segment,
peak_seg[s] * 2^(L-3) / seg_x[s], below crest_min / 8. A segment whose every
pair is clipped has peak_seg[s] = seg_x[s] = 0 and does not fail. A tone or
a constant envelope has a peak-to-mean ratio near 1, while a modulated
signal has a segment peak several times its mean, so a segment covered by a
tone fails. A tone that covers 2^(L-2) pairs or more covers a whole segment
wherever it lies.

The test is not made for L below 10, because the segments of the reduced
build hold too few pairs for a peak-to-mean ratio.

9.4 Block level
---------------

The block level test uses the blocks of section 8.1 and the logarithms
lg(bx[k]) that the shared logarithm of section 8.3 already forms for the
block gain test, so it needs no logarithm of its own and adds none to the
logarithm's load. Every unskipped block k is compared with the latest
unskipped block j before it in the same window, when there is one:

* e = lg(bx[k]) - lg(bx[j]),
* the comparison fails when abs(e) > V, with
  V = level_tol + floor(level_tol * max(0, L - 10) / 16).

The window fails with CAUSE_BLOCK_LEVEL when level_tol is not 0 and any
comparison fails. Skipped blocks take no part, as in the block gain test,
and the first unskipped block of a window is compared with nothing. The
look-ahead block of section 8.2 takes no part either, so the level test
judges only the pairs of the window and never waits for the look-ahead.

One unit of e is 3.01/64 dB of x power. V widens by one sixteenth of
level_tol for every step of L above 10 (37.5 % at L = 16), because a window
makes 2^(L-6) - 1 comparisons and a fault of fixed size moves r3 as
1 / sqrt(N). A burst that triples the amplitude of D pairs inside one block
raises the block's power by the factor 1 + D / 8 for pairs of average
power, which is 64 log2(1 + D / 8) units.

9.5 Reset values and fault sizes
--------------------------------

Each fault kind has a smallest size that must be refused. It is the size at
which the fault moves one window's r3 by half of one window's r3 noise at
N = 1,024 and -12 dBFS, against the same window without the fault. The
sizes and the clean statistics of the four tests were measured from the
models as described in the Verification Plan, section 19, and the reset
values of Table 7 follow from them. Every limit was chosen so that no clean
window at -15, -12 or -9 dBFS was refused, in 2,000 windows per level at
N = 1,024 and 400 at N = 16,384 and 65,536.

.. list-table:: Table 7. Reset values of the short-fault limits
   :header-rows: 1
   :widths: 16 10 74

   * - Field
     - Reset
     - Reason
   * - gap_run
     - 16
     - Clean runs below the gap floor last at most 2 pairs at every level
       and N. A 16-pair gap moves r3 by 0.19 of the noise on average and
       by up to 0.7, so the limit lies well below the rule's 128 pairs.
   * - dc_limit
     - 512
     - The largest clean value needed is 475, at -9 dBFS and N = 1,024,
       because the lowest subcarriers of the reference make the segment
       sums large. The need grows in proportion to the level, so a clean
       window above -9 dBFS can fail DC, up to the level at which the clip
       limit refuses most windows. D(10) is 16 counts per pair at
       N = 1,024 and D(7) is 45 counts per pair over a segment.
   * - crest_min
     - 16
     - A peak-to-mean ratio of 2. Clean segments reach 22.2/8 at the lowest
       at N = 1,024 and 44.8/8 from N = 16,384 up, while a tone gives
       about 8/8.
   * - level_tol
     - 80
     - The largest clean abs(e) is 77 at N = 1,024, 85 at 16,384 and 97
       at 65,536, against V = 80, 100 and 110.

Table 8 gives, for the fault kinds that these tests address, the size by
the rule with its mean effect and the smallest size that is refused at the
reset values at N = 1,024 in nearly every window. The clean variation of
the test statistic and, for an offset, the front end's DC filter are taken
into account. A raised block, for example, is compared with the blocks on
both sides, whose clean differences reach 77 units, so a rise of 80 units
(3.8 dB) is refused in about three windows of four and a rise of 6 dB in
nearly all.

.. list-table:: Table 8. Fault sizes at N = 1,024
   :header-rows: 1
   :widths: 24 24 30 22

   * - Fault
     - Size by the rule (mean effect)
     - Refused at reset from
     - Test
   * - x = 0 with tx_en high
     - 128 pairs (0.53)
     - 16 pairs anywhere
     - Gap run
   * - x at 0.1 of its level
     - 128 pairs (0.50)
     - 127 pairs anywhere, 64 over a whole block
     - Block level
   * - Tone of 0.25 or 0.088 of full scale replacing x
     - 256 pairs (0.76, 0.84)
     - 255 pairs anywhere, 128 over a whole segment
     - Segment crest
   * - x raised over 64 pairs
     - 2 dB (0.54)
     - About 6 dB over a whole block
     - Block level
   * - x raised over 16 pairs
     - 4 dB (0.92)
     - About 11 dB inside one block
     - Block level
   * - Offset step on one rail for 64 or 256 pairs
     - 4 to 8 counts (0.56 to 0.98)
     - About 50 counts over a whole segment
     - DC
   * - Lasting offset on one rail
     - 1 count (0.50 to 0.59)
     - About 18 counts from the window's first pair
     - DC
   * - Receiver dip of 10 pairs
     - 1 dB (1.16)
     - About 2 dB after the first block, 0.9 dB for pairs of average
       power
     - Spans (block step)

The gap-run and crest limits meet the rule. The spans mark a 10-pair dip
of average pairs from below the rule's size, but a dip on weak pairs needs
about 2 dB. The block level and DC tests do not meet the
rule, because a clean window of this stimulus already varies by
more than the rule's sizes. A block's x power moves by up to 3.6 dB between
neighbouring blocks, and the segment sums carry the lowest subcarriers of
the reference, so these two tests refuse only the coarse faults of their
kinds. The smaller raised-x faults and offsets are left to the solver's
poor-fit test.

At the sizes of the third column every faulty window of the directed tests
is refused, but not always by the test that Table 8 names. In four windows
per build, x raised 11 dB over 16 pairs is marked by the block-level test in
three and two of them and refused by the clip or peak limits alone in the
others. A 50-count offset over a segment is refused by the DC test in two
and three of them, and an 18-count lasting offset in one, the others being
solved as block steps. Table 8's sizes for these two tests are therefore
the sizes from which a window is refused, not the sizes from which the DC
and block-level causes are certain.

10. Verdict
===========

10.1 Inputs of the verdict
--------------------------

A window ends either with its last pair (fe_bus.pair and fe_bus.last) or with
an abort (fe_bus.abort, in a cycle without a pair). The verdict of an aborted
window carries the abort cause from fe_bus.abort_cause (CAUSE_ABORT or
CAUSE_HALT) and nothing else.

A closed window needs four inputs: the statistics above, the tail event
(fe_tail), the close report (corr_close) and the result of its look-ahead
block (section 8). The tail event fails the window with CAUSE_HALT if
fe_tail.halt is set and with CAUSE_TAIL if fe_tail.ok is clear and halt is not
set. The close report fails it with CAUSE_OVERRUN if corr_close.overrun is set,
with CAUSE_PHI_SAT if corr_close.phi_sat is set, and with CAUSE_PHI_SCALE if
corr_close.phi_low is set. CAUSE_PHI_SCALE is also set by the phi scale test
of section 6. These bits join the limit tests of section 6 and
the short-fault tests of section 9 in the mask. The block gain test adds
nothing to the mask.

The inputs are matched to windows by order, because the front end and the
correlation engine report windows in sequence order. The tags of fe_tail and
corr_close are checked against the window by the qualifier's assertions, not
used by the logic.

10.2 Mask, cause and accept
---------------------------

cause_mask bit k is set when the test of cause value k failed, so bit 0
(CAUSE_NONE) is never set. The primary cause is the failed cause with the
lowest value, which is the order of cause_e in nsd_pkg:

ABORT, HALT, TAIL, OVERRUN, GAP, GAIN_STEP, CLIP, POWER_LOW, POWER_HIGH,
PAPR_LOW, PAPR_HIGH, OCCUPANCY, PHI_SAT, PHI_SCALE, GAP_RUN, DC, CREST,
BLOCK_LEVEL.

accept is set when the mask is zero, and the cause is then CAUSE_NONE.
block_step is set when accept is set and the window's block test failed
(section 8.4). An aborted window has block_step = 0.

10.3 Timing
-----------

Let t be the cycle in which a window's last pair or its abort is on fe_bus.
The verdict of an aborted window is output in cycle t + 8. The verdict of a
closed window is output in cycle

    max(t + D + 7, u + 1, a + 7),

where D = 2^s is the delay line of the correlation engine (Correlation Engine
Specification, section 5), u is the cycle of the window's fe_tail event and
a the cycle of the entry that ended its look-ahead (section 8.2). The close
report arrives in cycle t + D + 6, and the verdict takes it in that cycle.
Because a <= t + B, the look-ahead delays a verdict by at most B pairs plus
the 6 cycles of its logarithm and comparison, to t + 71 at B = 64. In the
product builds D = B = 64, so the close report and the longest look-ahead
both give t + 71, and only a tail event can delay the verdict further. The
verdict is one cycle later when an aborted window's verdict takes that cycle
(see below). qual_verdict.valid is asserted for one cycle per window, and the
other verdict fields are valid in that cycle only. Two verdicts can fall in
consecutive cycles.

Closed windows receive their verdicts in sequence order. The look-ahead of
window n ends no later than the end of window n + 1 and its tail event comes
no later than that, and the close report of window n comes D + 6 cycles
after its last pair, so the verdict of window n is ready before that of a
closed window n + 1.

An aborted window does not wait. Window n + 1 can open on the slot after the
close of window n and abort while window n still waits for its close report,
and windows can open and abort every second slot. The verdict of an aborted
window is therefore output in cycle t + 8 also while an earlier closed window
waits, and it then precedes that window's verdict. A closed window whose
verdict is ready in the cycle of an aborted window's verdict is output one
cycle later. Verdicts of aborted windows come at most every second cycle, so
this delays a closed window by one cycle at a time. Only the one closed
window that waits can be overtaken, every window still receives exactly one
verdict, and the verdicts of closed windows keep their order. The solver
discards an aborted window's verdict, because it owns no snapshot (Solver
Specification, section 3).

The last verdict of a drain is not delayed past its previous limit. When the
look-ahead or window enable falls, or service ends, the look-ahead ends in
the same fe_bus entry as the abort, halt or tail event that the front end
issues there, so the last verdict still comes no later than 8 cycles after
that entry, or D + 8 cycles after the last pair of the last closed window
when that is later (D + 7, and one more when the verdict of an abort in that
entry takes the same cycle). The look-ahead adds at most 6 cycles to a window whose
tail guard ends in that entry, which stays within the same 8 cycles. In a
switch drain the look-ahead enable stays high, so the switch waits for up to
B service pairs and 7 cycles after the last close, and never less than the
D + 7 cycles of the close report.

qual_stats takes the statistics of a closed window in cycle t + 8, which is
never later than the window's verdict, and holds them until the next closed
window's cycle t + 8. The field block_dev_max is the exception. It is loaded
in the cycle of the window's verdict, because it waits for the look-ahead,
and holds until the next closed window's verdict. In the cycle of a closed
window's verdict, qual_stats therefore holds that window's statistics, and its
tag identifies the window. An aborted window leaves qual_stats unchanged.

The qualifier keeps at most one closed window waiting for its tail event or
its look-ahead, and holds at most two tail events, in order.
This relies on the front end ending a window's tail guard no later than the
end of the next window, and on its delivering fe_tail no more than 6 cycles
after that next window's end is on fe_bus. Both hold for the front end of
this block, and an assertion checks the second.

A second tail event is held only in the reduced build, where window n + 1
can be shorter than B + 6 pairs of window n. The look-ahead of window n then
ends at most 5 entries before the end of window n + 1, and the verdict of
window n comes up to 7 cycles after that end. With a tail guard shorter than
6 pairs, the tail event of window n + 1 can arrive before that verdict, and
it waits behind the tail event of window n. The tail event of window n + 2
comes no earlier than the end of window n + 2, which is after that verdict.
In the product builds a window holds at least 1,024 pairs and the verdict
comes within 256 cycles of the close (Table 9), so one tail event at most is
held.

qual_seq_busy is asserted from cycle t + 1 up to the cycle before the
window's verdict, while any window end is waiting for its verdict.

With the short-fault tests the budgets of the verdict path are those of the
block gain test. Table 9 restates them in cycles at B = 64. The solve, update
and job latencies are those of the Solver Specification and the Controller
Specification (section 10 of each). The turnaround lies below the 1,024
cycles of the shortest legal window, so the verdict and result of a window
are complete before the next window closes. The qualifier's share of the
hold bound lies within the front-end term of the Sequencer Specification
(section 3.3).

.. list-table:: Table 9. Verdict path budgets
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Cycles
   * - Verdict after the last pair, earliest
     - D + 7: 71 in the product builds, 9 in the reduced build
   * - Verdict after the last pair, longest look-ahead
     - 71 (64 pairs and 7 cycles), 72 when an aborted window's verdict
       takes that cycle
   * - Verdict after an abort
     - 8
   * - Verdict after the last pair, longest tail guard
     - 256 (tail event in slot t + 255 at guard_off = 255)
   * - Window turnaround
     - 469 at most: the verdict after 256, a solve of 126, a controller
       update of 22, a Jacobian job of 43 and its centre error write of 22
   * - Added to the hold bound by the qualifier
     - 8 after the entry that ends service, or D + 8 after the last pair
       of the last closed window when that is later

11. Reset
=========

rst_n clears the verdict, qual_stats, qual_seq_busy, the readable histogram
copy, every window end in flight and a running look-ahead. A window end seen before reset gets no
verdict. The front end is in the same reset domain, so the next window opens
after reset with sequence number 0. The accumulators,
the active histogram and the segment pipeline are not reset, because the
first pair of every window loads them before they are read. The same holds
for the block sums, which the first pair of each block loads.
