.. =============================================================================
.. sequencer.rst
.. Sequencer specification
.. =============================================================================

#######################
Sequencer Specification
#######################

1. Design
=========

The sequencer decides when the engine observes and when the DACs may change.
It keeps one global state (RUN, DRAIN or HOLD) and one mode per element. In
RUN the framer may open windows. When tx_en falls or the host freezes the
engine, the sequencer stops the framer and drains the front end, qualifier,
correlation engine, solver and controller. HOLD is reached once all of them
are idle, including a Jacobian job and its K write. Results that complete
during the drain are applied as usual.

Element modes follow the host enables and the controller's events. An enable
is checked against the bounds and delta before it reaches the controller. The
sequencer also grants DAC loads. A grant is issued only in a TX-off gap of at
least load_guard cycles, or at a load_strobe when boundary loads are enabled,
and while the engine is frozen or an element is disabled only restoring loads
are granted.

The sequencer drives the coupler select, the skew code of the observed element
and the element tag of new windows. Nisida-DPD-4 shares its receiver between
the elements in a round robin (section 8), and Nisida-DPD-1 always observes
element 0. The skew search of the Skew Search Specification runs for an
element in SKEW mode, and the sequencer forwards its codes to obs_skew.

2. Ports
========

Table 1 lists the ports of nsd_sequencer. E is NUM_ELEMENTS. Every output is
driven from a flop.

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
     - Configuration from the register file
   * - tx_en
     - in
     - 1
     - Transmit enable at the core port, not delayed
   * - load_strobe
     - in
     - 1
     - Commanded load boundary, one-cycle pulse
   * - fe_seq_busy, qual_seq_busy, corr_seq_busy
     - in
     - 1 each
     - Front end, qualifier and correlation engine not idle
   * - solver_busy
     - in
     - 1
     - Solver running a window solve or a Jacobian job
   * - solver_seq_solve_start
     - in
     - 1
     - One-cycle pulse when the solver starts a window solve
   * - solver_seq_job_start
     - in
     - 1
     - One-cycle pulse when the solver accepts a Jacobian job
   * - qual_verdict, solver_result
     - in
     - verdict_t, result_t
     - Activity in the drain, and the dwell counts of section 8 (valid,
       jacobian and tag.elem)
   * - ctrl_seq_ident_done, ctrl_seq_ident_fail
     - in
     - E each
     - Identification complete (K written, centre loaded), Jacobian rejected
   * - ctrl_seq_converge, ctrl_seq_rollback, ctrl_seq_park
     - in
     - E each
     - TRACK entry condition met, watchdog trip with rollback, watchdog trip
       that parks the element
   * - ctrl_seq_load_pending, ctrl_seq_restore_pending
     - in
     - E each
     - A committed code is not loaded, and that load is a restoring load
   * - ctrl_seq_busy, ctrl_seq_jac_pending
     - in
     - 1 each
     - Controller processing a result, Jacobian job wanted or outstanding
   * - skew_seq_code
     - in
     - E x 6
     - Skew code of each element from the skew search
   * - skew_seq_done
     - in
     - E
     - One-cycle pulse, the element's skew search has ended
   * - seq_ctrl_mode
     - out
     - E x mode_e
     - Element modes
   * - seq_ctrl_enable, seq_ctrl_ident_start, seq_ctrl_abandon
     - out
     - E each
     - One-cycle commands per element
   * - seq_ctrl_grant
     - out
     - E
     - One-cycle load grant per element
   * - seq_ctrl_obs_elem, seq_ctrl_obs_settled
     - out
     - 2, 1
     - Observed element and switch settled
   * - seq_skew_start
     - out
     - E
     - One-cycle pulse, start a skew search of the element
   * - seq_fe_win_en
     - out
     - 1
     - Window enable to the framer
   * - seq_fe_elem
     - out
     - 2
     - Element tag for windows that open
   * - seq_fe_blank_start
     - out
     - 1
     - High in the cycle obs_sel or obs_skew changes
   * - seq_fe_look_en
     - out
     - 1
     - Look-ahead enable to the front end, high in RUN
   * - obs_sel, obs_skew
     - out
     - 2, 6
     - Coupler select and observation skew code
   * - seq_status
     - out
     - seq_status_t
     - Run state, observed element and events for the registers
   * - seq_enable_refused
     - out
     - E
     - Enable bit set but refused by the checks of section 6

