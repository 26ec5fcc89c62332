.. =============================================================================
.. frontend.rst
.. Observation front end specification
.. =============================================================================

##########################
Front End Specification
##########################

1. Design
=========

The observation front end turns the reference and observation ADC ports into
one framed sample stream, fe_bus, which the qualifier and the correlation
engine both read. It takes one pair every clock cycle and never stalls. Each
pair is DC corrected, checked against the rails and saturated to 10 bits, and
its powers x_pow and y_pow are formed. The control inputs (tx_en, the window
and look-ahead enables, the element and the settle events) pass through one
programmable delay, so they meet the pairs that were sampled when they
changed. The framer then cuts the in-service pairs into windows of N = 2^L
pairs and guards the end of each window for guard_off slots. Every window
carries a phi scale p in its tag, set from the mean power of its own first
pairs, and every in-service pair is marked on fe_bus whether or not a window
is open, so that the qualifier can form its look-ahead block.

A slot is the position of one cycle in the sample stream. Slot c is the pair
(valid or not) present at the ADC ports in cycle c. The unit is a five-stage
pipeline, and Table 1 gives the cycle in which each stage holds slot c.

.. list-table:: Table 1. Pipeline stages
   :header-rows: 1
   :widths: 10 15 75

   * - Stage
     - Cycle
     - Content
   * - S0
     - c + 1
     - Capture register: ADC words, adc_valid, and the first entry of the
       control delay line
   * - S1
     - c + 2
     - Aligned slot: the pair with its delayed control. DC correction, rail
       detection, guards, blanking and the framer act on the slot in this
       cycle, and their state holds the result from cycle c + 3.
   * - S2
     - c + 3
     - Corrected pair, rail hits, framing flags and tail event
   * - S3
     - c + 4
     - Squares of the four corrected components
   * - S4
     - c + 5
     - Output registers fe_bus and fe_tail

The latency from the ports to fe_bus is therefore 5 cycles. Every output is a
function of registers only, so no input reaches an output in the same cycle.

2. Ports
========

The unit has the ports of Table 2. The build parameter LOG2N_LOW is 10 in the
product builds and 4 in the reduced build.

.. list-table:: Table 2. Ports
   :header-rows: 1
   :widths: 22 8 14 56

   * - Port
     - Dir
     - Type
     - Description
   * - clk
     - in
     - 1
     - Pair clock
   * - rst_n
     - in
     - 1
     - Asynchronous reset, active low (synchronized release)
   * - cfg
     - in
     - cfg_t
     - Register configuration, fields in Table 3
   * - adc_valid
     - in
     - 1
     - Both ADC words are valid in this cycle
   * - ref_i, ref_q
     - in
     - 10 each
     - Reference ADC words (x), two's complement
   * - obs_i, obs_q
     - in
     - 10 each
     - Observation ADC words (y), two's complement
   * - tx_en
     - in
     - 1
     - Transmit enable, not yet aligned with the ADC latency
   * - seq_fe_win_en
     - in
     - 1
     - Window enable from the sequencer
   * - seq_fe_elem
     - in
     - 2
     - Observed element, tagged on each window at its open
   * - seq_fe_look_en
     - in
     - 1
     - Look-ahead enable from the sequencer, high in RUN including a switch
       drain
   * - seq_fe_blank_start
     - in
     - 1
     - Settle event, high in the cycle obs_sel or obs_skew changes
   * - ctrl_fe_load
     - in
     - 1
     - Settle event, high in the cycle any dac_load is high
   * - fe_bus
     - out
     - sample_bus_t
     - Framed sample stream, section 10
   * - fe_tail
     - out
     - tail_event_t
     - End of a tail guard, section 10
   * - fe_status
     - out
     - fe_status_t
     - DC estimates and framer state for the registers, section 10
   * - fe_seq_busy
     - out
     - 1
     - Framer not yet idle, section 10
   * - fe_regs_open
     - out
     - 1
     - One-cycle pulse with the first pair of every window on fe_bus

The configuration fields of Table 3 are read by the unit. Each is read in
the cycle the table gives, so a change affects only later slots.

