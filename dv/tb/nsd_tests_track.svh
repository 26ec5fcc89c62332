// =============================================================================
// nsd_tests_track.svh
// TRACK drive, growth, bound and column reversal tests
// =============================================================================

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam real TRACK_B3_STEP        = 0.1;
  localparam int  TRACK_BOUND_HIGH     = 200;
  localparam int  TRACK_BEYOND_MAX_I   = 150;
  localparam int  TRACK_BEYOND_MIN_Q   = 100;
  localparam int  TRACK_REVERSE_MAX_I  = 150;
  localparam real TRACK_REVERSE_OPT_I  = 146.3;
  localparam real TRACK_REVERSE_MOVE   = 4.0;
  localparam int  TRACK_WRONG_INSIDE   = 4;
  localparam real TRACK_CODE_BAND      = 1.0;
  localparam int  TRACK_HELD_WINDOWS   = 100;
  localparam int  TRACK_AFTER_WINDOWS  = 48;
  localparam int  TRACK_GAP            = 1000;
  localparam real TRACK_CLOCK_HZ       = 80.0e6;
  localparam real TRACK_DRIFT_1K       = 20.0;
  localparam real TRACK_DRIFT_16K      = 2.0;
  localparam real TRACK_DRIFT_SECONDS  = 0.1;
  localparam real TRACK_DRIFT_LONG     = 0.25;
  localparam real TRACK_DRIFT_LEAD     = 0.4;
  localparam int  NSD_EV_CONVERGE_BIT  = 'h010;
  localparam int  NSD_EV_SAVE_BIT      = 'h800;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic longint track_windows(input int count);
    return longint'(count) * ELEMENTS * (window_cycles() + TRACK_GAP);
  endfunction

  // b3 is moved until the plant's least-squares optimum lands on the target,
  // with the sign of the plant's own slope, so a reversed column is placed too
  function automatic void track_place(input int elem, input real target_i, input real target_q);
    for (int pass = 0; pass < 8; pass++) begin
      real slope_i;
      real slope_q;
      slope_i = nsd_plant_get(elem, "lsq_j00") < 0.0 ? -1.0 : 1.0;
      slope_q = nsd_plant_get(elem, "lsq_j11") < 0.0 ? -1.0 : 1.0;
      void'(nsd_plant_set_elem(elem, "b3_re", nsd_plant_get(elem, "b3_re") +
                               slope_i * (nsd_plant_get(elem, "lsq_opt_i") - target_i) *
                               LOOP_A3_LSB));
      void'(nsd_plant_set_elem(elem, "b3_im", nsd_plant_get(elem, "b3_im") +
                               slope_q * (nsd_plant_get(elem, "lsq_opt_q") - target_q) *
                               LOOP_A3_LSB));
    end
  endfunction

  function automatic real track_distance(input int elem, input int axis);
    real distance;
    distance = real'(operating_code(elem, axis)) -
               nsd_plant_get(elem, axis == 0 ? "lsq_opt_i" : "lsq_opt_q");
    return distance < 0.0 ? -distance : distance;
  endfunction

  function automatic string track_cause_name(input int cause);
    trip_cause_e value;

    value = trip_cause_e'(cause);
    return value inside {TRIP_NONE, TRIP_METRIC, TRIP_LIMIT, TRIP_GROWTH, TRIP_BOUND} ?
           value.name() : "unknown";
  endfunction

  function automatic int track_trips(input int elem);
    return int'(nsd_loop_pkg::loop_rollbacks[elem] + nsd_loop_pkg::loop_parks[elem]);
  endfunction

  function automatic real track_code_of(input int value);
    return real'(value) / real'(1 << CODE_FRAC);
  endfunction

  // Waits for TRACK of one element and a number of accepted windows after it
  task automatic track_wait_windows(input int elem, input int count, input longint limit);
    longint stop;

    stop = cycle + limit;
    while (operating_tracked_accepts(elem) < count && cycle < stop && !test_failed) @(posedge clk);
    if (operating_tracked_accepts(elem) < count)
      fail($sformatf("element %0d had %0d of %0d accepted windows in TRACK within %0d cycles",
                     elem, operating_tracked_accepts(elem), count, limit));
  endtask

  // TRACK of element 0 and its first save
  task automatic track_wait_save(input longint limit);
    longint stop;

    stop = cycle + limit;
    while (nsd_loop_pkg::loop_saves[0] == 0 && cycle < stop && !test_failed) @(posedge clk);
    if (nsd_loop_pkg::loop_saves[0] == 0)
      fail($sformatf("element 0 saved no last good within %0d cycles", limit));

    // The bank shows the save once the update has landed
    cycles(4);
  endtask

  // First ADAPT run of an element, until a trip or TRACK entry
  task automatic track_first_adapt(input int elem, input int axis, input int bound,
                                   input longint limit, output bit pinned, output bit tracked,
                                   output bit tracked_at_bound);
    longint stop;
    int     trips;

    pinned           = 1'b0;
    tracked          = 1'b0;
    tracked_at_bound = 1'b0;
    wait_mode(elem, MODE_ADAPT, limit);
    if (test_failed) return;
    trips = track_trips(elem);
    stop  = cycle + limit;
    while (track_trips(elem) == trips && !tracked && cycle < stop) begin
      @(posedge clk);
      if (nsd_loop_pkg::loop_code[elem][axis] == bound) pinned = 1'b1;
      if (nsd_loop_pkg::loop_mode[elem] == int'(MODE_TRACK)) begin
        tracked = 1'b1;
        if (nsd_loop_pkg::loop_code[elem][axis] == bound) tracked_at_bound = 1'b1;
      end
    end
  endtask

  // Updates of element 0 from an index of the update log that were kept from
  // being good by the settle count alone. A TRACK entry or save at such an
  // update fails the test.
  function automatic int track_excluded(input int first);
    int count;

    count = 0;
    for (int i = first; i < nsd_loop_pkg::loop_update_log.size(); i++) begin
      nsd_loop_pkg::loop_update_t item;
      item = nsd_loop_pkg::loop_update_log[i];
      if (item.elem != 0 || !item.excluded) continue;
      count++;
      expect_true((item.events & (NSD_EV_CONVERGE_BIT | NSD_EV_SAVE_BIT)) == 0, $sformatf(
                  "TRACK entry or save at cycle %0d while the settle count excluded it",
                  item.cycle));
    end
    return count;
  endfunction

  // Per-element report of trips by cause
  function automatic void track_report(input int elem);
    $display("%s: element %0d mode %0d, codes %0d %0d, optimum %.2f %.2f, last good %0d %0d, %0d saves, %0d rollbacks, %0d parks, %0d identification starts, trips by cause METRIC %0d LIMIT %0d GROWTH %0d BOUND %0d, filtered error %.3f %.3f codes",
             test_name, elem, nsd_loop_pkg::loop_mode[elem], dac_i[elem], dac_q[elem],
             nsd_plant_get(elem, "lsq_opt_i"), nsd_plant_get(elem, "lsq_opt_q"),
             nsd_loop_pkg::loop_good[elem][0], nsd_loop_pkg::loop_good[elem][1],
             nsd_loop_pkg::loop_saves[elem], nsd_loop_pkg::loop_rollbacks[elem],
             nsd_loop_pkg::loop_parks[elem], nsd_loop_pkg::loop_ident_starts[elem],
             nsd_loop_pkg::loop_trip_causes[elem][int'(TRIP_METRIC)],
             nsd_loop_pkg::loop_trip_causes[elem][int'(TRIP_LIMIT)],
             nsd_loop_pkg::loop_trip_causes[elem][int'(TRIP_GROWTH)],
             nsd_loop_pkg::loop_trip_causes[elem][int'(TRIP_BOUND)],
             track_code_of(int'(nsd_loop_pkg::nsd_loop_ctrl_get(elem, "filt_i"))),
             track_code_of(int'(nsd_loop_pkg::nsd_loop_ctrl_get(elem, "filt_q"))));
  endfunction

  function automatic void track_finish();
    if (ELEMENTS == 1) loop_summary(test_name);
    else elem_report(test_name);
  endfunction

  // ---------------------------------------------------------------------------
  // Optima beyond a bound with a correct Jacobian
  // ---------------------------------------------------------------------------
  // Nisida-DPD-1 puts the I optimum distance codes above code_max_i. The
  // four-element build puts elements 0 to 2 at 1, 5 and 20 codes above
  // code_max_i and element 3 at 5 codes below code_min_q. Every element must
  // reach TRACK held at its bound and stay there without a trip.
  task automatic test_track_beyond(input int log2n, input int distance, input int windows);
    real target[4][2];
    int  axis_of[4];
    int  bound_of[4];
    int  lengths[3] = '{1, 5, 20};

    cfg.code_max_i = CODE_W'(TRACK_BEYOND_MAX_I);
    cfg.code_min_q = CODE_W'(TRACK_BEYOND_MIN_Q);
    if (ELEMENTS == 1) begin
      target[0] = '{real'(TRACK_BEYOND_MAX_I + distance) + 0.3, 121.4};
      axis_of[0]  = 0;
      bound_of[0] = TRACK_BEYOND_MAX_I;
    end else begin
      for (int e = 0; e < 3; e++) begin
        target[e]   = '{real'(TRACK_BEYOND_MAX_I + lengths[e]) + 0.3, 121.4 + 3.0 * e};
        axis_of[e]  = 0;
        bound_of[e] = TRACK_BEYOND_MAX_I;
      end
      target[3]   = '{139.6, real'(TRACK_BEYOND_MIN_Q - 5) - 0.3};
      axis_of[3]  = 1;
      bound_of[3] = TRACK_BEYOND_MIN_Q;
    end
    for (int e = 0; e < ELEMENTS; e++) track_place(e, target[e][0], target[e][1]);
    operating_start(log2n);

    operating_wait_track(track_windows(OPERATING_TRACK_WINDOWS));
    if (!test_failed) operating_wait_accepts(windows, 2 * track_windows(windows));
    loop_strobe_on = 1'b0;

    for (int e = 0; e < ELEMENTS; e++) begin
      int code;
      code = operating_code(e, axis_of[e]);
      track_report(e);
      $display("%s: element %0d optimum %.2f codes beyond its bound %0d, code %0d, held %0d %0d, %0d accepted windows in TRACK",
               test_name, e, axis_of[e] == 0 ?
               nsd_plant_get(e, "lsq_opt_i") - real'(bound_of[e]) :
               real'(bound_of[e]) - nsd_plant_get(e, "lsq_opt_q"), bound_of[e], code,
               nsd_loop_pkg::nsd_loop_ctrl_get(e, "held_i"),
               nsd_loop_pkg::nsd_loop_ctrl_get(e, "held_q"), operating_tracked_accepts(e));
      operating_expect_quiet(e);
      expect_true(nsd_loop_pkg::loop_mode[e] == int'(MODE_TRACK), $sformatf(
                  "element %0d ended in mode %0d", e, nsd_loop_pkg::loop_mode[e]));
      expect_true(code == bound_of[e], $sformatf("element %0d held at %0d, bound %0d", e, code,
                                                 bound_of[e]));
      $display("%s: element %0d free axis %.2f codes from its optimum", test_name, e,
               track_distance(e, 1 - axis_of[e]));
    end
    $display("%s: N = %0d, %0d cycles", test_name, 1 << log2n, cycle);
    track_finish();
  endtask

  // ---------------------------------------------------------------------------
  // Wrong-sign I column with the centre next to code_max_i
  // ---------------------------------------------------------------------------
  // Element 0 starts delta codes inside code_max_i = 200. A b3 step of 0.1
  // between its plus and minus I points turns the measured I column, and the
  // fit optimum after the step lies 4 codes below the centre, so ADAPT walks
  // the I code into the bound. q_distance places the Q optimum, which the Q
  // column measures correctly. The watchdog must trip on the filtered error
  // or the bound, and the element must never enter TRACK at the bound.
  task automatic test_track_wrong_sign(input int log2n, input int q_distance,
                                      input bit need_exclusion);
    longint limit;
    int     first;
    int     excluded;
    int     delta;
    int     centre;
    int     starts;
    int     cause;
    real    optimum[2];
    bit     pinned;
    bit     tracked;
    bit     tracked_at_bound;

    loop_cfg(log2n);
    delta          = 1 << int'(cfg.delta_log2);
    centre         = TRACK_BOUND_HIGH - delta;
    optimum        = '{real'(centre - TRACK_WRONG_INSIDE), real'(RESET_START_CODE + q_distance)};
    cfg.code_max_i = CODE_W'(TRACK_BOUND_HIGH);
    cfg.start_i[0] = CODE_W'(centre);
    cfg.start_q[0] = CODE_W'(RESET_START_CODE);
    void'(nsd_plant_set_elem(0, "b5_re", 0.0));
    void'(nsd_plant_set_elem(0, "b5_im", 0.0));
    track_place(0, optimum[0], optimum[1]);
    $display("%s: fit optimum after the step %.2f %.2f, centre %0d %0d, bound %0d", test_name,
             nsd_plant_get(0, "lsq_opt_i"), nsd_plant_get(0, "lsq_opt_q"), centre,
             RESET_START_CODE, TRACK_BOUND_HIGH);
    void'(nsd_plant_set_elem(0, "b3_re", nsd_plant_get(0, "b3_re") - TRACK_B3_STEP));
    nsd_loop_pkg::loop_update_log_on = 1'b1;
    operating_start(log2n);
    limit = track_windows(120);

    // Step between the plus and minus I points of element 0
    wait_step(0, int'(IDENT_MINUS_I), limit);
    if (test_failed) return;
    void'(nsd_plant_set_elem(0, "b3_re", nsd_plant_get(0, "b3_re") + TRACK_B3_STEP));
    $display("%s: step at cycle %0d", test_name, cycle);

    first = nsd_loop_pkg::loop_update_log.size();
    track_first_adapt(0, 0, TRACK_BOUND_HIGH, track_windows(400), pinned, tracked,
                      tracked_at_bound);
    excluded = track_excluded(first);
    cause  = nsd_loop_pkg::loop_last_trip_cause[0];
    starts = int'(nsd_loop_pkg::loop_ident_starts[0]);
    $display("%s: first ADAPT ended at cycle %0d, I code %0d, %s the bound, %s TRACK, %0d rollbacks, %0d parks, trip cause %s, %0d updates kept from being good by the settle count alone, centre error %.3f %.3f codes",
             test_name, cycle, nsd_loop_pkg::loop_code[0][0], pinned ? "reached" : "never at",
             tracked ? "entered" : "never in", nsd_loop_pkg::loop_rollbacks[0],
             nsd_loop_pkg::loop_parks[0], track_cause_name(cause), excluded,
             track_code_of(int'(nsd_loop_pkg::nsd_loop_ctrl_get(0, "centre_err_i"))),
             track_code_of(int'(nsd_loop_pkg::nsd_loop_ctrl_get(0, "centre_err_q"))));
    expect_true(pinned, "the wrong-sign column never drove the I code into its bound");
    expect_true(!tracked_at_bound, $sformatf("TRACK entered with the I code at the bound %0d",
                                             TRACK_BOUND_HIGH));
    expect_true(!tracked, "TRACK entered in the first ADAPT run");
    expect_true(nsd_loop_pkg::loop_rollbacks[0] == 1 && nsd_loop_pkg::loop_parks[0] == 0,
                "the watchdog did not trip once in the first ADAPT run");
    expect_true(cause == int'(TRIP_GROWTH) || cause == int'(TRIP_BOUND), $sformatf(
                "trip cause %s, expected GROWTH or BOUND", track_cause_name(cause)));
    expect_true(nsd_loop_pkg::loop_saves[0] == 0, "last good saved in the first ADAPT run");
    if (need_exclusion)
      expect_true(excluded > 0, "the settle count never excluded an update at the bound");
    if (test_failed) return;

    // Re-identification, then TRACK within one code of the optimum
    wait_mode(0, MODE_IDENTIFY, track_windows(8));
    operating_track_accepts[0] = -1;
    track_wait_windows(0, 16, track_windows(OPERATING_TRACK_WINDOWS));
    loop_strobe_on = 1'b0;
    track_report(0);
    expect_true(int'(nsd_loop_pkg::loop_ident_starts[0]) >= starts + 1 ||
                nsd_loop_pkg::loop_ident_starts[0] >= 2, "no identification after the trip");
    expect_true(track_trips(0) == 1, $sformatf("%0d trips in all, expected 1", track_trips(0)));
    for (int axis = 0; axis < 2; axis++)
      expect_true(track_distance(0, axis) <= TRACK_CODE_BAND, $sformatf(
                  "axis %0d held %.2f codes from the optimum after re-identification", axis,
                  track_distance(0, axis)));
    for (int e = 1; e < ELEMENTS; e++) operating_expect_quiet(e);
    $display("%s: N = %0d, Q optimum %0d codes from the centre, final error %.2f %.2f codes, %0d cycles",
             test_name, 1 << log2n, q_distance, track_distance(0, 0), track_distance(0, 1),
             cycle);
    track_finish();
  endtask

  // ---------------------------------------------------------------------------
  // Rollback, then ADAPT entry at the optimum
  // ---------------------------------------------------------------------------
  // Element 0 converges and saves last good at its optimum. A b3 step of 0.1
  // trips the watchdog, and the step is taken back at the rollback, so the
  // element identifies around its last-good codes and enters ADAPT at its
  // optimum. No second trip may follow.
  task automatic test_track_rollback_optimum(input int log2n, input int windows);
    longint limit;
    int     saves;
    int     good[2];

    operating_start(log2n);
    track_wait_save(track_windows(OPERATING_TRACK_WINDOWS));
    if (test_failed) return;
    good = '{nsd_loop_pkg::loop_good[0][0], nsd_loop_pkg::loop_good[0][1]};
    $display("%s: saved %0d %0d at cycle %0d, optimum %.2f %.2f", test_name, good[0], good[1],
             cycle, nsd_plant_get(0, "lsq_opt_i"), nsd_plant_get(0, "lsq_opt_q"));

    void'(nsd_plant_set_elem(0, "b3_re", nsd_plant_get(0, "b3_re") + TRACK_B3_STEP));
    limit = cycle + track_windows(64);
    while (track_trips(0) == 0 && cycle < limit) @(posedge clk);
    void'(nsd_plant_set_elem(0, "b3_re", nsd_plant_get(0, "b3_re") - TRACK_B3_STEP));
    $display("%s: trip at cycle %0d by %s, restored %0d %0d, step taken back", test_name, cycle,
             track_cause_name(nsd_loop_pkg::loop_last_trip_cause[0]),
             nsd_loop_pkg::loop_code[0][0], nsd_loop_pkg::loop_code[0][1]);
    expect_true(track_trips(0) == 1, "the step did not trip the watchdog");
    expect_true(nsd_loop_pkg::loop_code[0][0] == good[0] &&
                nsd_loop_pkg::loop_code[0][1] == good[1], "rollback missed the last-good codes");
    if (test_failed) return;

    wait_mode(0, MODE_ADAPT, track_windows(120));
    operating_track_accepts[0] = -1;
    track_wait_windows(0, windows, track_windows(OPERATING_TRACK_WINDOWS));
    loop_strobe_on = 1'b0;
    track_report(0);
    expect_true(track_trips(0) == 1, $sformatf("%0d trips after ADAPT entry at the optimum",
                                               track_trips(0) - 1));
    for (int axis = 0; axis < 2; axis++)
      expect_true(track_distance(0, axis) <= TRACK_CODE_BAND, $sformatf(
                  "axis %0d ended %.2f codes from the optimum", axis, track_distance(0, axis)));
    for (int e = 1; e < ELEMENTS; e++) operating_expect_quiet(e);
    $display("%s: N = %0d, one rollback, ADAPT at the optimum and %0d windows in TRACK without a trip, final error %.2f %.2f codes, %0d cycles",
             test_name, 1 << log2n, operating_tracked_accepts(0), track_distance(0, 0),
             track_distance(0, 1), cycle);
    track_finish();
  endtask

  // ---------------------------------------------------------------------------
  // I column reversed by a plant change in TRACK
  // ---------------------------------------------------------------------------
  // Element 0 converges to an I optimum 3.7 codes below code_max_i = 150 and
  // saves. The plant then reverses its I column and moves its optimum 4
  // codes down, so the TRACK loop, driven through the old K, walks the I code
  // toward the bound. The watchdog must trip, restore the codes saved before
  // the walk and identify again.
  task automatic test_track_reversal(input int log2n);
    longint limit;
    int     saves;
    int     good[2];
    int     code_at[2];
    int     farthest;
    real    optimum_q;

    cfg.code_max_i = CODE_W'(TRACK_REVERSE_MAX_I);
    optimum_q = nsd_plant_get(0, "lsq_opt_q");
    track_place(0, TRACK_REVERSE_OPT_I, optimum_q);
    nsd_loop_pkg::loop_update_log_on = 1'b1;
    operating_start(log2n);
    track_wait_save(track_windows(OPERATING_TRACK_WINDOWS));
    if (test_failed) return;

    good    = '{nsd_loop_pkg::loop_good[0][0], nsd_loop_pkg::loop_good[0][1]};
    code_at = '{nsd_loop_pkg::loop_code[0][0], nsd_loop_pkg::loop_code[0][1]};
    saves   = int'(nsd_loop_pkg::loop_saves[0]);
    void'(nsd_plant_set_elem(0, "i_axis_gain", -1.0));
    track_place(0, real'(code_at[0]) - TRACK_REVERSE_MOVE, optimum_q);
    $display("%s: I column reversed at cycle %0d with codes %0d %0d and last good %0d %0d, new optimum %.2f %.2f, slope %.3f",
             test_name, cycle, code_at[0], code_at[1], good[0], good[1],
             nsd_plant_get(0, "lsq_opt_i"), nsd_plant_get(0, "lsq_opt_q"),
             nsd_plant_get(0, "lsq_j00"));

    farthest = code_at[0];
    limit    = cycle + track_windows(600);
    while (track_trips(0) == 0 && cycle < limit) begin
      @(posedge clk);
      if (nsd_loop_pkg::loop_code[0][0] > farthest) farthest = nsd_loop_pkg::loop_code[0][0];
    end
    $display("%s: trip at cycle %0d by %s after the I code walked to %0d, %0d saves since the reversal, restored %0d %0d",
             test_name, cycle, track_cause_name(nsd_loop_pkg::loop_last_trip_cause[0]), farthest,
             int'(nsd_loop_pkg::loop_saves[0]) - saves, nsd_loop_pkg::loop_code[0][0],
             nsd_loop_pkg::loop_code[0][1]);
    expect_true(track_trips(0) == 1 && nsd_loop_pkg::loop_parks[0] == 0,
                "the reversed column did not trip the watchdog once");
    expect_true(nsd_loop_pkg::loop_code[0][0] == good[0] &&
                nsd_loop_pkg::loop_code[0][1] == good[1], $sformatf(
                "rollback to %0d %0d, last good before the walk %0d %0d",
                nsd_loop_pkg::loop_code[0][0], nsd_loop_pkg::loop_code[0][1], good[0], good[1]));
    if (test_failed) return;

    wait_mode(0, MODE_IDENTIFY, track_windows(8));
    operating_track_accepts[0] = -1;
    track_wait_windows(0, 16, track_windows(OPERATING_TRACK_WINDOWS));
    loop_strobe_on = 1'b0;
    track_report(0);
    expect_true(track_trips(0) == 1, $sformatf("%0d trips in all, expected 1", track_trips(0)));
    for (int axis = 0; axis < 2; axis++)
      expect_true(track_distance(0, axis) <= TRACK_CODE_BAND, $sformatf(
                  "axis %0d held %.2f codes from the new optimum", axis, track_distance(0, axis)));
    for (int e = 1; e < ELEMENTS; e++) operating_expect_quiet(e);
    $display("%s: N = %0d, trip cause %s, final error %.2f %.2f codes, %0d cycles", test_name,
             1 << log2n, track_cause_name(nsd_loop_pkg::loop_last_trip_cause[0]),
             track_distance(0, 0), track_distance(0, 1), cycle);
    track_finish();
  endtask

  // ---------------------------------------------------------------------------
  // I column reversed in ADAPT
  // ---------------------------------------------------------------------------
  // Element 0 starts delta codes inside code_max_i = 160 with its optimum at
  // the centre. Once its ADAPT step has decayed to the track step, the plant
  // reverses the I column and moves the optimum 2.3 codes down. Through the
  // old K every move then goes up, one code at a time, and f, shifted down by
  // each move, stays near zero while the code walks to the bound. Neither
  // TRACK entry nor a save may happen in that walk, and the watchdog must trip
  // at the bound.
  localparam int  TRACK_EXCLUDE_MAX_I   = 160;
  localparam real TRACK_EXCLUDE_MOVE    = 2.3;
  localparam int  TRACK_EXCLUDE_UPDATES = 24;

  task automatic test_track_reverse_adapt(input int log2n);
    longint limit;
    int     delta;
    int     centre;
    int     first;
    int     excluded;
    int     near_zero;
    int     walked;
    bit     tracked;
    real    optimum_q;

    loop_cfg(log2n);
    delta          = 1 << int'(cfg.delta_log2);
    centre         = TRACK_EXCLUDE_MAX_I - delta;
    cfg.code_max_i = CODE_W'(TRACK_EXCLUDE_MAX_I);
    cfg.start_i[0] = CODE_W'(centre);
    optimum_q      = nsd_plant_get(0, "lsq_opt_q");
    track_place(0, real'(centre) + 0.3, optimum_q);
    nsd_loop_pkg::loop_update_log_on = 1'b1;
    operating_start(log2n);

    // Reverse once the step has reached the track step
    limit = cycle + track_windows(200);
    wait_mode(0, MODE_ADAPT, track_windows(120));
    first = int'(nsd_elem_pkg::elem_updates[0]);
    while (int'(nsd_elem_pkg::elem_updates[0]) - first < TRACK_EXCLUDE_UPDATES &&
           nsd_loop_pkg::loop_mode[0] == int'(MODE_ADAPT) && cycle < limit)
      @(posedge clk);
    expect_true(nsd_loop_pkg::loop_mode[0] == int'(MODE_ADAPT) && track_trips(0) == 0,
                "element 0 left ADAPT before the reversal");
    if (test_failed) return;
    first = nsd_loop_pkg::loop_update_log.size();
    void'(nsd_plant_set_elem(0, "i_axis_gain", -1.0));
    track_place(0, real'(nsd_loop_pkg::loop_code[0][0]) - TRACK_EXCLUDE_MOVE, optimum_q);
    $display("%s: I column reversed at cycle %0d after %0d ADAPT updates, step exponent %0d, code %0d, new optimum %.2f %.2f",
             test_name, cycle, TRACK_EXCLUDE_UPDATES, nsd_loop_pkg::nsd_loop_ctrl_get(0, "mu_log2"),
             nsd_loop_pkg::loop_code[0][0], nsd_plant_get(0, "lsq_opt_i"),
             nsd_plant_get(0, "lsq_opt_q"));

    // The walk, until the trip
    limit   = cycle + track_windows(400);
    tracked = 1'b0;
    while (track_trips(0) == 0 && cycle < limit) begin
      @(posedge clk);
      if (nsd_loop_pkg::loop_mode[0] == int'(MODE_TRACK)) tracked = 1'b1;
    end
    excluded = track_excluded(first);
    near_zero    = 0;
    walked   = 0;
    for (int i = first; i < nsd_loop_pkg::loop_update_log.size(); i++) begin
      nsd_loop_pkg::loop_update_t item;
      item = nsd_loop_pkg::loop_update_log[i];
      if (item.elem != 0) continue;
      if (item.filt[0] <= int'(cfg.good_thresh) && item.filt[0] >= -int'(cfg.good_thresh)) near_zero++;
      if (item.code_after[0] > item.code_before[0]) walked += item.code_after[0] - item.code_before[0];
    end
    $display("%s: trip at cycle %0d by %s, I code walked up %0d codes, %0d of the updates left f within good_thresh, %0d were kept from being good by the settle count alone, %s TRACK",
             test_name, cycle, track_cause_name(nsd_loop_pkg::loop_last_trip_cause[0]), walked,
             near_zero, excluded, tracked ? "entered" : "never in");
    expect_true(!tracked, "TRACK entered during the walk");
    expect_true(nsd_loop_pkg::loop_saves[0] == 0, "last good saved during the walk");
    expect_true(track_trips(0) == 1 && nsd_loop_pkg::loop_parks[0] == 0, "no trip at the bound");
    if (test_failed) return;

    // Re-identification with the reversed column
    wait_mode(0, MODE_IDENTIFY, track_windows(8));
    operating_track_accepts[0] = -1;
    track_wait_windows(0, 16, track_windows(OPERATING_TRACK_WINDOWS));
    loop_strobe_on = 1'b0;
    track_report(0);
    for (int axis = 0; axis < 2; axis++)
      expect_true(track_distance(0, axis) <= TRACK_CODE_BAND, $sformatf(
                  "axis %0d held %.2f codes from the new optimum", axis, track_distance(0, axis)));
    $display("%s: N = %0d, %0d cycles", test_name, 1 << log2n, cycle);
    track_finish();
  endtask

  // ---------------------------------------------------------------------------
  // Drift of the third-order term in TRACK
  // ---------------------------------------------------------------------------
  // Once every element is in TRACK, its optimum is placed 0.4 code from its
  // codes, up on I and down on Q, and b3 then drifts so that the optimum
  // moves on at rate codes per second in the same directions for the given
  // time, which brings the first change within the run at the slow rates.
  // The optimum moves linearly, so it is taken from the plant at the start
  // and the end. Every code must stay within one LSB of
  // the optimum, and the lag is the time from the optimum crossing the
  // midpoint of two codes to the code change, averaged over the changes.
  typedef struct {
    longint cycle;
    int     elem;
    int     axis;
    int     from;
    int     to;
  } track_change_t;

  task automatic test_track_drift(input int log2n, input real rate, input real seconds);
    longint limit;
    longint start_cycle;
    longint stop_cycle;
    real    start_opt[4][2];
    real    end_opt[4][2];
    real    velocity[4][2];
    real    worst[4][2];
    real    lag_sum;
    int     lag_count;
    int     last[4][2];
    real    per_cycle;
    track_change_t changes[$];

    operating_start(log2n);
    operating_wait_track(track_windows(OPERATING_TRACK_WINDOWS));
    if (!test_failed) operating_wait_accepts(16, 2 * track_windows(16));
    if (test_failed) return;

    // The I optimum drifts up and the Q optimum down, rate codes per second each
    per_cycle = rate / TRACK_CLOCK_HZ;
    for (int e = 0; e < ELEMENTS; e++) begin
      track_place(e, real'(operating_code(e, 0)) + TRACK_DRIFT_LEAD,
                  real'(operating_code(e, 1)) - TRACK_DRIFT_LEAD);
      start_opt[e] = '{nsd_plant_get(e, "lsq_opt_i"), nsd_plant_get(e, "lsq_opt_q")};
      void'(nsd_plant_set_elem(e, "b3_drift_re", -per_cycle * LOOP_A3_LSB *
                                                 nsd_plant_get(e, "lsq_j00")));
      void'(nsd_plant_set_elem(e, "b3_drift_im", per_cycle * LOOP_A3_LSB *
                                                 nsd_plant_get(e, "lsq_j11")));
      for (int axis = 0; axis < 2; axis++) begin
        last[e][axis]  = operating_code(e, axis);
        worst[e][axis] = 0.0;
      end
    end
    start_cycle = cycle;
    limit       = cycle + longint'(seconds * TRACK_CLOCK_HZ);
    while (cycle < limit && !test_failed) begin
      @(posedge clk);
      for (int e = 0; e < ELEMENTS; e++) begin
        for (int axis = 0; axis < 2; axis++) begin
          if (operating_code(e, axis) != last[e][axis]) begin
            changes.push_back('{cycle, e, axis, last[e][axis], operating_code(e, axis)});
            last[e][axis] = operating_code(e, axis);
          end
        end
      end
    end
    stop_cycle = cycle;
    for (int e = 0; e < ELEMENTS; e++) begin
      void'(nsd_plant_set_elem(e, "b3_drift_re", 0.0));
      void'(nsd_plant_set_elem(e, "b3_drift_im", 0.0));
      end_opt[e] = '{nsd_plant_get(e, "lsq_opt_i"), nsd_plant_get(e, "lsq_opt_q")};
      for (int axis = 0; axis < 2; axis++)
        velocity[e][axis] = (end_opt[e][axis] - start_opt[e][axis]) /
                            real'(stop_cycle - start_cycle);
    end
    loop_strobe_on = 1'b0;

    // Distance to the optimum just before every change and at the end, and the lag
    lag_sum   = 0.0;
    lag_count = 0;
    foreach (changes[i]) begin
      int  e;
      int  axis;
      real optimum;
      real midpoint;
      real distance;
      e        = changes[i].elem;
      axis     = changes[i].axis;
      optimum  = start_opt[e][axis] + velocity[e][axis] * real'(changes[i].cycle - start_cycle);
      distance = real'(changes[i].from) - optimum;
      if (distance < 0.0) distance = -distance;
      if (distance > worst[e][axis]) worst[e][axis] = distance;
      midpoint = 0.5 * real'(changes[i].from + changes[i].to);
      if (velocity[e][axis] != 0.0) begin
        lag_sum += real'(changes[i].cycle - start_cycle) -
                   (midpoint - start_opt[e][axis]) / velocity[e][axis];
        lag_count++;
      end
    end
    for (int e = 0; e < ELEMENTS; e++) begin
      int changes_i;
      int changes_q;
      changes_i = 0;
      changes_q = 0;
      foreach (changes[i]) begin
        if (changes[i].elem == e && changes[i].axis == 0) changes_i++;
        if (changes[i].elem == e && changes[i].axis == 1) changes_q++;
      end
      for (int axis = 0; axis < 2; axis++) begin
        real distance;
        distance = real'(operating_code(e, axis)) - end_opt[e][axis];
        if (distance < 0.0) distance = -distance;
        if (distance > worst[e][axis]) worst[e][axis] = distance;
      end
      $display("%s: element %0d optimum moved %.2f %.2f codes to %.2f %.2f, codes %0d %0d after %0d and %0d changes, farthest %.2f %.2f codes",
               test_name, e, end_opt[e][0] - start_opt[e][0], end_opt[e][1] - start_opt[e][1],
               end_opt[e][0], end_opt[e][1], dac_i[e], dac_q[e], changes_i, changes_q,
               worst[e][0], worst[e][1]);
      operating_expect_quiet(e);
      for (int axis = 0; axis < 2; axis++)
        expect_true(worst[e][axis] <= TRACK_CODE_BAND, $sformatf(
                    "element %0d axis %0d was %.2f codes from the drifting optimum", e, axis,
                    worst[e][axis]));
    end
    if (lag_count == 0) fail("no code followed the drift");
    else
      $display("%s: N = %0d, drift %.1f codes per second, mean lag %.0f cycles (%.2f ms, %.1f windows) over %0d code changes, %0d cycles",
               test_name, 1 << log2n, rate, lag_sum / lag_count,
               1.0e3 * lag_sum / lag_count / TRACK_CLOCK_HZ,
               lag_sum / lag_count / real'(window_cycles()), lag_count, cycle);
    track_finish();
  endtask

  // ---------------------------------------------------------------------------
  // Tests by name
  // ---------------------------------------------------------------------------
  task automatic run_track_test(input string name, output bit known);
    known = 1'b1;
    case (operating_base(name))
      "bound_beyond_1k_d1":      test_track_beyond(10, 1, TRACK_HELD_WINDOWS);
      "bound_beyond_1k_d5":      test_track_beyond(10, 5, TRACK_HELD_WINDOWS);
      "bound_beyond_1k_d20":     test_track_beyond(10, 20, TRACK_HELD_WINDOWS);
      "bound_beyond_16k_d1":     test_track_beyond(14, 1, TRACK_AFTER_WINDOWS);
      "bound_beyond_16k_d5":     test_track_beyond(14, 5, TRACK_AFTER_WINDOWS);
      "bound_beyond_16k_d20":    test_track_beyond(14, 20, TRACK_AFTER_WINDOWS);
      "bound_beyond_1k":         test_track_beyond(10, 0, TRACK_HELD_WINDOWS);
      "bound_beyond_16k":        test_track_beyond(14, 0, TRACK_AFTER_WINDOWS);
      "wd_wrong_sign_1k":        test_track_wrong_sign(10, 0, 1'b0);
      "wd_wrong_sign_q15_1k":    test_track_wrong_sign(10, 15, 1'b0);
      "wd_wrong_sign_q15_16k":   test_track_wrong_sign(14, 15, 1'b0);
      "wd_wrong_sign_q15_64k":   test_track_wrong_sign(16, 15, 1'b0);
      "wd_exclusion_1k":         test_track_wrong_sign(10, 15, 1'b1);
      "wd_reverse_adapt_1k":     test_track_reverse_adapt(10);
      "rollback_optimum_1k":     test_track_rollback_optimum(10, 16);
      "rollback_optimum_16k":    test_track_rollback_optimum(14, 16);
      "rollback_optimum_64k":    test_track_rollback_optimum(16, 16);
      "track_reversal_1k":       test_track_reversal(10);
      "track_reversal_16k":      test_track_reversal(14);
      "track_drift_1k":          test_track_drift(10, TRACK_DRIFT_1K, TRACK_DRIFT_SECONDS);
      "track_drift_16k":         test_track_drift(14, TRACK_DRIFT_16K, TRACK_DRIFT_LONG);
      default:                   known = 1'b0;
    endcase
  endtask