3. Global state
===============

3.1 States
----------

The hold request is high in cycle t when tx_en was low in cycle t - 1 or
cfg.freeze is high in cycle t. Table 2 gives the states and their exits.

.. list-table:: Table 2. Global states
   :header-rows: 1
   :widths: 10 40 50

   * - State
     - Meaning
     - Exit
   * - RUN
     - seq_fe_win_en is high unless a switch is pending (section 8.3).
       Results are applied in RUN and DRAIN alike.
     - DRAIN in the cycle after a hold request
   * - DRAIN
     - Framer stopped, work in flight completes
     - HOLD in the cycle after the fourth consecutive idle cycle
   * - HOLD
     - Engine idle, no window opens
     - RUN in the cycle after a cycle without a hold request

A drain always ends in HOLD, even when the request goes away during it. HOLD
lasts at least one cycle, and seq_status.hold_entry is high in its first
cycle. Reset enters HOLD, and the tx_en sample is reset to low, so RUN is
entered no earlier than two cycles after reset ends. The HOLD that reset
enters is not an entry, so seq_status.hold_entry stays low and CNT_HOLDS
does not count it.

seq_fe_look_en is high in every cycle whose global state is RUN, whether or
not a switch is pending, and falls with the entry into DRAIN. It lets the
qualifier's look-ahead block after a close run on while the framer is
stopped for a switch, so that the last window of a dwell is checked for a
persistent gain step, and it ends the look-ahead at a hold request.

seq_fe_win_en falling aborts an open window with cause HALT and rejects a
window in its tail guard, both in the front end after its tx_en delay. Once
the framer has stopped, only a window whose tail guard had already ended can
still be accepted, and its solve runs in the drain.

3.2 Idle condition
------------------

A cycle of DRAIN is idle when all of the following are low in that cycle:
fe_seq_busy, qual_seq_busy, corr_seq_busy, qual_verdict.valid, solver_busy,
solver_seq_solve_start, solver_seq_job_start, solver_result.valid,
ctrl_seq_busy and ctrl_seq_jac_pending. The verdict, start and result pulses
count as activity because a unit may raise its busy output one cycle after the
pulse. Four consecutive idle cycles are required, so a handover gap of up to
three cycles between two units does not end the drain early.

3.3 Hold bound
--------------

Let t0 be the first cycle of a hold request made in RUN (the first cycle with
tx_en low, or the first cycle with cfg.freeze high). HOLD is reached no later
than cycle t0 + d + 832, with d the front end's delay in use in cycle t0
(Front End Specification, section 3). d equals cfg.tx_delay except after a
tx_delay write that the front end has not yet taken up, and a write during
the drain does not change it. At the largest d of 63 this is 895 cycles
(11.2 us). Table 3 gives the terms of the bound.

.. list-table:: Table 3. Hold bound
   :header-rows: 1
   :widths: 60 40

   * - Term
     - Cycles
   * - Request sampled, DRAIN entered, framer enable low
     - 2
   * - Front end, qualifier and correlation engine idle, last verdict issued
     - d + 96
   * - One window solve
     - 400
   * - One controller update
     - 64
   * - One Jacobian job
     - 200
   * - K write by the controller
     - 64
   * - Idle confirmation and state update
     - 6
   * - Total
     - d + 832

guard_off does not enter the bound, because the halt ends a tail guard at
once. Nor does the qualifier's look-ahead block, because the fall of
seq_fe_look_en ends it in the same front-end entry as the halt, and the last
verdict then still comes within the front-end term of Table 3. That term
includes the 64-cycle delay line of the correlation engine, whose close
report of the last closed window comes 70 cycles after its last pair
(Correlation Engine Specification, section 6).
The bound rests on the following conditions on the other units, counted from
the DRAIN entry cycle D. They hold for every build with a minimum window of
1,024 pairs, because windows then close at least 769 cycles apart at the
verdict, which is longer than one solve, its update, one job and the K write.