.. list-table:: Table 3. Configuration fields
   :header-rows: 1
   :widths: 18 8 14 60

   * - Field
     - Width
     - Range
     - Use and the cycle in which it is read
   * - dc_en
     - 1
     -
     - DC estimate update enable, read in S1
   * - dc_shift
     - 5
     - 8 to 16
     - Time constant exponent k, read in S1. Values below 8 act as 8 and
       values above 16 as 16.
   * - rail_margin
     - 6
     - 0 to 63
     - Rail margin m in counts, read in S1
   * - tx_delay
     - 6
     - 0 to 63
     - Control delay d in cycles, read in S0
   * - guard_on
     - 8
     - 0 to 255
     - Slots of delayed tx_en high before service, read in S1
   * - guard_off
     - 8
     - 0 to 255
     - Tail guard length G, read in S1 at the window open
   * - settle_cycles
     - 10
     - 0 to 1023
     - Settle blank length S, read in S1 at the delayed event
   * - win_log2
     - 5
     - LOG2N_LOW to 16
     - Window length exponent, read in S1 at the window open

3. Capture and alignment
========================

The S0 register loads ref_i, ref_q, obs_i and obs_q only in cycles with
adc_valid high, and loads adc_valid every cycle. A slot with adc_valid low
carries no pair, and none of its words is used.

The control inputs tx_en, seq_fe_win_en, seq_fe_look_en, seq_fe_elem and the
settle event (seq_fe_blank_start OR ctrl_fe_load) enter a 64-entry delay line, whose first
entry is part of S0. The entry selected by tx_delay is registered into S1
together with the S0 pair. Slot c is thus processed with the control inputs of
cycle c - d, where d is the delay in use in cycle c + 1. The ADC delivers a
pair d cycles after sampling it, so the delayed control describes the
sampling instant of the pair.

The delay in use in cycle t is tx_delay of cycle t when seq_fe_win_en was low
in all 64 cycles from t - 64 to t - 1, so that no entry of the line holds a
window enable. Otherwise it is the delay in use in cycle t - 1. It is 0 after
reset. A write of tx_delay while windows are enabled therefore takes effect
once the window enable has left the whole line, which keeps a longer delay
from reaching back to a window enable from before HOLD and opening a window
there.

In the equations below, tx_d, win_d, look_d, elem_d and event_d are the
delayed control values of the slot being processed. Only the window enable
decides when a new delay is taken up, as before.

4. DC removal
=============

Each rail r (ref_i, ref_q, obs_i, obs_q) keeps an estimate D_r, a 32-bit signed
register scaled so that D_r * 2^-22 is the offset in counts. The pair of slot c
is corrected with the estimate left by the slots before it. With raw_r the
captured word and k = min(max(dc_shift, 8), 16), one slot computes the values of
Table 4, where floor(v / 2^n) is an arithmetic right shift.

.. list-table:: Table 4. DC correction and update
   :header-rows: 1
   :widths: 20 45 35

   * - Value
     - Definition
     - Width
   * - dc_r
     - floor((D_r + 2^21) / 2^22)
     - 10 bit signed, -512 to 511
   * - corr_r
     - raw_r - dc_r
     - 11 bit signed
   * - step_r
     - floor((raw_r * 2^22 - D_r) / 2^k)
     - 33 bit signed
   * - D_r after the slot
     - D_r + step_r when dc_update is 1, else D_r
     - 32 bit signed

The update condition is common to the four rails:

   dc_update = adc_valid AND dc_en AND NOT blanked AND NOT raw_hit_any

where blanked is defined in section 6 and raw_hit_any is the OR of the four
raw_hit_r of section 5. D_r always lies between -512 * 2^22 and 511 * 2^22,
because one update moves it toward raw_r * 2^22 and never past it. The
estimate is a first-order IIR with a time constant of 2^k pairs, and its
resolution is 2^(k-22) counts.

Reset clears every D_r to 0. The first pair after reset is therefore not
corrected, and its update sets D_r to raw_r * 2^(22-k) exactly. While dc_en is
0 the estimates hold their value and are still subtracted, so a trimmed offset
can be frozen. Only reset returns them to 0. A change of dc_shift applies to
the next update and leaves D_r as it is.

Note that the estimate is frozen by a raw word at the rail but not by a
corrected word that saturates. A stale estimate, for example after a large
offset change, would otherwise push every corrected word past full scale and
freeze itself for good.

5. Rail detection and saturation
================================

With m = rail_margin, each rail is tested as follows:

* raw_hit_r is 1 when raw_r >= 511 - m or raw_r <= -512 + m.
* sat_r is 1 when corr_r > 511 or corr_r < -512, and the corrected word is
  then clamped to 511 or -512.
* rail_hit_r = raw_hit_r OR sat_r, and the pair is clipped when any of the
  four rail_hit_r is 1.

