.. =============================================================================
.. skew_search.rst
.. Skew search specification
.. =============================================================================

#########################
Skew Search Specification
#########################

1. Design
=========

The skew search holds one 6-bit sampling-skew code per element and finds the
code that maximizes the coherence ρ² of the observation. It climbs one code at
a time. At the centre code c and at each neighbour c - 1 and c + 1 it averages
ρ² over 2^a window results, moves to the neighbour that beats the centre by
the margin, and stops when neither neighbour does or when the step budget is
spent. The averages are sums shifted right by a, so the unit has no divider.

The search runs for an element while the sequencer holds it in SKEW mode, and
it uses only results of windows taken while the switch is settled on that
element. The sequencer drives obs_skew with the code of the observed element
and starts a settle blank whenever that code changes, so every change of the
measured point passes through the front end's settle blank.

2. Ports
========

Table 1 lists the ports of nsd_skew_search. E is NUM_ELEMENTS.

.. list-table:: Table 1. Ports
   :header-rows: 1
   :widths: 28 6 12 54

   * - Port
     - Dir
     - Width
     - Description
   * - clk, rst_n
     - in
     - 1 each
     - Clock and asynchronous reset, active low
   * - cfg
     - in
     - cfg_t
     - Configuration, fields of Table 2
   * - seq_ctrl_mode
     - in
     - E x mode_e
     - Element modes of the sequencer
   * - seq_skew_start
     - in
     - E
     - One-cycle pulse, start a search of the element
   * - seq_ctrl_obs_elem, seq_ctrl_obs_settled
     - in
     - 2, 1
     - Observed element and switch settled
   * - seq_fe_blank_start
     - in
     - 1
     - High in the cycle obs_sel or obs_skew changes
   * - fe_next_seq
     - in
     - 8
     - Sequence number of the next window to open
   * - solver_result
     - in
     - result_t
     - Window results, of which valid, jacobian, status, tag and rho2 are
       used
   * - skew_seq_code
     - out
     - E x 6
     - Skew code of each element
   * - skew_seq_done
     - out
     - E
     - One-cycle pulse, the search of the element has ended

Table 2 lists the configuration fields that the unit reads. All are read in
every cycle, so a write during a search applies from the next result or
decision.

.. list-table:: Table 2. Configuration fields
   :header-rows: 1
   :widths: 22 10 68

   * - Field
     - Width
     - Use
   * - skew_start[e]
     - 6
     - Start code of a search, and the code while no search has set one
   * - skew_avg_log2
     - 3
     - a, results averaged per point are 2^a
   * - skew_margin
     - 16
     - Margin on the averaged ρ², in units of 2^-16
   * - skew_budget
     - 6
     - Largest number of steps of one search. 0 ends a search at once.

3. Element state
================

Every element keeps the state of Table 3, so a search that loses the receiver
to another element in Nisida-DPD-4 continues where it stopped on its next
turn.

.. list-table:: Table 3. Search state per element
   :header-rows: 1
   :widths: 22 10 14 54

   * - Field
     - Width
     - Reset
     - Meaning
   * - held
     - 1
     - 0
     - A search has set the code
   * - active
     - 1
     - 0
     - A search is running
   * - centre
     - 6
     - 32
     - Centre code c
   * - have_centre, have_lower, have_upper
     - 1 each
     - 0
     - The average of c, c - 1 or c + 1 is complete
   * - sum_centre, sum_lower, sum_upper
     - 23 each
     - 0
     - Sums of ρ² at c, c - 1 and c + 1
   * - count
     - 7
     - 0
     - Results taken at the point under measurement
   * - steps
     - 6
     - 0
     - Steps taken by this search
   * - code
     - 6
     - 32
     - Code of the element while held is set

skew_seq_code[e] is code while held is set and cfg.skew_start[e] otherwise.
A written SKEW_START therefore reaches obs_skew one cycle after the write
until a search of the element has started, and again once the element is
disabled.

The point under measurement is the first entry of the following list whose
average is not complete: c, then c - 1 if c > 0, then c + 1 if c < 63. A
neighbour outside 0 to 63 is never measured and never wins. While active is
set, code is the point under measurement, or c when all three are complete.
Once the search ends, code is c.

4. Search
=========

4.1 Start and stop
------------------

seq_skew_start[e] loads c = cfg.skew_start[e], clears every sum, flag, count
and step, and sets held. It sets active unless cfg.skew_budget is 0, in which
case skew_seq_done[e] pulses in the next cycle and no result is taken.