* fe_seq_busy, qual_seq_busy, corr_seq_busy and qual_verdict.valid are low
  from D + d + 96 on.
* At most one window solve is running at D or starts after D, and it starts
  no later than D + d + 96. An accept verdict that waits for the solver
  (solver_busy high before the start) also ends by then.
* At most one Jacobian job starts after D, and it starts within 464 cycles of
  the last solve start.
* solver_busy and solver_result.valid are high only within 400 cycles of a
  solve start or 200 cycles of a job start, counting the start cycle as the
  first, or while an accept verdict waits for its solve.
* ctrl_seq_busy and ctrl_seq_jac_pending are high only within 464 cycles of a
  solve start or 264 cycles of a job start.

Under these conditions the last active cycle is at most D + d + 822, and
HOLD is entered five cycles later, no later than t0 + d + 829, so Table 3
keeps three cycles of margin. A reduced build with a minimum window of 16 pairs can have a second accepted
window waiting behind a running solve, so the bound does not apply there and
its checker does not test it.

3.4 Resuming
------------

RUN needs tx_en high in the previous cycle and cfg.freeze low. The framer opens
its first window once the delayed tx_en has been high for guard_on slots, so a
burst that starts during the drain loses nothing that could have been used.

4. Element modes
================

Each element has one mode, which the controller reads on seq_ctrl_mode. Table
4 lists the modes.

.. list-table:: Table 4. Element modes
   :header-rows: 1
   :widths: 16 10 74

   * - Mode
     - Code
     - Meaning
   * - DISABLED
     - 0
     - No adaptation, codes stay on the DAC
   * - SKEW
     - 1
     - Skew search for the element, no controller activity
   * - IDENTIFY
     - 2
     - Jacobian identification
   * - ADAPT
     - 3
     - NLMS updates at the adapt step
   * - TRACK
     - 4
     - NLMS updates at the track step with hysteresis
   * - PARKED
     - 5
     - Stopped at the last-good codes after repeated trips, until disabled

Each element also keeps two flags. ident_wait is set when the element must
start an identification, and ident_active while one runs in the controller.

Table 5 gives the transitions, in priority order for one element. An event
seen in cycle t changes the mode in cycle t + 1, and a command pulse in the
same row is high in cycle t + 1.

.. list-table:: Table 5. Mode transitions
   :header-rows: 1
   :widths: 6 34 20 40

   * - Order
     - Event in cycle t
     - New mode
     - Commands and flags
   * - 1
     - cfg.enable[e] low, mode not DISABLED
     - DISABLED
     - seq_ctrl_abandon if ident_active and no ident_done, flags cleared
   * - 2
     - cfg.enable[e] rises (low in t - 1) in DISABLED, checks pass
     - SKEW if cfg.skew_en, else IDENTIFY
     - seq_ctrl_enable. With cfg.skew_en also seq_skew_start, otherwise
       ident_wait set.
   * - 3
     - ctrl_seq_park in ADAPT or TRACK
     - PARKED
     - Flags cleared
   * - 4
     - ctrl_seq_ident_done in IDENTIFY
     - ADAPT
     - Flags cleared
   * - 5
     - ctrl_seq_rollback in ADAPT or TRACK
     - IDENTIFY
     - ident_wait set
   * - 6
     - ctrl_seq_converge in ADAPT
     - TRACK
     -
   * - 7
     - skew_seq_done in SKEW
     - IDENTIFY
     - ident_wait set
   * - 8
     - cfg.skew_cmd[e] in IDENTIFY, ADAPT or TRACK
     - SKEW
     - seq_skew_start, seq_ctrl_abandon if ident_active, flags cleared
   * - 9
     - cfg.freeze high with ident_active
     - unchanged
     - seq_ctrl_abandon, ident_active cleared, ident_wait set
   * - 10
     - ident_wait in IDENTIFY, cfg.freeze low, element observed
     - unchanged
     - seq_ctrl_ident_start, ident_wait cleared, ident_active set

An element is observed in cycle t when obs_sel equals e, seq_ctrl_obs_settled
is high and no switch is pending (section 8). In Nisida-DPD-1 this holds from
the second cycle after reset ends, so row 10 waits for the observation only in
Nisida-DPD-4. An identification therefore perturbs an element's code only
while the receiver watches it.