The corrected reference words form x = (x.re, x.im) from ref_i and ref_q, and
the corrected observation words form y from obs_i and obs_q. Clipped pairs
keep their saturated values on fe_bus. The qualifier and the correlation
engine exclude them from every sum.

6. Service, guards and blanking
===============================

Two counters decide whether a slot is in service. Both update in every slot,
whether adc_valid is high or not.

The on-guard counter ON (8 bit, saturating at 255) counts the slots in a row
with tx_d high. With ON taken before the slot,

   tx_ok = tx_d AND (ON >= guard_on)

and ON then becomes min(ON + 1, 255) when tx_d is 1 and 0 otherwise. The first
guard_on slots after the delayed tx_en rises are therefore out of service.

The blank counter BL (10 bit) holds the remaining blanked slots. With
S = settle_cycles,

   blanked = event_d ? (S != 0) : (BL != 0)

and BL then becomes max(S - 1, 0) when event_d is 1, else max(BL - 1, 0). An
event blanks S slots starting with its own slot, and an event during a blank
restarts it. The sequencer raises seq_fe_blank_start in the cycle that obs_sel
or obs_skew changes at the core ports, and ctrl_fe_load is high in the cycle
the DAC codes change. After the delay, the first blanked slot is the first
pair sampled after the change.

A slot is in service when

   in_service = adc_valid AND tx_ok AND NOT blanked.

The slot is marked as a service slot on fe_bus when

   service = in_service AND (look_d OR win_d).

Every window pair is therefore a service slot. The sequencer holds
seq_fe_look_en high in RUN, including the drain before an element switch, and
low in HOLD and from the cycle it enters a drain toward HOLD (tx_en low after
its delay, or a freeze). A halt during a switch drain is the only abort entry
that can also be a service slot.

7. Window framing
=================

The framer holds an open flag, a pair count, the open window's tag (sequence
number, element, log2n), its guard_off copy G, and next_seq, the sequence
number that the next window will carry. At each slot exactly one row of Table
5 applies. N is 2^log2n of the open window.

.. list-table:: Table 5. Framer decisions per slot
   :header-rows: 1
   :widths: 10 32 28 30

   * - Action
     - Condition
     - On fe_bus
     - State after the slot
   * - Open
     - not open, win_d, in_service
     - pair, first, new tag
     - open, count 1, tag and G sampled, next_seq + 1
   * - Take
     - open, win_d, in_service, count < N - 1
     - pair
     - count + 1
   * - Close
     - open, win_d, in_service, count = N - 1
     - pair, last
     - not open, tail guard started (section 8)
   * - Abort
     - open, not in_service
     - abort, cause ABORT
     - not open
   * - Halt
     - open, in_service, not win_d
     - abort, cause HALT
     - not open
   * - Idle
     - not open, and not (win_d and in_service)
     - nothing
     - unchanged

At the open the new tag is (next_seq, elem_d, L) with
L = min(max(win_log2, LOG2N_LOW), 16), and G is guard_off. The 8-bit next_seq
wraps and is 0 after reset, so the first window carries sequence number 0.
Clipped pairs are in service and count toward N like any other pair. An abort
or a halt takes no pair. The slot after a close, an abort or a halt may open
the next window, so windows can run back to back.

A slot that is out of service and has win_d low aborts with cause ABORT,
because ABORT takes priority over HALT. The window enable is delayed like
tx_en, so the framer stops d + 2 cycles after seq_fe_win_en falls.

8. Tail guard
=============

A closed window stays under a tail guard of G slots, which rejects it when the
burst ends just after the close. At most one tail guard runs at a time. It
holds the closed window's tag and the number of slots left. In every slot
after the close, the first row of Table 6 that matches applies.

.. list-table:: Table 6. Tail guard per slot
   :header-rows: 1
   :widths: 14 40 46

   * - Action
     - Condition
     - Result
   * - Halt
     - not win_d
     - tail event, ok 0, halt 1, guard ends
   * - Reject
     - not in_service
     - tail event, ok 0, halt 0, guard ends
   * - Complete
     - left = 1, or the open window closes in this slot
     - tail event, ok 1, halt 0, guard ends
   * - Count
     - otherwise
     - left - 1

Halt is tested first, because CAUSE_HALT outranks CAUSE_TAIL. A window that
closes starts its tail guard with left = G. With G = 0 its tail event (ok 1)
is issued in the close slot itself, so fe_tail.valid is high in the same cycle
as fe_bus.last. When a tail guard is
still running at the next window's close, the earlier guard completes in that
slot and the new one starts with left = max(G, 1), so that the two events take
separate cycles. This early end happens only when G is at least N, which needs
the reduced build.

