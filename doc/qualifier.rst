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
produces exactly one verdict, in sequence order, whether it closed or
aborted.

The verdict carries accept, one primary cause, the mask of every failed test
and the window tag. The solver starts only on an accept, and the registers
count each verdict under its primary cause.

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
     - Minimum segment mean \|x\|^2, in counts squared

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
     - occ_count < occ_min
   * - CAUSE_GAP
     - seg_x[s] < gap_floor * 2^(L-3) for any segment s
   * - CAUSE_GAIN_STEP
     - abs(d[s]) > gain_tol for any segment s from 1 to 7 (section 7)

The PAPR tests compare peak_x * N / sum_x with papr / 8, so papr_min and
papr_max are unsigned with 3 fraction bits and range from 0 to 31.875. A
window whose every pair is clipped has peak_x = sum_x = 0 and fails neither
PAPR test. The clip test fails when the clipped fraction clip_pair / N
exceeds clip_frac / 2^16, so clip_frac = 0 rejects any clipped pair. The gap
test is the same as floor(seg_x[s] / 2^(L-3)) < gap_floor, the segment mean
of \|x\|^2 below the floor.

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

8. Verdict
==========

8.1 Inputs of the verdict
-------------------------

A window ends either with its last pair (fe_bus.pair and fe_bus.last) or with
an abort (fe_bus.abort, in a cycle without a pair). The verdict of an aborted
window carries the abort cause from fe_bus.abort_cause (CAUSE_ABORT or
CAUSE_HALT) and nothing else.

A closed window needs three inputs: the statistics above, the tail event
(fe_tail) and the close report (corr_close). The tail event fails the window
with CAUSE_HALT if fe_tail.halt is set and with CAUSE_TAIL if fe_tail.ok is
clear and halt is not set. The close report fails it with CAUSE_OVERRUN if
corr_close.overrun is set. These bits join the limit tests of section 6 in
the mask.

The inputs are matched to windows by order, because the front end and the
correlation engine report windows in sequence order. The tags of fe_tail and
corr_close are checked against the window by the qualifier's assertions, not
used by the logic.

8.2 Mask, cause and accept
--------------------------

cause_mask bit k is set when the test of cause value k failed, so bit 0
(CAUSE_NONE) is never set. The primary cause is the failed cause with the
lowest value, which is the order of cause_e in nsd_pkg:

ABORT, HALT, TAIL, OVERRUN, GAP, GAIN_STEP, CLIP, POWER_LOW, POWER_HIGH,
PAPR_LOW, PAPR_HIGH, OCCUPANCY.

accept is set when the mask is zero, and the cause is then CAUSE_NONE.

8.3 Timing
----------

Let t be the cycle in which a window's last pair or its abort is on fe_bus.
The verdict of an aborted window is output in cycle t + 8. The verdict of a
closed window is output in cycle max(t + 8, u + 1), where u is the cycle of
its fe_tail event. The correlation engine's close report arrives in cycle
t + 6 and never delays the verdict. qual_verdict.valid is asserted for one
cycle per window, and the other verdict fields are valid in that cycle only.
Two verdicts can fall in consecutive cycles.

qual_stats takes the statistics of a closed window in cycle t + 8, which is
never later than the window's verdict, and holds them until the next closed
window's cycle t + 8. In the cycle of a closed window's verdict, qual_stats
therefore holds that window's statistics, and its tag identifies the window.
An aborted window leaves qual_stats unchanged.

The qualifier keeps at most one closed window waiting for its tail event.
This relies on the front end ending a window's tail guard no later than the
end of the next window, and on its delivering fe_tail no more than 6 cycles
after that next window's end is on fe_bus. Both hold for the front end of
this block, and an assertion checks the second.

qual_seq_busy is asserted from cycle t + 1 up to the cycle before the
window's verdict, while any window end is waiting for its verdict.

9. Reset
========

rst_n clears the verdict, qual_stats, qual_seq_busy, the readable histogram
copy and every window end in flight. A window end seen before reset gets no
verdict. The front end is in the same reset domain, so the next window opens
after reset with sequence number 0. The accumulators,
the active histogram and the segment pipeline are not reset, because the
first pair of every window loads them before they are read.
