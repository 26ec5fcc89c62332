// =============================================================================
// nsd_tests_operating.svh
// Target tests at the operating configuration
// =============================================================================

  // ---------------------------------------------------------------------------
  // Operating test settings
  // ---------------------------------------------------------------------------
  localparam int  OPERATING_UPDATE_TARGET    = 10;
  localparam int  OPERATING_UPDATE_WATCH     = 24;
  localparam int  OPERATING_HISTORY          = 64;
  localparam int  OPERATING_STABLE_SPAN      = 64;
  localparam int  OPERATING_STABLE_WINDOWS   = 200;
  localparam int  OPERATING_BAND_WINDOWS     = 256;
  localparam real OPERATING_CODE_BAND        = 1.0;
  localparam real OPERATING_FLOOR            = 0.5;
  localparam real OPERATING_ACCURACY_LSB     = 0.125;
  localparam real OPERATING_ACCURACY_A3      = 1.0 / 2048.0;
  localparam int  OPERATING_SEQ_LIMIT        = 256;
  localparam int  OPERATING_TRACK_WINDOWS    = 400;
  localparam int  OPERATING_CONVERGE_WINDOWS = 120;
  localparam int  OPERATING_CHANGE_CAP       = 1024;
  localparam int  OPERATING_WINDOW_GAP       = 1000;
  localparam real OPERATING_SWEEP_OFFSET     = 0.15;
  localparam real OPERATING_STEP_LEVEL[3]    = '{0.25, 0.10, 0.05};
  localparam int  OPERATING_STEP_WINDOWS[3]  = '{2, 3, 6};

  // Sweep rotations in degrees: 0.3 rad, 1.2 rad, 88 and -92 degrees
  localparam real OPERATING_SWEEP_TURN[4]    = '{17.1887, 68.7549, 88.0, -92.0};

  // Optima 44 to 50 codes from mid-scale and off the code grid
  real operating_far[4][2] = '{'{81.3, 173.4}, '{178.4, 120.3}, '{109.7, 83.6},
                               '{172.3, 175.6}};

  // ---------------------------------------------------------------------------
  // Per-element record since the enable
  // ---------------------------------------------------------------------------
  bit     operating_watch_on;
  bit     operating_band_on;
  bit     operating_adapted     [4];
  bit     operating_identifying [4];
  int     operating_reidents    [4];
  int     operating_track_accepts[4];
  longint operating_track_cycle [4];
  int     operating_last_code   [4][2];
  int     operating_changes     [4][2];
  int     operating_change_at   [4][2][OPERATING_CHANGE_CAP];
  real    operating_optimum     [4][2];
  real    operating_band_worst  [4][2];

  function automatic void operating_clear();
    for (int e = 0; e < 4; e++) begin
      operating_adapted[e]       = 1'b0;
      operating_identifying[e]   = 1'b0;
      operating_reidents[e]      = 0;
      operating_track_accepts[e] = -1;
      operating_track_cycle[e]   = -1;
      for (int axis = 0; axis < 2; axis++) begin
        operating_last_code[e][axis]  = int'(RESET_START_CODE);
        operating_changes[e][axis]    = 0;
        operating_optimum[e][axis]    = 0.0;
        operating_band_worst[e][axis] = 0.0;
      end
    end
    operating_watch_on = 1'b0;
    operating_band_on  = 1'b0;
  endfunction

  function automatic int operating_code(input int elem, input int axis);
    return axis == 0 ? int'(dac_i[elem]) : int'(dac_q[elem]);
  endfunction

  // Mode transitions, and code changes indexed by the accepted windows since
  // the element's own TRACK entry
  always @(posedge clk) begin
    if (operating_watch_on) begin
      for (int e = 0; e < ELEMENTS; e++) begin
        int mode;
        int accepts;

        mode    = nsd_loop_pkg::loop_mode[e];
        accepts = int'(nsd_elem_pkg::elem_accepts[e]);
        if (mode == int'(MODE_IDENTIFY) && operating_adapted[e] && !operating_identifying[e])
          operating_reidents[e]++;
        operating_identifying[e] = mode == int'(MODE_IDENTIFY);
        if (mode == int'(MODE_ADAPT) || mode == int'(MODE_TRACK)) operating_adapted[e] = 1'b1;
        if (mode == int'(MODE_TRACK) && operating_track_accepts[e] < 0) begin
          operating_track_accepts[e] = accepts;
          operating_track_cycle[e]   = cycle;
        end

        for (int axis = 0; axis < 2; axis++) begin
          int  code;
          real distance;

          code = operating_code(e, axis);
          if (code != operating_last_code[e][axis]) begin
            if (operating_track_accepts[e] >= 0 &&
                operating_changes[e][axis] < OPERATING_CHANGE_CAP) begin
              operating_change_at[e][axis][operating_changes[e][axis]] =
                  accepts - operating_track_accepts[e];
              operating_changes[e][axis]++;
            end
            operating_last_code[e][axis] = code;
          end
          if (operating_band_on && operating_track_accepts[e] >= 0) begin
            distance = real'(code) - operating_optimum[e][axis];
            if (distance < 0.0) distance = -distance;
            if (distance > operating_band_worst[e][axis])
              operating_band_worst[e][axis] = distance;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // The plant's least-squares optimum of every element, before any code moves
  function automatic void operating_take_optima();
    for (int e = 0; e < ELEMENTS; e++) begin
      operating_optimum[e][0] = nsd_plant_get(e, "lsq_opt_i");
      operating_optimum[e][1] = nsd_plant_get(e, "lsq_opt_q");
      $display("%s: element %0d least-squares optimum %.2f %.2f, slope %.3f %.3f / %.3f %.3f r3 LSB per code",
               test_name, e, operating_optimum[e][0], operating_optimum[e][1],
               nsd_plant_get(e, "lsq_j00"), nsd_plant_get(e, "lsq_j01"),
               nsd_plant_get(e, "lsq_j10"), nsd_plant_get(e, "lsq_j11"));
    end
  endfunction

  // Window size and boundary loads are all that the scenarios change
  task automatic operating_start(input int log2n);
    operating_clear();
    loop_cfg(log2n);
    loop_strobe_on = 1'b1;
    operating_take_optima();
    operating_watch_on = 1'b1;
    start_engine();
  endtask

  function automatic bit operating_all_tracked();
    for (int e = 0; e < ELEMENTS; e++) if (operating_track_accepts[e] < 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit operating_any_parked();
    for (int e = 0; e < ELEMENTS; e++)
      if (nsd_loop_pkg::loop_mode[e] == int'(MODE_PARKED)) return 1'b1;
    return 1'b0;
  endfunction

  task automatic operating_wait_track(input longint limit);
    longint stop;

    stop = cycle + limit;
    while (!operating_all_tracked() && !operating_any_parked() && cycle < stop && !test_failed)
      @(posedge clk);
    for (int e = 0; e < ELEMENTS; e++)
      if (operating_track_accepts[e] < 0)
        fail($sformatf("element %0d never reached TRACK (mode %0d, %0d rollbacks, %0d parks)", e,
                       nsd_loop_pkg::loop_mode[e], nsd_loop_pkg::loop_rollbacks[e],
                       nsd_loop_pkg::loop_parks[e]));
  endtask

  function automatic int operating_tracked_accepts(input int elem);
    if (operating_track_accepts[elem] < 0) return 0;
    return int'(nsd_elem_pkg::elem_accepts[elem]) - operating_track_accepts[elem];
  endfunction

  task automatic operating_wait_accepts(input int count, input longint limit);
    longint stop;
    bit     done;

    stop = cycle + limit;
    done = 1'b0;
    while (!done && cycle < stop && !test_failed) begin
      @(posedge clk);
      done = 1'b1;
      for (int e = 0; e < ELEMENTS; e++) if (operating_tracked_accepts(e) < count) done = 1'b0;
    end
    for (int e = 0; e < ELEMENTS; e++)
      if (operating_tracked_accepts(e) < count)
        fail($sformatf("element %0d had %0d of %0d accepted windows after TRACK within %0d cycles",
                       e, operating_tracked_accepts(e), count, limit));
  endtask

  // Changes up to accepted window span, and the closest two of them
  function automatic void operating_spacing(input int elem, input int axis, input int span,
                                            output int changes, output int closest);
    int previous;

    changes  = 0;
    closest  = -1;
    previous = -1;
    for (int i = 0; i < operating_changes[elem][axis]; i++) begin
      int at = operating_change_at[elem][axis][i];
      if (at > span) break;
      if (previous >= 0 && (closest < 0 || at - previous < closest)) closest = at - previous;
      previous = at;
      changes++;
    end
  endfunction

  function automatic void operating_expect_quiet(input int elem);
    expect_true(nsd_loop_pkg::loop_rollbacks[elem] == 0, $sformatf(
                "element %0d rolled back %0d times, last by trip cause %0d", elem,
                nsd_loop_pkg::loop_rollbacks[elem], nsd_loop_pkg::loop_last_trip_cause[elem]));
    expect_true(nsd_loop_pkg::loop_parks[elem] == 0, $sformatf("element %0d parked", elem));
    expect_true(operating_reidents[elem] == 0, $sformatf(
                "element %0d identified again %0d times", elem, operating_reidents[elem]));
  endfunction

  // Slope-one estimate that the defence tests use: code minus r3 in LSB,
  // over the solves within 3 codes of the present codes
  function automatic int operating_slope_one(input int elem, input real lsb, output real estimate[2]);
    int count;

    estimate = '{0.0, 0.0};
    count    = 0;
    foreach (nsd_loop_pkg::loop_results[i]) begin
      nsd_loop_pkg::loop_result_t result;
      result = nsd_loop_pkg::loop_results[i];
      if (result.elem != elem || result.status != int'(RES_OK)) continue;
      if (result.code_i - int'(dac_i[elem]) > 3 || int'(dac_i[elem]) - result.code_i > 3 ||
          result.code_q - int'(dac_q[elem]) > 3 || int'(dac_q[elem]) - result.code_q > 3)
        continue;
      estimate[0] += real'(result.code_i) - result.r3_exact_re / lsb;
      estimate[1] += real'(result.code_q) - result.r3_exact_im / lsb;
      count++;
    end
    if (count != 0) estimate = '{estimate[0] / count, estimate[1] / count};
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Stability after convergence
  // ---------------------------------------------------------------------------
  task automatic test_operating_stable(input int log2n);
    longint limit;
    int     worst_changes;

    void'(nsd_plant_set("snr_db", 35.0));
    operating_start(log2n);

    limit = longint'(OPERATING_TRACK_WINDOWS) * ELEMENTS * (window_cycles() + OPERATING_WINDOW_GAP);
    operating_wait_track(limit);
    if (!test_failed) begin
      limit = longint'(OPERATING_STABLE_WINDOWS) * ELEMENTS * 2 *
              (window_cycles() + OPERATING_WINDOW_GAP);
      operating_wait_accepts(OPERATING_STABLE_WINDOWS, limit);
    end
    loop_strobe_on = 1'b0;

    worst_changes = 0;
    for (int e = 0; e < ELEMENTS; e++) begin
      int changes[2];
      int closest[2];

      for (int axis = 0; axis < 2; axis++)
        operating_spacing(e, axis, OPERATING_STABLE_WINDOWS, changes[axis], closest[axis]);
      $display("%s: element %0d TRACK at cycle %0d, %0d accepted windows since, code changes in the first %0d: I %0d (closest %0d apart), Q %0d (closest %0d apart), codes %0d %0d, optimum %.2f %.2f, %0d rollbacks, %0d parks, %0d identifications after ADAPT",
               test_name, e, operating_track_cycle[e], operating_tracked_accepts(e),
               OPERATING_STABLE_WINDOWS, changes[0], closest[0], changes[1], closest[1], dac_i[e],
               dac_q[e], operating_optimum[e][0], operating_optimum[e][1],
               nsd_loop_pkg::loop_rollbacks[e], nsd_loop_pkg::loop_parks[e],
               operating_reidents[e]);
      operating_expect_quiet(e);
      expect_true(nsd_loop_pkg::loop_mode[e] == int'(MODE_TRACK), $sformatf(
                  "element %0d ended in mode %0d", e, nsd_loop_pkg::loop_mode[e]));
      for (int axis = 0; axis < 2; axis++) begin
        if (changes[axis] > worst_changes) worst_changes = changes[axis];
        if (closest[axis] >= 0 && closest[axis] < OPERATING_STABLE_SPAN)
          fail($sformatf("element %0d axis %0d changed code twice within %0d accepted windows",
                         e, axis, closest[axis]));
      end
    end
    $display("%s: N = %0d, at most %0d code changes on one axis in %0d accepted windows, %0d cycles",
             test_name, 1 << log2n, worst_changes, OPERATING_STABLE_WINDOWS, cycle);
    if (ELEMENTS == 1) loop_summary(test_name);
    else elem_report(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // Convergence from mid-scale at 16,384 pairs
  // ---------------------------------------------------------------------------
  // b3 is moved until the least-squares optimum lands on the target. The
  // optimum moves about 1.1 to 1.3 codes per code of -b3, so the correction
  // converges by a factor of about 0.2 a pass. With the DAC axes turned, the
  // correction is turned with them.
  function automatic void operating_place(input int elem, input real target[2],
                                          input real rotation = 0.0);
    real turn_cos;
    real turn_sin;

    turn_cos = $cos(rotation * 3.14159265358979 / 180.0);
    turn_sin = $sin(rotation * 3.14159265358979 / 180.0);
    for (int pass = 0; pass < 6; pass++) begin
      real error_re;
      real error_im;
      real b3_re;
      real b3_im;
      error_re = (nsd_plant_get(elem, "lsq_opt_i") - target[0]) * LOOP_A3_LSB;
      error_im = (nsd_plant_get(elem, "lsq_opt_q") - target[1]) * LOOP_A3_LSB;
      b3_re = nsd_plant_get(elem, "b3_re") + error_re * turn_cos - error_im * turn_sin;
      b3_im = nsd_plant_get(elem, "b3_im") + error_re * turn_sin + error_im * turn_cos;
      void'(nsd_plant_set_elem(elem, "b3_re", b3_re));
      void'(nsd_plant_set_elem(elem, "b3_im", b3_im));
    end
  endfunction

  // Codes at every load from ADAPT entry, with the updates taken until then
  int operating_history_count[4];
  int operating_history      [4][OPERATING_HISTORY][3];
  int operating_first_result [4];

  task automatic operating_converge_watch(input int elem, input longint limit);
    int     first;
    longint stop;

    operating_history_count[elem] = 0;
    stop = cycle + limit;
    while (nsd_loop_pkg::loop_mode[elem] != int'(MODE_ADAPT) &&
           nsd_loop_pkg::loop_mode[elem] != int'(MODE_TRACK) && cycle < stop && !test_failed)
      @(posedge clk);
    if (nsd_loop_pkg::loop_mode[elem] != int'(MODE_ADAPT) &&
        nsd_loop_pkg::loop_mode[elem] != int'(MODE_TRACK)) begin
      fail($sformatf("element %0d never left identification within %0d cycles", elem, limit));
      return;
    end

    first = int'(nsd_elem_pkg::elem_updates[elem]);
    operating_first_result[elem] = nsd_loop_pkg::loop_results.size();
    operating_history[elem][0] = '{0, int'(dac_i[elem]), int'(dac_q[elem])};
    operating_history_count[elem] = 1;
    while (int'(nsd_elem_pkg::elem_updates[elem]) - first < OPERATING_UPDATE_WATCH &&
           cycle < stop && !test_failed) begin
      @(posedge clk);
      if (dac_load[elem] && operating_history_count[elem] < OPERATING_HISTORY) begin
        operating_history[elem][operating_history_count[elem]] =
            '{int'(nsd_elem_pkg::elem_updates[elem]) - first, int'(dac_i[elem]), int'(dac_q[elem])};
        operating_history_count[elem]++;
      end
    end
    if (int'(nsd_elem_pkg::elem_updates[elem]) - first < OPERATING_UPDATE_WATCH)
      fail($sformatf("element %0d took %0d updates within %0d cycles", elem,
                     int'(nsd_elem_pkg::elem_updates[elem]) - first, limit));
  endtask

  // Optimum seen by the element itself, for comparison: its exact solves
  // within 3 codes of the final codes, moved to r3 = 0 through the plant's
  // slope there. It carries the noise of those windows, so the judgement
  // uses the noise-free optimum of the plant.
  function automatic int operating_own_optimum(input int elem, output real optimum[2]);
    real jac[4];
    real det;
    int  count;

    jac[0] = nsd_plant_get(elem, "lsq_j00");
    jac[1] = nsd_plant_get(elem, "lsq_j01");
    jac[2] = nsd_plant_get(elem, "lsq_j10");
    jac[3] = nsd_plant_get(elem, "lsq_j11");
    det    = jac[0] * jac[3] - jac[1] * jac[2];
    optimum = '{0.0, 0.0};
    count   = 0;
    for (int i = operating_first_result[elem]; i < nsd_loop_pkg::loop_results.size(); i++) begin
      nsd_loop_pkg::loop_result_t result;
      real r3_re;
      real r3_im;
      result = nsd_loop_pkg::loop_results[i];
      if (result.elem != elem || result.status != int'(RES_OK)) continue;
      if (result.code_i - int'(dac_i[elem]) > 3 || int'(dac_i[elem]) - result.code_i > 3 ||
          result.code_q - int'(dac_q[elem]) > 3 || int'(dac_q[elem]) - result.code_q > 3)
        continue;
      r3_re = result.r3_exact_re / LOOP_A3_LSB;
      r3_im = result.r3_exact_im / LOOP_A3_LSB;
      optimum[0] += real'(result.code_i) - (jac[3] * r3_re - jac[1] * r3_im) / det;
      optimum[1] += real'(result.code_q) - (jac[0] * r3_im - jac[2] * r3_re) / det;
      count++;
    end
    if (count != 0) optimum = '{optimum[0] / count, optimum[1] / count};
    return count;
  endfunction

  function automatic int operating_updates_to(input int elem, input real optimum[2]);
    for (int i = 0; i < operating_history_count[elem]; i++) begin
      real dist_i;
      real dist_q;
      dist_i = real'(operating_history[elem][i][1]) - optimum[0];
      dist_q = real'(operating_history[elem][i][2]) - optimum[1];
      if (dist_i <= OPERATING_FLOOR && dist_i >= -OPERATING_FLOOR && dist_q <= OPERATING_FLOOR &&
          dist_q >= -OPERATING_FLOOR)
        return operating_history[elem][i][0];
    end
    return -1;
  endfunction

  // Bursts of two windows with gaps of 1,000 to 3,000 cycles, for the sweep
  bit operating_bursts_on;
  bit operating_bursts_busy;

  task automatic operating_bursts();
    int unsigned verdicts;

    operating_bursts_busy = 1'b1;
    while (operating_bursts_on) begin
      verdicts = obs_verdicts;
      while (operating_bursts_on && obs_verdicts < verdicts + 2) @(posedge clk);
      if (!operating_bursts_on) break;
      set_tx(1'b0);
      cycles(int'(nsd_random_range(3000, 1000)));
      set_tx(1'b1);
    end
    operating_bursts_busy = 1'b0;
  endtask

  task automatic test_operating_converge(input real rotation, input bit swap, input bit far,
                                         input bit sweep = 1'b0);
    int     updates[4];
    int     own_updates;
    int     count;
    int     worst;
    int     worst_elem;
    real    own[2];
    longint limit;

    void'(nsd_plant_set("snr_db", 35.0));
    void'(nsd_plant_set("rotation_deg", rotation));
    void'(nsd_plant_set("swap_axes", real'(swap)));
    if (sweep) begin
      for (int e = 0; e < ELEMENTS; e++) begin
        real target[2];
        for (int axis = 0; axis < 2; axis++) begin
          real distance;
          distance = real'(nsd_random_range(49, 44)) +
                     (nsd_random_range(1, 0) != 0 ? OPERATING_SWEEP_OFFSET :
                                                    1.0 - OPERATING_SWEEP_OFFSET);
          target[axis] = nsd_random_range(1, 0) != 0 ? 128.0 + distance : 128.0 - distance;
        end
        operating_place(e, target, rotation);
      end
    end else if (far) begin
      for (int e = 0; e < ELEMENTS; e++) operating_place(e, operating_far[e]);
    end
    operating_start(14);

    limit = longint'(OPERATING_CONVERGE_WINDOWS) * ELEMENTS *
            (window_cycles() + OPERATING_WINDOW_GAP);
    if (sweep) limit = 2 * limit;
    operating_bursts_on = sweep;
    if (sweep) begin
      fork
        operating_bursts();
      join_none
    end
    fork
      operating_converge_watch(0, limit);
      if (ELEMENTS == 4) operating_converge_watch(1, limit);
      if (ELEMENTS == 4) operating_converge_watch(2, limit);
      if (ELEMENTS == 4) operating_converge_watch(3, limit);
    join
    operating_bursts_on = 1'b0;
    wait (!operating_bursts_busy);
    loop_strobe_on = 1'b0;

    worst      = 0;
    worst_elem = 0;
    for (int e = 0; e < ELEMENTS; e++) begin
      count       = operating_own_optimum(e, own);
      updates[e]  = operating_updates_to(e, operating_optimum[e]);
      own_updates = operating_updates_to(e, own);
      $display("%s: element %0d optimum %.2f %.2f (%.1f %.1f codes from mid-scale), codes %0d %0d, %0d updates to the half-LSB floor (target %0d); optimum over its own %0d windows near the end %.2f %.2f, %0d updates to that",
               test_name, e, operating_optimum[e][0], operating_optimum[e][1],
               operating_optimum[e][0] - 128.0, operating_optimum[e][1] - 128.0, dac_i[e],
               dac_q[e], updates[e], OPERATING_UPDATE_TARGET, count, own[0], own[1],
               own_updates);
      if (count < 4) fail($sformatf("element %0d: only %0d windows near its final codes", e, count));
      if (updates[e] < 0) begin
        fail($sformatf("element %0d not at the half-LSB floor within %0d updates", e,
                       OPERATING_UPDATE_WATCH));
        worst      = OPERATING_UPDATE_WATCH + 1;
        worst_elem = e;
      end else if (updates[e] > worst && worst <= OPERATING_UPDATE_WATCH) begin
        worst      = updates[e];
        worst_elem = e;
      end
      operating_expect_quiet(e);
    end
    $display("%s: rotation %.0f degrees%s, worst element %0d with %0d updates (target %0d), seed %0d, %0d cycles",
             test_name, rotation, swap ? ", axes swapped" : "", worst_elem, worst,
             OPERATING_UPDATE_TARGET, seed, cycle);
    expect_true(worst <= OPERATING_UPDATE_TARGET, $sformatf(
                "element %0d took %0d updates to the floor, target %0d", worst_elem, worst,
                OPERATING_UPDATE_TARGET));
    if (ELEMENTS == 1) loop_summary(test_name);
    else elem_report(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // Accuracy of every solved window at the stimulus level of the list
  // ---------------------------------------------------------------------------
  // The smallest supported a3 per code makes 1/8 LSB-equivalent tightest. The
  // sequence number keys the pair file, so fewer than 256 windows may open.
  task automatic test_operating_accuracy(input int log2n, input int windows);
    string  pair_path;
    string  result_path;
    string  command;
    int     result_file;
    int     solved;
    int     scanned;
    int     rc;
    longint stop;

    pair_path   = "operating_pairs.txt";
    result_path = "operating_results.txt";
    void'(nsd_plant_set("a3_lsb", OPERATING_ACCURACY_A3));
    operating_clear();
    loop_cfg(log2n);
    loop_strobe_on = 1'b1;
    nsd_loop_pkg::loop_pair_file = $fopen(pair_path, "w");
    start_engine();

    stop    = cycle + longint'(windows) * 8 * (window_cycles() + OPERATING_WINDOW_GAP);
    solved  = 0;
    scanned = 0;
    while (solved < windows && cycle < stop && obs_verdicts < OPERATING_SEQ_LIMIT - 8) begin
      @(posedge clk);
      while (scanned < nsd_loop_pkg::loop_results.size()) begin
        if (nsd_loop_pkg::loop_results[scanned].status == int'(RES_OK)) solved++;
        scanned++;
      end
    end
    loop_strobe_on = 1'b0;
    set_tx(1'b0);
    cycles(1000);
    $fclose(nsd_loop_pkg::loop_pair_file);
    nsd_loop_pkg::loop_pair_file = 0;
    expect_true(obs_verdicts < OPERATING_SEQ_LIMIT, $sformatf(
                "%0d windows opened, so sequence numbers repeat in the pair file", obs_verdicts));

    result_file = $fopen(result_path, "w");
    solved = 0;
    foreach (nsd_loop_pkg::loop_results[i]) begin
      if (nsd_loop_pkg::loop_results[i].status != int'(RES_OK)) continue;
      $fdisplay(result_file, "%0d %0d %0d %0d", nsd_loop_pkg::loop_results[i].seq,
                nsd_loop_pkg::loop_results[i].r3_re, nsd_loop_pkg::loop_results[i].r3_im,
                nsd_loop_pkg::loop_results[i].rho2);
      solved++;
    end
    $fclose(result_file);
    $display("%s: N = %0d, %0d windows, %0d accepted, %0d solved of %0d wanted", test_name,
             1 << log2n, obs_verdicts, obs_accepts, solved, windows);
    if (solved < windows) begin
      fail($sformatf("%0d of %0d windows solved", solved, windows));
      return;
    end

    command = $sformatf("python3 %s/dv/model/ls_ref.py %s --results %s --lsb %f --tolerance %f --name %s_%s",
                        loop_repo, pair_path, result_path, OPERATING_ACCURACY_A3,
                        OPERATING_ACCURACY_LSB, test_name, build_name);
    rc = $system({command, " > operating_reference.txt 2>&1"});
    void'($system("grep -v '^TEST' operating_reference.txt"));
    if (rc != 0) fail("r3 differs from the double-precision reference, see operating_reference.txt");
    if (ELEMENTS == 1) loop_summary(test_name);
    else elem_report(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // Accuracy as the level steps down through 0.25, 0.10 and 0.05 of full scale
  // ---------------------------------------------------------------------------
  // The level changes just after a result, so the window then open mixes two
  // levels and the one after it is the first of its level. Neither is
  // compared. The power and occupancy limits are off so that the weak windows
  // are solved.
  task automatic test_operating_accuracy_steps(input int log2n);
    string  pair_path;
    string  command;
    int     result_file[3];
    int     level;
    int     solved;
    int     scanned;
    int     skip_to;
    int     rc;
    longint stop;

    pair_path = "operating_pairs.txt";
    void'(nsd_plant_set("a3_lsb", OPERATING_ACCURACY_A3));
    cfg.pwr_min = '0;
    cfg.occ_min = '0;
    operating_clear();
    loop_cfg(log2n);
    loop_strobe_on = 1'b1;
    nsd_loop_pkg::loop_pair_file = $fopen(pair_path, "w");
    for (int index = 0; index < 3; index++)
      result_file[index] = $fopen($sformatf("operating_results_%0d.txt", index), "w");
    start_engine();

    // Eight window times for each of the 11 judged and 4 skipped windows, and one spare
    stop    = cycle + 16 * 8 * longint'(window_cycles() + OPERATING_WINDOW_GAP);
    level   = 0;
    solved  = 0;
    scanned = 0;
    skip_to = -1;
    while (level < 3 && cycle < stop && obs_verdicts < OPERATING_SEQ_LIMIT - 8) begin
      @(posedge clk);
      while (scanned < nsd_loop_pkg::loop_results.size() && level < 3) begin
        nsd_loop_pkg::loop_result_t result;
        result = nsd_loop_pkg::loop_results[scanned];
        scanned++;
        if (result.status != int'(RES_OK) || result.seq <= skip_to) continue;
        $fdisplay(result_file[level], "%0d %0d %0d %0d", result.seq, result.r3_re, result.r3_im,
                  result.rho2);
        $display("%s: window %0d at %.2f of full scale, phi scale %0d", test_name, result.seq,
                 OPERATING_STEP_LEVEL[level], result.phi_shift);
        solved++;
        if (solved == OPERATING_STEP_WINDOWS[level]) begin
          level++;
          solved = 0;
          if (level < 3) begin
            void'(nsd_plant_set("x_gain", OPERATING_STEP_LEVEL[level] / OPERATING_STEP_LEVEL[0]));
            skip_to = result.seq + 2;
          end
        end
      end
    end
    loop_strobe_on = 1'b0;
    set_tx(1'b0);
    cycles(1000);
    $fclose(nsd_loop_pkg::loop_pair_file);
    nsd_loop_pkg::loop_pair_file = 0;
    for (int index = 0; index < 3; index++) $fclose(result_file[index]);
    expect_true(obs_verdicts < OPERATING_SEQ_LIMIT, $sformatf(
                "%0d windows opened, so sequence numbers repeat in the pair file", obs_verdicts));
    $display("%s: N = %0d, %0d windows, %0d accepted", test_name, 1 << log2n, obs_verdicts,
             obs_accepts);
    if (level < 3) begin
      fail($sformatf("%0d of %0d windows solved at %.2f of full scale", solved,
                     OPERATING_STEP_WINDOWS[level], OPERATING_STEP_LEVEL[level]));
      return;
    end

    for (int index = 0; index < 3; index++) begin
      command = $sformatf("python3 %s/dv/model/ls_ref.py %s --results operating_results_%0d.txt --lsb %f --tolerance %f --name \"%s_%s at %.2f of full scale\"",
                          loop_repo, pair_path, index, OPERATING_ACCURACY_A3,
                          OPERATING_ACCURACY_LSB, test_name, build_name,
                          OPERATING_STEP_LEVEL[index]);
      rc = $system({command, $sformatf(" > operating_reference_%0d.txt 2>&1", index)});
      void'($system($sformatf("grep -v '^TEST' operating_reference_%0d.txt", index)));
      if (rc != 0)
        fail($sformatf("r3 at %.2f of full scale differs from the double-precision reference",
                       OPERATING_STEP_LEVEL[index]));
    end
    loop_summary(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // Codes held within one LSB of the optimum in TRACK
  // ---------------------------------------------------------------------------
  // At -9 dBFS the element with b3 = -0.08 + 0.035j needs a3 near 63 codes, and
  // the fifth- and seventh-order part of the cascade then scatters r3 of a
  // 1,024-pair window by about 2.8 LSB rms on I without any noise. Every code
  // that the element holds in TRACK must stay within one LSB of the
  // least-squares optimum on both axes.
  task automatic test_operating_track_band();
    longint limit;
    real    estimate[2];
    int     count;

    void'(nsd_plant_set("snr_db", 35.0));
    if (ELEMENTS == 1) begin
      void'(nsd_plant_set_elem(0, "b3_re", -0.08));
      void'(nsd_plant_set_elem(0, "b3_im", 0.035));
    end
    operating_start(10);
    operating_band_on = 1'b1;

    limit = longint'(OPERATING_TRACK_WINDOWS) * ELEMENTS * (window_cycles() + OPERATING_WINDOW_GAP);
    operating_wait_track(limit);
    if (!test_failed) begin
      limit = longint'(OPERATING_BAND_WINDOWS) * ELEMENTS * 2 *
              (window_cycles() + OPERATING_WINDOW_GAP);
      operating_wait_accepts(OPERATING_BAND_WINDOWS, limit);
    end
    loop_strobe_on = 1'b0;

    for (int e = 0; e < ELEMENTS; e++) begin
      count = operating_slope_one(e, LOOP_A3_LSB, estimate);
      $display("%s: element %0d optimum %.2f %.2f, codes %0d %0d, farthest code in TRACK %.2f %.2f LSB (limit %.1f), %0d and %0d code changes in %0d accepted windows, slope-one estimate %.2f %.2f from %0d windows",
               test_name, e, operating_optimum[e][0], operating_optimum[e][1], dac_i[e], dac_q[e],
               operating_band_worst[e][0], operating_band_worst[e][1], OPERATING_CODE_BAND,
               operating_changes[e][0], operating_changes[e][1], operating_tracked_accepts(e),
               estimate[0], estimate[1], count);
      operating_expect_quiet(e);
      expect_true(operating_band_worst[e][0] <= OPERATING_CODE_BAND &&
                  operating_band_worst[e][1] <= OPERATING_CODE_BAND, $sformatf(
                  "element %0d held a code %.2f %.2f LSB from its optimum in TRACK", e,
                  operating_band_worst[e][0], operating_band_worst[e][1]));
    end
    $display("%s: %0d cycles", test_name, cycle);
    if (ELEMENTS == 1) loop_summary(test_name);
    else elem_report(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // Tests by name
  // ---------------------------------------------------------------------------
  // A list entry adds _s<seed>, _m<level> or _fs<level> to the test name
  function automatic bit operating_variant(input string suffix);
    int first;

    if (suffix.len() >= 2 && suffix.substr(0, 1) == "fs") first = 2;
    else if (suffix.len() >= 1 && (suffix.getc(0) == "s" || suffix.getc(0) == "m")) first = 1;
    else return 1'b0;
    if (suffix.len() == first) return 1'b0;
    for (int i = first; i < suffix.len(); i++)
      if (suffix.getc(i) < "0" || suffix.getc(i) > "9") return 1'b0;
    return 1'b1;
  endfunction

  function automatic string operating_base(input string name);
    string base;
    int    cut;

    base = name;
    forever begin
      cut = -1;
      for (int i = base.len() - 1; i > 0; i--) begin
        if (base.getc(i) == "_") begin
          cut = i;
          break;
        end
      end
      if (cut < 0 || !operating_variant(base.substr(cut + 1, base.len() - 1))) break;
      base = base.substr(0, cut - 1);
    end
    return base;
  endfunction

  task automatic run_operating_test(input string name, output bit known);
    known = 1'b1;
    case (operating_base(name))
      "operating_stable_1k":         test_operating_stable(10);
      "operating_stable_16k":        test_operating_stable(14);
      "operating_converge_16k":      test_operating_converge(0.0, 1'b0, 1'b0);
      "operating_converge_16k_far":  test_operating_converge(0.0, 1'b0, 1'b1);
      "operating_converge_16k_r88":  test_operating_converge(88.0, 1'b0, 1'b0);
      "operating_converge_16k_rm92": test_operating_converge(-92.0, 1'b0, 1'b0);
      "operating_converge_16k_swap": test_operating_converge(88.0, 1'b1, 1'b0);
      "operating_converge_16k_sweep": begin
        nsd_random_seed(seed);
        test_operating_converge(OPERATING_SWEEP_TURN[nsd_random_range(3, 0)], 1'b0, 1'b0,
                                1'b1);
      end
      "operating_accuracy_4k":       test_operating_accuracy(12, ELEMENTS == 1 ? 24 : 40);
      "operating_accuracy_64k":      test_operating_accuracy(16, ELEMENTS == 1 ? 6 : 20);
      "operating_accuracy_64k_steps": test_operating_accuracy_steps(16);
      "operating_track_band_1k":     test_operating_track_band();
      default:                       run_track_test(name, known);
    endcase
  endtask

  `include "nsd_tests_track.svh"