The tail event of a window always follows or coincides with its last pair, and
tail events leave in sequence order. A tail event can share a cycle with the
next window's pair or abort, and the qualifier must then finish the earlier
window first.

9. Phi scale
============

Each window carries a phi scale p (tag.phi_shift, 0 to 15), with which the
correlation engine forms phi = x\|x\|^2 2^(p-13) (Correlation Engine
Specification, section 3). p is set from the level of the window's own first
pairs, so that the expected peak \|phi\| of the window lies between 2^12 and
2^13, two octaves below full scale. Each step of p halves the rounding error
of phi relative to its size. The correlation engine delays its multiplies by
the length of the scale block, so every pair of the window, including those
of the block, is multiplied at the window's p.

9.1 Scale block
---------------

The scale block of a window is its first 2^s pairs, with the build constant

    s = min(6, LOG2N_LOW - 3)

which is 6 in the product builds (64 pairs) and 1 in the reduced build
(2 pairs). The block sum S is the sum of x_pow over the pairs of the block
(26 bit), clipped pairs included, because a clipped pair is a loud pair. It
is accumulated in S3.

The pairs of a window lie in consecutive slots, because any slot that is not
in service aborts the window, and every window holds at least 8 * 2^s pairs.
The scale block therefore always lies inside its window, and a window that
closes has always completed it.

9.2 Scale of a window
---------------------

The logarithm of S is taken in units of 1/16 octave with a truncated
linear mantissa. With e = floor(log2(S)) for S > 0,

    lg16(S) = 16 e + floor(S 2^(4 - e)) - 16

which is exact integer arithmetic (a left shift for e < 4), and lg16(0) = 0.
With L the window's own log2n, the scale of the window is then

    z = lg16(S) - 16 s + K(L)

    q = floor((832 - 3 z) / 32)

    p = min(max(q, 0), 15)

    m = min(max(-q, 0), 2)

where floor() of a negative value rounds toward minus infinity. K(L) is the
peak-to-mean ratio of \|x\|^2 expected over N = 2^L pairs, in the same
units, K(L) = ceil(16 log2(ln(2^L) + 0.5772)), the mean peak of N
exponentially distributed powers. Table 7 lists it with the block length of
each build.

.. list-table:: Table 7. Scale block length and expected peak-to-mean ratio
   :header-rows: 1
   :widths: 16 28 28 28

   * - L
     - 2^s, product builds
     - 2^s, reduced build
     - K(L)
   * - 4
     - 
     - 2
     - 28
   * - 5
     - 
     - 2
     - 33
   * - 6
     - 
     - 2
     - 36
   * - 7
     - 
     - 2
     - 40
   * - 8
     - 
     - 2
     - 42
   * - 9
     - 
     - 2
     - 45
   * - 10
     - 64
     - 2
     - 47
   * - 11
     - 64
     - 2
     - 49
   * - 12
     - 64
     - 2
     - 51
   * - 13
     - 64
     - 2
     - 53
   * - 14
     - 64
     - 2
     - 54
   * - 15
     - 64
     - 2
     - 56
   * - 16
     - 64
     - 2
     - 57

z/16 estimates log2 of the expected window peak \|x\|^2, and the expected
peak \|phi\| at scale p is 2^(1.5 z/16 + p - 13). p is the largest scale
that keeps it at or below 2^13, two octaves of phi below full scale, so it
lies above 2^12 unless the clamp acts. m is the clamp margin, the number of
steps by which the clamp at p = 0 leaves the expected peak above 2^13. It is
capped at 2 because phi cannot exceed 16 bits, so a prediction above 2^15
means no more than 2^15. The linear mantissa and its truncation read the
level low by at most 0.15 octave, which K(L) absorbs.

For Gaussian-like x at a steady level from 0.03 to 0.35 of full scale rms,
a model of the rule (make phi-rates) saturates phi in one clean window of
100,000 at L = 10 and in none of 25,000 at L = 12 and 1,550 at L = 16. In
the reduced build, where the scale comes from two pairs, about one window in
seven saturates at L = 4 to 7.

Table 8 gives p and m for the nominal block sum of a 64-pair block at a few
levels.

.. list-table:: Table 8. Phi scale against the level at N = 4,096
   :header-rows: 1
   :widths: 31 27 21 21

   * - x rms, fraction of full scale
     - Block sum S
     - p
     - m
   * - 0.35
     - 2,055,209
     - 0
     - 2
   * - 0.25 (-12 dBFS)
     - 1,048,576
     - 0
     - 0
   * - 0.10
     - 167,772
     - 4
     - 0
   * - 0.05
     - 41,943
     - 7
     - 0
   * - 0.031
     - 16,122
     - 9
     - 0