ctrl_seq_ident_fail changes no mode. The controller retries after its
hold-off and the identification stays active. ctrl_seq_converge outside ADAPT,
ctrl_seq_rollback and ctrl_seq_park outside ADAPT and TRACK, skew_seq_done
outside SKEW, cfg.skew_cmd[e] outside IDENTIFY, ADAPT and TRACK, and
ctrl_seq_ident_done outside IDENTIFY are ignored. The sequencer, not the
controller, starts the identification that follows a rollback or a skew
search.

cfg.skew_cmd[e] is a one-cycle pulse that the register file raises when the
host writes 1 to COMMAND.SKEW_SEARCH bit e. A commanded search leaves the element's codes on
the DAC, and the identification that follows the search measures a new
Jacobian at the new skew. A PARKED element leaves PARKED only through row 1,
so the host clears and sets its enable bit to restart it.

5. Freeze
=========

cfg.freeze requests HOLD like TX-off, and it also stops identification. An
element with ident_active gets seq_ctrl_abandon one cycle after the freeze is
seen. The controller then commits the centre code as a restoring load and
cancels an outstanding Jacobian job. The element stays in IDENTIFY with
ident_wait set, and seq_ctrl_ident_start follows in the cycle after the freeze
ends. No identification starts while the engine is frozen. An element that
enters IDENTIFY during a freeze (by enable or rollback) waits in the same way.

6. Enable and disable
=====================

An enable is a rising edge of cfg.enable[e] while the element is DISABLED. It
is accepted when both axes meet the following conditions, with
delta = 2^cfg.delta_log2.

* cfg.code_min <= cfg.start[e] <= cfg.code_max
* cfg.code_max - cfg.code_min >= 2 * delta, computed without wrap

An accepted enable pulses seq_ctrl_enable[e] and enters IDENTIFY, and
seq_ctrl_ident_start[e] follows one cycle later unless the engine is frozen.
A refused enable leaves the element DISABLED and sets seq_enable_refused[e],
which stays high until cfg.enable[e] is cleared. A refused element is checked
again only at the next rising edge of its enable bit. An enable bit that is
already set when reset ends counts as a rising edge. An enable is accepted in
any global state.

Clearing cfg.enable[e] disables the element in the next cycle. A running
identification is abandoned as under a freeze, so the centre code becomes a
restoring load. The DAC keeps its code, and only restoring loads are granted
to a disabled element.

7. Load grants
==============

A load opportunity occurs in cycle t in either of two cases:

* tx_en is low in cycle t and in the cfg.load_guard cycles before it,
* load_strobe and cfg.boundary_load_en are high in cycle t.

seq_ctrl_grant[e] is high in cycle t + 1 when cycle t is an opportunity,
ctrl_seq_load_pending[e] is high in cycle t, seq_ctrl_grant[e] is low in cycle
t, and the element may load. An element may load when
ctrl_seq_restore_pending[e] is high, or when cfg.freeze is low and the element
is neither DISABLED nor PARKED. Every element that meets the rule is granted
in the same cycle.

A grant is never issued in two consecutive cycles to one element, because
ctrl_seq_load_pending falls only in the cycle after the grant. Within one
TX-off gap an element can be granted again when the controller commits a new
code. The counter of TX-off cycles saturates at 255, so a load_guard of 255
needs 256 low cycles.

8. Observation
==============

8.1 Observed element and skew
-----------------------------

obs_sel, seq_fe_elem, seq_ctrl_obs_elem and seq_status.obs_elem carry the
observed element, which is 0 after reset and in Nisida-DPD-1. obs_skew is the
skew_seq_code of the observed element, registered, so a new code (a SKEW_START
write or a step of a search) reaches obs_skew one cycle after it leaves the
skew search. obs_skew is 32, the reset value of SKEW_START, while reset is
asserted. seq_fe_blank_start is high in every cycle in which obs_skew or
obs_sel differs from its value in the cycle before.

seq_ctrl_obs_settled is low during reset and in the first cycle after it, and
for max(cfg.settle_cycles, 1) cycles from the cycle in which obs_sel changes.
It is high otherwise. seq_fe_win_en is high in RUN while no switch is pending.