In any cycle without seq_skew_start[e] in which the element is not in SKEW,
active is cleared, and held is cleared as well when the element is DISABLED.
A disable therefore ends the search without skew_seq_done, and the element's
code returns to cfg.skew_start[e] in the next cycle.

4.2 Results taken
-----------------

A result is taken for element e in cycle R when all of the following hold in
that cycle:

* solver_result.valid is high and solver_result.jacobian is low,
* its status is RES_OK, RES_RESIDUAL or RES_BLOCK_STEP, because a skew
  error adds residual power that no cubic fit removes and makes the short
  block ratios noisy, and a poor fit or a block step still carries ρ²,
* tag.elem equals e and seq_ctrl_obs_elem, and seq_ctrl_obs_settled is high,
* active is set and some point is still under measurement,
* the window is fresh (section 4.3).

A taken result adds rho2 to the sum of the point under measurement. When count
is 2^a - 1 or more the average of that point is complete, its have flag is set
and count returns to 0, otherwise count increments. The complete sum is kept
as it is, and its average is sum >> a.

4.3 Freshness
-------------

A window that opened before the last obs_skew or obs_sel change was sampled
at another code. The unit keeps base_seq and seq_check for this, both shared
by all elements. In every cycle with seq_fe_blank_start high, base_seq takes
fe_next_seq and seq_check is set. Otherwise seq_check is cleared once
(fe_next_seq - base_seq) mod 256 is 127 or more. A result is stale when
seq_check is set and (tag.seq - base_seq) mod 256 is 128 or more. The limit
is the one of the controller's stale test (Controller Specification, section
4). 127 windows take at least 254 slots after the settle blank, longer than
the latest result of a window opened before the change needs, and the limit
stays below 128, so a wrapped sequence number is never taken for an old one.

A window that opens within the tx_en delay after a change still starts on
pairs sampled before it. The settle blank aborts such a window, provided
cfg.settle_cycles is not zero and the window is longer than the tx_en delay
plus one, which every product build meets.

4.4 Decision
------------

In a cycle in which active is set and every existing point is complete, the
unit decides, with A(p) the average of point p and m = cfg.skew_margin:

* The lower neighbour wins when c > 0 and A(c - 1) > A(c) + m.
* The upper neighbour wins when c < 63 and A(c + 1) > A(c) + m.

A(p) and the comparisons keep the 23 bits of the sums, so they cannot wrap
whatever a the sums were taken with. If neither wins,
the search ends at c. Otherwise c moves one code toward the winner, and
toward the upper neighbour only when it wins and either the lower one does not
or A(c + 1) > A(c - 1), so a tie goes down. The old centre becomes the
neighbour behind the move with its sum and complete flag, the winner becomes
the centre with its sum, and the neighbour ahead is cleared and measured next.
steps increments, and when it reaches cfg.skew_budget the search ends at the
new c without measuring it.

A search that ends clears active and pulses skew_seq_done[e] in the next
cycle. The sequencer then moves the element to IDENTIFY.

4.5 Example
-----------

With a = 2 and c = 20 the unit takes four results at 20, four at 19 and four
at 21. If 21 wins, c becomes 22 after the decision. The averages of 21 (now
the centre) and 20 (now the lower neighbour) are kept, and only 22 is
measured next, so each further step costs 2^a results.

5. Timing
=========

Table 4 gives the latencies, counted from the cycle R of a taken result or
the cycle D of a decision.

.. list-table:: Table 4. Latencies
   :header-rows: 1
   :widths: 60 40

   * - Event
     - Cycle
   * - Sum, count and flag of a taken result, and skew_seq_code when the
       point is complete
     - R + 1
   * - Decision after the last result of a step
     - R + 1
   * - New centre and skew_seq_code after a decision
     - D + 1
   * - skew_seq_done after a decision that ends the search
     - D + 1
   * - obs_skew and seq_fe_blank_start after a change of skew_seq_code of
       the observed element
     - one cycle later

6. Verification
===============

The bound checker nsd_skew_search_sva asserts that a disabled element's code
follows SKEW_START, that a search starts at SKEW_START, that in a search the
code moves only in the two cycles after a usable result of its element and by
at most two codes, and that skew_seq_done is a single pulse of an element in
SKEW. It covers a search that ends after moving. The freshness rule, the
averages, the margin test and the step budget are not asserted there and are
left to the transaction model.