9.3 Window scale on fe_bus
--------------------------

Let f be the slot of a window's first pair. The fe_bus entries of the window
from slot f + 2^s on, pairs and an abort alike, carry the window's p in
tag.phi_shift and its m in phi_margin. The entries of slots f to
f + 2^s - 1, the pairs of the scale block and an abort among them, carry
p = 0 and m = 0. Entries that are not window entries carry 0. The tail event
of a window carries the p of its last pair. The last pair of a window always
follows its scale block, so the close tag that the qualifier takes from the
last pair and the tail event both carry the window's own p.

The correlation engine takes the tag of a window from the entry of slot
f + 2^s (Correlation Engine Specification, section 5), and every pair of the
window is multiplied at that p.

fe_status.phi_shift[k] holds the p of element k's most recent window that
completed its scale block, whether or not that window later closed. Reset
sets it to 0, and nothing but a completed scale block writes it.

The scale follows the window's first 2^s pairs and is not changed within the
window. One step of p is 2 dB of level. A level change within a window has
the following costs:

* A window whose level rises after its scale block by more than the
  headroom (two octaves of phi, at least 4 dB of level) saturates phi and is
  refused with CAUSE_PHI_SAT.
* A window whose level falls after its scale block so far that the scale of
  its mean level lies two or more steps above p is refused with
  CAUSE_PHI_SCALE by the qualifier's own-level test (Qualifier
  Specification, section 6). This takes a fall of 2 to 4 dB in the mean,
  depending on where the levels lie against the steps of p, and a fall of
  about 4 dB or more is always refused. A window whose peak \|phi\| falls
  below 2^(9 + m) is refused with the same cause by the correlation
  engine's phi_low flag (Correlation Engine Specification, section 3).
* A window at a steady level is scaled from its own level, whatever the
  level of the burst or the element before it.

9.4 Timing
----------

The last pair of the scale block is slot f + 2^s - 1, whose sum is
registered at the end of cycle f + 2^s + 3. p and m are formed in cycle
f + 2^s + 4, in which slot f + 2^s is in S3, whatever that slot carries, and
are registered at the end of that cycle. The entry of slot f + 2^s takes
them by a bypass in the same cycle and is on fe_bus in cycle f + 2^s + 5.
fe_status.phi_shift is written at the end of cycle f + 2^s + 4. The framer,
the guards, the delay line and the timing of every event do not depend on p.

10. Outputs
===========

fe_bus carries one entry per cycle, with the fields of Table 9. An entry is a
window entry when pair or abort is set, and a service entry when service is
set. The sample fields (clip, rail_hit, x, y, x_pow, y_pow) are filled in every
service entry and are 0 otherwise, so they are 0 in an abort entry unless the
abort is a halt during a switch drain. The window fields (first, last,
abort_cause, tag, phi_margin) are 0 in an entry that is not a window entry. Every field is
0 in an entry that is neither.

.. list-table:: Table 9. fe_bus fields
   :header-rows: 1
   :widths: 16 12 72

   * - Field
     - Width
     - Meaning
   * - service
     - 1
     - An in-service slot while the look-ahead or window enable is high
       (section 6)
   * - pair
     - 1
     - A pair of the window named by tag
   * - first
     - 1
     - The first pair of the window
   * - last
     - 1
     - The Nth pair of the window
   * - clip
     - 1
     - OR of rail_hit
   * - rail_hit
     - 4
     - Per rail hit, bit order ref_i, ref_q, obs_i, obs_q from bit 0
   * - abort
     - 1
     - The window named by tag ends here without its Nth pair
   * - abort_cause
     - 4
     - CAUSE_ABORT or CAUSE_HALT with abort, else CAUSE_NONE
   * - tag
     - 19
     - Sequence number, element, log2n and phi scale p of the window. p is
       0 in the entries of the scale block (section 9.3).
   * - phi_margin
     - 2
     - Clamp margin m of the window, 0 in the entries of the scale block
       (section 9.3)
   * - x, y
     - 20 each
     - Corrected and saturated reference and observation pair
   * - x_pow, y_pow
     - 20 each
     - x.re^2 + x.im^2 and y.re^2 + y.im^2, unsigned, at most 2^19

The squares are taken in S3, one multiply per component, and summed in S4.