8.2 Dwell
---------

In Nisida-DPD-4 the receiver dwells on one element. The dwell counts the
window results of the observed element (solver_result.valid with jacobian low
and tag.elem equal to obs_sel, whatever the status) and its verdicts
(qual_verdict.valid with tag.elem equal to obs_sel). Both counts saturate at
255 and return to 0 when a dwell ends or a switch is made. An element is
active in SKEW, IDENTIFY, ADAPT and TRACK, and ready when it is active and
ctrl_seq_load_pending is low.

The dwell ends in cycle t when the global state is RUN, no switch is pending,
and any of the following holds:

* the result count has reached cfg.dwell_results (0 acts as 1),
* the verdict count has reached cfg.dwell_windows (0 acts as 1),
* the observed element has a load pending and another element is ready,
* the observed element is not active.

When the dwell ends and some element is active, a target is chosen. The
candidates are the ready elements, or the active elements when none is ready.
The target is the lowest-numbered candidate with a pending priority pick,
unless the previous dwell was itself a priority pick. Otherwise it is the
first candidate after rr in the order rr + 1, rr + 2 and so on, wrapping,
with rr itself last. rr is 0 after reset and takes the target of every dwell
that ends by the round robin. A target equal to obs_sel starts a new dwell on
the same element without a switch. Any other target makes the switch pending.
When no element is active the counts keep running and nothing else happens.

A priority pick is set for element e in the cycle after ctrl_seq_ident_fail,
ctrl_seq_rollback or ctrl_seq_park of e, so each alarm event earns one pick. It
is cleared in the cycle after a dwell end that serves it, and in the cycle
after one in which the element is not active. Because a pick never follows a
pick, an element that stays ready and is not observed is reached within 2·E
switches. An element that waits for a load is passed over while others are
ready, because its results would be dropped as stale.

8.3 Switch
----------

A pending switch stops the framer, so seq_fe_win_en falls in the cycle the
switch becomes pending, and waits until the idle condition of section 3.2 has
held for four consecutive cycles, in any global state. In the cycle after the
fourth idle cycle obs_sel takes the target and obs_skew the target's
skew_seq_code, seq_fe_blank_start and seq_status.switched are high,
seq_ctrl_obs_settled falls, the dwell counts clear and the switch is no longer
pending. seq_fe_win_en rises in the same cycle if the global state is RUN, and
windows resume with the new element tag after the settle blank. A switch
pending in DRAIN or HOLD completes in the same way, and in DRAIN the four idle
cycles also end the drain.

The drain leaves no open window, no tail guard, no held snapshot, no solve,
update or Jacobian job in flight, so every result of the old element has been
applied before obs_sel moves. The verdict of the last closed window comes
no earlier than 71 cycles after its last pair in the product builds, when
the correlation engine's close report arrives, and because seq_fe_look_en
stays high during a switch drain it also waits for its look-ahead block, up
to 64 service pairs and 7 cycles after its close (Qualifier Specification,
verdict timing). qual_seq_busy keeps the drain from ending before it. The controller's bank-write rule then holds for
every result, and no window carries pairs of two elements.

9. Status
=========

Table 6 lists the fields of seq_status.

.. list-table:: Table 6. seq_status fields
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - run_state
     - Global state (RUN_HOLD, RUN_DRAIN, RUN_RUN)
   * - obs_elem
     - Observed element, equal to obs_sel
   * - obs_settled
     - Equal to seq_ctrl_obs_settled
   * - hold_entry
     - High in the first cycle of HOLD
   * - switched
     - High in the cycle obs_sel changes, counted in CNT_SWITCHES

10. Meeting requests
====================

This section gives the outcome wherever two requests meet.

* A grant and a commit in the same cycle. The grant loads the code committed
  before that cycle. The new commit leaves a load pending, and it is granted
  at the next opportunity cycle, which in a TX-off gap is two cycles later.
* A result and a hold request in the same cycle. The result is applied, and
  DRAIN waits for its update and any Jacobian job it requests.
* A solve or job start in the fourth idle cycle. The start is activity, so the
  drain continues.
* Freeze before an identification has started (ident_wait). No abandon is
  sent and the start waits for the end of the freeze.