fe_tail carries the tail events of section 8 in the cycle that fe_bus carries
the slot which ended the guard. Its fields are given in Table 10 and are all 0
while valid is 0.

.. list-table:: Table 10. fe_tail fields
   :header-rows: 1
   :widths: 16 12 72

   * - Field
     - Width
     - Meaning
   * - valid
     - 1
     - One tail event, exactly one for every window that closed
   * - ok
     - 1
     - The guard completed with every slot in service
   * - halt
     - 1
     - The guard was cut by the window enable falling
   * - tag
     - 19
     - Tag of the closed window, with the p of its last pair

fe_status is read by the registers and holds the values of Table 11 in cycle t,
which reflect every slot up to slot t - 3.

.. list-table:: Table 11. fe_status fields
   :header-rows: 1
   :widths: 22 12 66

   * - Field
     - Width
     - Meaning
   * - dc_est_ref_i to dc_est_obs_q
     - 10 each
     - Rounded estimates dc_r of section 4
   * - window_open
     - 1
     - The framer has a window open
   * - tail_pending
     - 1
     - A tail guard is running
   * - next_seq
     - 8
     - Sequence number of the next window to open
   * - phi_shift
     - 4 per element
     - p of the element's most recent window that completed its scale
       block (section 9.3), for the scale blocks ending up to slot t - 6

fe_seq_busy is high in cycle t when any of the following holds:

* seq_fe_win_en was high in any cycle from t - d - 2 to t - 1, with d the
  delay in use,
* fe_status.window_open or fe_status.tail_pending is high,
* slot t - 3, t - 4 or t - 5 carries a pair, an abort or a tail event.

Once seq_fe_win_en is low from cycle c on, fe_seq_busy is low by cycle
c + d + 6, with d the delay in use in cycle c, and the last front-end event
has been on fe_bus by then. A tx_delay write cannot shorten this, because the
delay in use changes only after the window enable has left the line. The
sequencer waits for fe_seq_busy low before it switches the element.

fe_regs_open equals fe_bus.first.

11. Reset
=========

Every register of the unit is cleared by rst_n, including the delay line, so
the delayed control is low for d + 2 cycles after the reset ends and no window
opens before then. After reset the DC estimates, the guard and blank counters,
the pair count and next_seq are 0, no window is open, no tail guard or scale
block runs, and phi_shift of every element is 0 (section 9.3).
While rst_n is low fe_bus, fe_tail, fe_seq_busy and fe_regs_open are 0.

12. Limitations
===============

The scale keeps two octaves of headroom below the full scale of phi, so
that a clean window rarely saturates. At weak levels the rounding of the
16-bit phi then limits the accuracy of r3. At -30 dBFS (0.0316 of full scale
rms, p = 9) the worst window differs from the double-precision fit of its
pairs by 1.6 and 3.0 LSB-equivalent of the smallest a3 (one and four
elements) at N = 4,096, and by 1.20 and 1.25 at N = 65,536 (make test-sim,
tests accuracy_4k_occ_off and operating_accuracy_64k_fs0032), against 1/8 in
the requirements. The
solver's own distance from the double-precision solve of the same sums is
below 0.03 LSB-equivalent (Solver Specification, section 4), so the rest
comes from phi. A larger p would saturate clean windows, and only a wider
phi would remove the error.

A window whose mean level lies less than two steps below the scale of its
scale block is solved at the block's p, at most one step below the scale of
its mean level, with up to twice the rounding error of phi that its own
scale would give. This is the case when the level falls by up to about 4 dB
after the first 2^s pairs, or when the block reads a steady level high.

A tx_delay written while windows are enabled is not applied until the window
enable has been low for 64 cycles, so the delay of a burst stays the one in
use at its start. The DC estimates can only be cleared by reset.

A window of fewer than guard_off pairs, possible only in the reduced build,
ends the previous tail guard at its own close, so a burst end inside it is
charged to the later window alone.

When the delay in use changes, the tap moves at once. A longer delay presents
the tx_en and settle entries between the two taps a second time, and a shorter
one skips them. No window enable is in the line then, but the on-guard and
blank counters carry over into the next burst. A skipped settle event loses
the part of its blank that falls after the change, and a replayed or skipped
tx_en entry can shorten the on-guard of a burst that starts within 64 cycles.
A change is clean when tx_en has been low, and no settle event has occurred,
in the 64 cycles before it. The host should therefore write tx_delay in HOLD
with tx_en low, at least 64 cycles after the last DAC load or switch.