* Freeze during a measurement, during the hold-off after a rejected Jacobian,
  during the Jacobian job, or after K is written while the centre waits for
  its load. The element gets seq_ctrl_abandon, the centre becomes a restoring
  load, and the identification restarts after the freeze.
* Freeze or disable in the cycle of ctrl_seq_ident_done. The identification
  is complete and no abandon is sent. With a freeze the element enters
  ADAPT, with a disable it enters DISABLED.
* ctrl_seq_ident_done in the cycle an abandon is output. The controller
  ignores the abandon, having already left identification, and the sequencer
  enters ADAPT.
* Rollback during a freeze or in the same cycle as a freeze. The element
  enters IDENTIFY with ident_wait set, and the restoring load of the
  last-good codes is granted during the freeze.
* Rollback and disable in the same cycle. The element is DISABLED and the
  restoring load of the last-good codes is still granted.
* Enable while a window is open. The enable takes effect at once. The
  controller drops the element's results until the start codes have loaded
  and drops windows that opened before that load.
* Enable while frozen. The enable is accepted and the element waits in
  IDENTIFY. The start-code load is not a restoring load, so it waits for the
  end of the freeze.
* tx_en toggling during the drain. The drain continues to HOLD and the bound
  still counts from the first request. RUN follows HOLD in the next cycle if
  tx_en is then high and no freeze is set.
* A load opportunity from tx_en and a load_strobe in the same cycle. One
  grant is issued.
* A grant in the last cycle before tx_en rises. The grant is issued in the
  first cycle of the burst, and the controller changes the DAC code one cycle
  later. The settle blank of that load and guard_on keep the change out of
  every window, and the baseband must allow for a code change up to two
  cycles into a burst.
* A hold request while a switch is pending. The drain and the switch wait for
  the same idle cycles, so HOLD and the new obs_sel arrive in the same cycle.
* A dwell end and a new alarm in the same cycle. The target is chosen from the
  picks set before that cycle, and the new pick waits for the next dwell end.
* ctrl_seq_ident_done or a rollback of an element that is not observed. The
  mode changes at once, and seq_ctrl_ident_start waits until the element is
  observed.
* A disable of the target while its switch is pending. The switch is made,
  and the next dwell ends at once because the element is not active.
* skew_seq_done and a disable in the same cycle. The element is DISABLED.
* cfg.skew_cmd[e] and a freeze in the same cycle with ident_active. Row 8 of
  Table 5 applies, so one abandon is sent and the element enters SKEW.

11. Verification
================

The bound checker nsd_sequencer_sva is bound into the core. It asserts the
global transitions of Table 2, that nothing of the engine is active in HOLD,
the hold bound of section 3.3 and the conditions on the other units listed
there, the grant rule of section 7 in both directions, the enable checks of
section 6, the mode transitions of Table 5 and the cause of every abandon. In
a reduced build the hold bound and its conditions are not checked, for the
reason given in section 3.3.

For the observation it asserts the obs_skew reset value and code of section
8.1, the blank and switch pulses, that obs_sel moves only after an idle cycle
with the framer stopped, that no result arrives while the switch settles, and
round-robin fairness (a ready element is passed over by at most 2·E
switches). It also probes the controller's bank write enables and asserts
that a bank is written only while the switch has settled on its element,
except by an enable or an abandon. The dwell counts and the choice of the target are left
to the transaction model.

The proof of the hold bound (make formal) runs the sequencer alone with one
element. The busy inputs, the verdict and result pulses and the solve and job
start pulses are free, under the conditions of section 3.3 with small
latencies in place of the full ones. Table 7 gives the parameters of the run.

.. list-table:: Table 7. Hold proof parameters
   :header-rows: 1
   :widths: 60 40

   * - Term
     - Cycles
   * - Front end, qualifier and correlation engine (d + 96)
     - 5
   * - Window solve (400)
     - 8
   * - Controller update and K write (64)
     - 4
   * - Jacobian job (200)
     - 6
   * - Bound from the first cycle of the request
     - 35

PDR proves that HOLD is reached within the bound from any reachable state, and
a cover run reaches HOLD after a drain with one solve and one Jacobian job.
