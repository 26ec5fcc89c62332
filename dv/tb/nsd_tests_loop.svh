// =============================================================================
// nsd_tests_loop.svh
// Closed-loop tests of estimation and update
// =============================================================================

  // ---------------------------------------------------------------------------
  // Loop test settings
  // ---------------------------------------------------------------------------
  localparam int  LOOP_UPDATE_TARGET  = 10;
  localparam int  LOOP_STABLE_WINDOWS = 64;
  localparam real LOOP_ACCURACY_LSB   = 0.125;
  localparam real LOOP_A3_LSB         = 1.0 / 512.0;

  string loop_repo;

  // Loads go out on a commanded boundary whenever one is pending
  bit loop_strobe_on;

  initial begin
    loop_strobe_on = 1'b0;
    forever begin
      @(posedge clk);
      if (loop_strobe_on && |nsd_loop_pkg::loop_load_pending && !load_strobe) begin
        #1 load_strobe = 1'b1;
        @(posedge clk);
        #1 load_strobe = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic void loop_cfg(input int log2n);
    cfg.win_log2         = LOG2N_W'(log2n);
    cfg.boundary_load_en = 1'b1;
    cfg.tx_delay         = 6'd4;
  endfunction

  function automatic real plant_value(input int elem, input string name);
    return nsd_plant_get(elem, name);
  endfunction

  task automatic wait_mode(input int elem, input mode_e mode, input longint limit);
    longint stop;

    stop = cycle + limit;
    while (nsd_loop_pkg::loop_mode[elem] != int'(mode) && cycle < stop) @(posedge clk);
    if (nsd_loop_pkg::loop_mode[elem] != int'(mode))
      fail($sformatf("element %0d not in %s after %0d cycles", elem, mode.name(), limit));
  endtask

  task automatic wait_step(input int elem, input int step, input longint limit);
    longint stop;

    stop = cycle + limit;
    while (nsd_loop_pkg::loop_ident_step[elem] != step && cycle < stop) @(posedge clk);
    if (nsd_loop_pkg::loop_ident_step[elem] != step)
      fail($sformatf("element %0d never at identification step %0d", elem, step));
  endtask

  task automatic set_freeze(input bit value);
    cfg.freeze = value;
    reg_write(REG_CTRL, ctrl_word());
  endtask

  function automatic void loop_summary(input string name);
    $display("%s: %0d window results, %0d job results, %0d updates, %0d saves, %0d rollbacks, %0d parks, hold entries %0d, worst hold %0d of %0d, %0d cycles",
             name, nsd_loop_pkg::loop_window_results, nsd_loop_pkg::loop_job_results,
             nsd_loop_pkg::loop_updates, nsd_loop_pkg::loop_saves[0],
             nsd_loop_pkg::loop_rollbacks[0], nsd_loop_pkg::loop_parks[0],
             nsd_loop_pkg::loop_hold_entries, nsd_loop_pkg::loop_hold_worst,
             nsd_loop_pkg::loop_hold_bound, cycle);
    if (nsd_loop_pkg::loop_mismatches != 0)
      fail($sformatf("%0d loop checker mismatches", nsd_loop_pkg::loop_mismatches));
  endfunction

  // r3 per DAC code of the plant, as complex columns for the I and Q codes
  real loop_rotation;
  bit  loop_swap;

  function automatic void plant_columns(output real col_i[2], output real col_q[2]);
    real lsb;
    real angle;

    lsb   = LOOP_A3_LSB;
    angle = loop_rotation * 3.14159265358979 / 180.0;
    col_i = '{lsb * $cos(angle), lsb * $sin(angle)};
    col_q = '{-lsb * $sin(angle), lsb * $cos(angle)};
    if (loop_swap) begin
      real column[2];
      column = col_i;
      col_i  = col_q;
      col_q  = column;
    end
  endfunction

  // Codes of the unquantized optimum of the cubic fit, averaged over the exact
  // solves of the windows measured within 3 codes of the final codes
  function automatic int fit_optimum(input int elem, input int first, output real optimum[2]);
    real col_i[2];
    real col_q[2];
    real det;
    int  count;

    plant_columns(col_i, col_q);
    det = col_i[0] * col_q[1] - col_q[0] * col_i[1];
    optimum = '{0.0, 0.0};
    count = 0;
    for (int i = first; i < nsd_loop_pkg::loop_results.size(); i++) begin
      nsd_loop_pkg::loop_result_t result;
      real dist_i;
      real dist_q;
      result = nsd_loop_pkg::loop_results[i];
      if (result.elem != elem || result.status != int'(RES_OK)) continue;
      if (result.code_i - int'(dac_i[elem]) > 3 || int'(dac_i[elem]) - result.code_i > 3 ||
          result.code_q - int'(dac_q[elem]) > 3 || int'(dac_q[elem]) - result.code_q > 3)
        continue;
      dist_i = (col_q[1] * result.r3_exact_re - col_q[0] * result.r3_exact_im) / det;
      dist_q = (col_i[0] * result.r3_exact_im - col_i[1] * result.r3_exact_re) / det;
      optimum[0] += real'(result.code_i) - dist_i;
      optimum[1] += real'(result.code_q) - dist_q;
      count++;
    end
    if (count != 0) optimum = '{optimum[0] / count, optimum[1] / count};
    return count;
  endfunction

  // Updates from the end of identification until the DAC codes sit within half
  // a code of the fit's optimum on both axes
  task automatic converge(input int elem, input int window_limit, output int updates,
                          output real optimum[2]);
    int first;
    int results;
    int first_result;
    int count;
    int history[$][3];

    wait_mode(elem, MODE_ADAPT, 80 * window_cycles());
    first        = int'(nsd_loop_pkg::loop_updates);
    results      = int'(nsd_loop_pkg::loop_window_results);
    first_result = nsd_loop_pkg::loop_results.size();
    history.push_back('{0, int'(dac_i[elem]), int'(dac_q[elem])});
    while (int'(nsd_loop_pkg::loop_window_results) - results < window_limit) begin
      @(posedge clk);
      if (dac_load[elem])
        history.push_back('{int'(nsd_loop_pkg::loop_updates) - first, int'(dac_i[elem]),
                            int'(dac_q[elem])});
    end

    count = fit_optimum(elem, first_result, optimum);
    if (count < 4) fail($sformatf("only %0d windows near the final codes", count));
    updates = -1;
    foreach (history[i]) begin
      real dist_i;
      real dist_q;
      dist_i = real'(history[i][1]) - optimum[0];
      dist_q = real'(history[i][2]) - optimum[1];
      if (dist_i <= 0.5 && dist_i >= -0.5 && dist_q <= 0.5 && dist_q >= -0.5) begin
        updates = history[i][0];
        break;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // Convergence from mid-scale at 16,384 pairs and 35 dB
  task automatic test_loop_converge(input int log2n, input real rotation, input bit swap,
                                    input bit check_target);
    int  updates;
    real optimum[2];

    loop_rotation = rotation;
    loop_swap     = swap;
    void'(nsd_plant_set("snr_db", 35.0));
    void'(nsd_plant_set("rotation_deg", rotation));
    void'(nsd_plant_set("swap_axes", real'(swap)));
    loop_cfg(log2n);
    loop_strobe_on = 1'b1;
    start_engine();
    converge(0, 40, updates, optimum);
    $display("%s: fit optimum %.2f %.2f, plant cubic optimum %.2f %.2f, codes %0d %0d, %0d updates to the half-LSB floor (target %0d), %0d rollbacks, %0d parks, %0d cycles",
             test_name, optimum[0], optimum[1], plant_value(0, "opt_i"), plant_value(0, "opt_q"),
             dac_i[0], dac_q[0], updates, LOOP_UPDATE_TARGET, nsd_loop_pkg::loop_rollbacks[0],
             nsd_loop_pkg::loop_parks[0], cycle);
    if (updates < 0) fail("codes never reached the half-LSB floor");
    else if (check_target && updates > LOOP_UPDATE_TARGET)
      fail($sformatf("%0d updates to the floor, target %0d", updates, LOOP_UPDATE_TARGET));
    loop_summary(test_name);
  endtask

  // r3 of every solved window against the double-precision fit of its pairs
  task automatic test_loop_accuracy(input int log2n, input int windows);
    string pair_path;
    string result_path;
    string command;
    int    result_file;
    int    rc;

    pair_path   = "loop_pairs.txt";
    result_path = "loop_results.txt";
    void'(nsd_plant_set("a3_lsb", 1.0 / 2048.0));
    loop_cfg(log2n);
    nsd_loop_pkg::loop_pair_file = $fopen(pair_path, "w");
    write_config();
    set_tx(1'b1);
    wait_verdicts(windows, longint'(windows + 2) * (window_cycles() + 2000));
    cycles(1000);
    $fclose(nsd_loop_pkg::loop_pair_file);
    nsd_loop_pkg::loop_pair_file = 0;

    result_file = $fopen(result_path, "w");
    foreach (nsd_loop_pkg::loop_results[i])
      if (nsd_loop_pkg::loop_results[i].status == int'(RES_OK))
        $fdisplay(result_file, "%0d %0d %0d %0d", nsd_loop_pkg::loop_results[i].seq,
                  nsd_loop_pkg::loop_results[i].r3_re, nsd_loop_pkg::loop_results[i].r3_im,
                  nsd_loop_pkg::loop_results[i].rho2);
    $fclose(result_file);

    command = $sformatf("python3 %s/dv/model/ls_ref.py %s --results %s --lsb %f --tolerance %f --name %s_%s",
                        loop_repo, pair_path, result_path, 1.0 / 2048.0, LOOP_ACCURACY_LSB,
                        test_name, build_name);
    rc = $system({command, " > loop_reference.txt 2>&1"});
    void'($system("grep -v '^TEST' loop_reference.txt"));
    if (rc != 0) fail("r3 differs from the double-precision reference, see loop_reference.txt");
    loop_summary(test_name);
  endtask

  // Optimum beyond a rail: the element tracks at its bound
  task automatic test_loop_rail(input bit high);
    loop_cfg(12);
    if (high) begin
      cfg.code_max_i = 8'd145;
      cfg.code_max_q = 8'd255;
      cfg.code_min_q = 8'd124;
    end else begin
      void'(nsd_plant_set("a3_lsb", 1.0 / 2048.0));
      void'(nsd_plant_set_elem(0, "b3_re", -0.08));
      void'(nsd_plant_set_elem(0, "b3_im", 0.08));
    end
    loop_strobe_on = 1'b1;
    start_engine();
    wait_mode(0, MODE_TRACK, 120 * window_cycles());
    cycles(8 * int'(window_cycles()));
    $display("%s: optimum %.2f %.2f, codes %0d %0d, bounds I %0d..%0d Q %0d..%0d", test_name,
             plant_value(0, "opt_i"), plant_value(0, "opt_q"), dac_i[0], dac_q[0],
             cfg.code_min_i, cfg.code_max_i, cfg.code_min_q, cfg.code_max_q);
    expect_true(nsd_loop_pkg::loop_rollbacks[0] == 0 && nsd_loop_pkg::loop_parks[0] == 0,
                "watchdog tripped with the optimum beyond a bound");
    if (high) begin
      expect_true(dac_i[0] == cfg.code_max_i, "I code not at its upper bound");
      expect_true(dac_q[0] == cfg.code_min_q, "Q code not at its lower bound");
    end else begin
      expect_true(dac_i[0] == 8'd255 && dac_q[0] == 8'd0, "codes not at the rails");
    end
    loop_summary(test_name);
  endtask

  // Fit optimum a fraction of a code above c: at most one change per 64 windows
  // per axis. The plant's b3 is trimmed once in TRACK, because the fit's
  // optimum sits some tenths of a code from the plant's cubic optimum.
  task automatic test_loop_fraction(input real fraction);
    int  changes_i;
    int  changes_q;
    int  results;
    int  first_result;
    real optimum[2];
    real target[2];

    loop_rotation = 0.0;
    loop_swap     = 1'b0;
    target        = '{140.0 + fraction, 120.0 + fraction};
    void'(nsd_plant_set_elem(0, "b3_re", -(target[0] - 128.0) * LOOP_A3_LSB));
    void'(nsd_plant_set_elem(0, "b3_im", -(target[1] - 128.0) * LOOP_A3_LSB));
    void'(nsd_plant_set_elem(0, "b5_re", 0.0));
    void'(nsd_plant_set_elem(0, "b5_im", 0.0));
    loop_cfg(14);
    loop_strobe_on = 1'b1;
    start_engine();
    wait_mode(0, MODE_TRACK, 150 * window_cycles());

    // trim b3 twice so that the fit optimum lands on the target
    for (int trim = 0; trim < 2; trim++) begin
      first_result = nsd_loop_pkg::loop_results.size();
      wait_verdicts(16, 16 * (window_cycles() + 3000));
      void'(fit_optimum(0, first_result, optimum));
      void'(nsd_plant_set_elem(0, "b3_re", plant_value(0, "b3_re") +
                               (optimum[0] - target[0]) * LOOP_A3_LSB));
      void'(nsd_plant_set_elem(0, "b3_im", plant_value(0, "b3_im") +
                               (optimum[1] - target[1]) * LOOP_A3_LSB));
    end
    wait_verdicts(16, 16 * (window_cycles() + 3000));

    changes_i    = int'(nsd_loop_pkg::loop_code_changes[0][0]);
    changes_q    = int'(nsd_loop_pkg::loop_code_changes[0][1]);
    results      = int'(nsd_loop_pkg::loop_window_results);
    first_result = nsd_loop_pkg::loop_results.size();
    wait_verdicts(LOOP_STABLE_WINDOWS, LOOP_STABLE_WINDOWS * (window_cycles() + 3000));
    changes_i = int'(nsd_loop_pkg::loop_code_changes[0][0]) - changes_i;
    changes_q = int'(nsd_loop_pkg::loop_code_changes[0][1]) - changes_q;
    void'(fit_optimum(0, first_result, optimum));
    $display("%s: fit optimum %.2f %.2f (target %.2f %.2f), codes %0d %0d, %0d and %0d changes in %0d windows, mode %0d, %0d rollbacks, %0d cycles",
             test_name, optimum[0], optimum[1], target[0], target[1], dac_i[0], dac_q[0],
             changes_i, changes_q, int'(nsd_loop_pkg::loop_window_results) - results,
             nsd_loop_pkg::loop_mode[0], nsd_loop_pkg::loop_rollbacks[0], cycle);
    expect_true(changes_i <= 1 && changes_q <= 1,
                $sformatf("%0d and %0d code changes in %0d windows", changes_i, changes_q,
                          LOOP_STABLE_WINDOWS));
    expect_true(nsd_loop_pkg::loop_mode[0] == int'(MODE_TRACK), "element left TRACK");
    loop_summary(test_name);
  endtask

  // Freeze at each identification step: the centre is restored and held
  task automatic test_loop_freeze();
    loop_cfg(10);
    cfg.load_guard = 8'd16;
    loop_strobe_on = 1'b1;
    start_engine();
    for (int step = 1; step <= 6; step++) begin
      int centre_i;
      int centre_q;
      wait_step(0, step, 60 * window_cycles());
      centre_i = int'(nsd_loop_pkg::nsd_loop_ctrl_get(0, "centre_i"));
      centre_q = int'(nsd_loop_pkg::nsd_loop_ctrl_get(0, "centre_q"));
      set_freeze(1'b1);
      cycles(3000);
      expect_true(int'(dac_i[0]) == centre_i && int'(dac_q[0]) == centre_q,
                  $sformatf("step %0d: DAC %0d %0d during the freeze, centre %0d %0d", step,
                            dac_i[0], dac_q[0], centre_i, centre_q));
      expect_true(nsd_loop_pkg::loop_mode[0] == int'(MODE_IDENTIFY) ||
                  nsd_loop_pkg::loop_mode[0] == int'(MODE_ADAPT),
                  $sformatf("step %0d: mode %0d during the freeze", step,
                            nsd_loop_pkg::loop_mode[0]));
      set_freeze(1'b0);
      if (nsd_loop_pkg::loop_mode[0] != int'(MODE_IDENTIFY)) break;
    end
    wait_mode(0, MODE_ADAPT, 60 * window_cycles());
    loop_summary(test_name);
  endtask

  // Enables refused for a start code outside its bounds and for bounds closer than 2 delta
  task automatic test_loop_refused();
    loop_cfg(10);
    cfg.start_i[0] = 8'd250;
    cfg.code_max_i = 8'd200;
    start_engine();
    cycles(4000);
    expect_true(nsd_loop_pkg::loop_mode[0] == int'(MODE_DISABLED), "start above code_max enabled");
    expect_true(dac_i[0] == 8'd128 && dac_q[0] == 8'd128, "codes moved after a refused enable");

    cfg.enable     = '0;
    cfg.start_i[0] = 8'd128;
    cfg.code_min_q = 8'd100;
    cfg.code_max_q = 8'd107;
    cfg.delta_log2 = 3'd2;
    start_engine();
    cycles(4000);
    expect_true(nsd_loop_pkg::loop_mode[0] == int'(MODE_DISABLED), "bounds below 2 delta enabled");

    cfg.enable     = '0;
    cfg.code_max_q = 8'd108;
    cfg.start_q[0] = 8'd104;
    start_engine();
    cycles(4000);
    expect_true(nsd_loop_pkg::loop_mode[0] != int'(MODE_DISABLED), "enable at exactly 2 delta refused");
    loop_summary(test_name);
  endtask

  // TX-off while the last identification window is in the solver
  task automatic test_loop_txoff_ident();
    int needed;
    int results;
    longint stop;

    loop_cfg(10);
    cfg.tx_delay = 6'd63;
    loop_strobe_on = 1'b1;
    start_engine();
    needed = 1 << cfg.ident_avg_log2;
    wait_step(0, 4, 60 * window_cycles());
    stop = cycle + 60 * window_cycles();
    while (int'(nsd_loop_pkg::nsd_loop_ctrl_get(0, "count")) < needed - 1 && cycle < stop) @(posedge clk);

    // drop tx_en at the verdict of the last window, before its solve ends
    results = int'(obs_accepts);
    while (int'(obs_accepts) == results && cycle < stop) @(posedge clk);
    set_tx(1'b0);
    cycles(3000);
    expect_true(nsd_loop_pkg::loop_ident_step[0] != 4, "last identification window not taken");
    expect_true(nsd_loop_pkg::loop_hold_entries > 0, "HOLD never reached");
    set_tx(1'b1);
    wait_mode(0, MODE_ADAPT, 40 * window_cycles());
    loop_summary(test_name);
  endtask

  // Start codes close to the fit optimum, so that the ADAPT reference is small
  localparam int LOOP_NEAR_I = 165;
  localparam int LOOP_NEAR_Q = 113;

  task automatic expect_converged();
    int  first_result;
    real optimum[2];

    wait_mode(0, MODE_TRACK, 150 * window_cycles());
    first_result = nsd_loop_pkg::loop_results.size();
    wait_verdicts(12, 12 * (window_cycles() + 3000));
    void'(fit_optimum(0, first_result, optimum));
    $display("%s: fit optimum %.2f %.2f, DAC %0d %0d, %0d rollbacks, %0d parks, %0d cycles",
             test_name, optimum[0], optimum[1], dac_i[0], dac_q[0],
             nsd_loop_pkg::loop_rollbacks[0], nsd_loop_pkg::loop_parks[0], cycle);
    expect_true(optimum[0] - real'(dac_i[0]) <= 1.0 && real'(dac_i[0]) - optimum[0] <= 1.0 &&
                optimum[1] - real'(dac_q[0]) <= 1.0 && real'(dac_q[0]) - optimum[1] <= 1.0,
                "codes not within one code of the fit optimum");
  endtask

  // A plant step in ADAPT: one rollback, a new identification and convergence
  task automatic test_loop_adapt_step();
    loop_rotation = 0.0;
    loop_swap     = 1'b0;
    loop_cfg(14);
    cfg.start_i[0] = 8'(LOOP_NEAR_I);
    cfg.start_q[0] = 8'(LOOP_NEAR_Q);
    loop_strobe_on = 1'b1;
    start_engine();
    wait_mode(0, MODE_ADAPT, 80 * window_cycles());
    wait_verdicts(2, 2 * (window_cycles() + 3000));
    void'(nsd_plant_set_elem(0, "b3_re", plant_value(0, "b3_re") + 0.1));
    $display("%s: step at cycle %0d, b3_re %.3f", test_name, cycle, plant_value(0, "b3_re"));
    expect_converged();
    expect_true(nsd_loop_pkg::loop_rollbacks[0] == 1 && nsd_loop_pkg::loop_parks[0] == 0,
                $sformatf("%0d rollbacks and %0d parks for one step",
                          nsd_loop_pkg::loop_rollbacks[0], nsd_loop_pkg::loop_parks[0]));
    loop_summary(test_name);
  endtask

  // A plant step between the plus and minus I measurements of each
  // identification gives J a column of the wrong sign, and ADAPT trips.
  // trip_limit decides whether the element parks.
  task automatic test_loop_ident_steps(input int steps, input int trip_limit);
    int applied;

    loop_rotation = 0.0;
    loop_swap     = 1'b0;
    loop_cfg(14);
    cfg.trip_limit = 4'(trip_limit);
    loop_strobe_on = 1'b1;

    // write_config() leaves TRIP_LIMIT at its reset value
    reg_write(REG_TRIP_LIMIT, trip_limit);
    start_engine();
    applied = 0;
    while (applied < steps) begin
      wait_step(0, 2, 80 * window_cycles());
      if (nsd_loop_pkg::loop_ident_step[0] != 2) break;
      applied++;
      void'(nsd_plant_set_elem(0, "b3_re", plant_value(0, "b3_re") + 0.05));
      $display("%s: step %0d at cycle %0d, b3_re %.3f", test_name, applied, cycle,
               plant_value(0, "b3_re"));
      while (nsd_loop_pkg::loop_rollbacks[0] + nsd_loop_pkg::loop_parks[0] < applied &&
             nsd_loop_pkg::loop_mode[0] != int'(MODE_TRACK)) @(posedge clk);
      if (nsd_loop_pkg::loop_rollbacks[0] + nsd_loop_pkg::loop_parks[0] < applied) break;
      if (nsd_loop_pkg::loop_mode[0] == int'(MODE_PARKED)) break;
    end

    if (trip_limit != 0 && steps >= trip_limit) begin
      cycles(4 * int'(window_cycles()));
      $display("%s: mode %0d, DAC %0d %0d, last good %0d %0d, alarm %0d, %0d rollbacks, %0d parks, %0d cycles",
               test_name, nsd_loop_pkg::loop_mode[0], dac_i[0], dac_q[0],
               nsd_loop_pkg::loop_good[0][0], nsd_loop_pkg::loop_good[0][1],
               nsd_loop_pkg::loop_alarm[0], nsd_loop_pkg::loop_rollbacks[0],
               nsd_loop_pkg::loop_parks[0], cycle);
      expect_true(nsd_loop_pkg::loop_mode[0] == int'(MODE_PARKED), "element not parked");
      expect_true(nsd_loop_pkg::loop_parks[0] == 1 &&
                  nsd_loop_pkg::loop_rollbacks[0] == trip_limit - 1,
                  "parked after the wrong number of trips");
      expect_true(int'(dac_i[0]) == nsd_loop_pkg::loop_good[0][0] &&
                  int'(dac_q[0]) == nsd_loop_pkg::loop_good[0][1] && nsd_loop_pkg::loop_alarm[0],
                  "parked element not at its last-good codes with the alarm");
    end else begin
      expect_converged();
      expect_true(nsd_loop_pkg::loop_rollbacks[0] == steps && nsd_loop_pkg::loop_parks[0] == 0,
                  $sformatf("%0d rollbacks and %0d parks for %0d steps",
                            nsd_loop_pkg::loop_rollbacks[0], nsd_loop_pkg::loop_parks[0],
                            steps));
    end
    loop_summary(test_name);
  endtask

  // Freeze in the drain after the last identification solve (trip = 0) or
  // after the update that trips the watchdog (trip = 1): the DAC shows the
  // centre or the last-good codes for the whole freeze and changes once at most
  task automatic test_loop_freeze_drain(input bit trip);
    int     needed;
    int     accepts;
    int     loads;
    int     expected[2];
    longint stop;

    loop_cfg(12);
    if (trip) begin
      cfg.start_i[0] = 8'(LOOP_NEAR_I);
      cfg.start_q[0] = 8'(LOOP_NEAR_Q);
    end
    loop_strobe_on = 1'b1;
    start_engine();
    stop = cycle + 200 * window_cycles();
    if (!trip) begin
      needed = 1 << cfg.ident_avg_log2;
      wait_step(0, 4, 60 * window_cycles());
      while (int'(nsd_loop_pkg::nsd_loop_ctrl_get(0, "count")) < needed - 1 && cycle < stop)
        @(posedge clk);
    end else begin
      wait_mode(0, MODE_ADAPT, 80 * window_cycles());
      wait_verdicts(2, 2 * (window_cycles() + 3000));
      void'(nsd_plant_set_elem(0, "b3_re", plant_value(0, "b3_re") + 0.1));
      while (nsd_loop_pkg::nsd_loop_ctrl_get(0, "wd_run") < longint'(cfg.wd_count) - 1 &&
             nsd_loop_pkg::loop_mode[0] == int'(MODE_ADAPT) && cycle < stop)
        @(posedge clk);
      expect_true(nsd_loop_pkg::loop_mode[0] == int'(MODE_ADAPT), "left ADAPT before the trip");
    end

    // freeze at the accept verdict of the window that completes the step
    accepts = int'(obs_accepts);
    while (int'(obs_accepts) == accepts && cycle < stop) @(posedge clk);
    set_freeze(1'b1);
    cycles(1200);
    if (trip) begin
      expect_true(nsd_loop_pkg::loop_rollbacks[0] == 1, "the update in the drain did not trip");
      expected = '{nsd_loop_pkg::loop_good[0][0], nsd_loop_pkg::loop_good[0][1]};
    end else begin
      expect_true(nsd_loop_pkg::loop_ident_step[0] != 4, "last identification window not taken");
      expected = '{int'(nsd_loop_pkg::nsd_loop_ctrl_get(0, "centre_i")),
                   int'(nsd_loop_pkg::nsd_loop_ctrl_get(0, "centre_q"))};
    end
    loads = 0;
    for (int i = 0; i < 4000; i++) begin
      @(posedge clk);
      if (dac_load[0]) loads++;
      if (int'(dac_i[0]) != expected[0] || int'(dac_q[0]) != expected[1]) begin
        fail($sformatf("DAC %0d %0d during the freeze, expected %0d %0d", dac_i[0], dac_q[0],
                       expected[0], expected[1]));
        break;
      end
    end
    $display("%s: DAC %0d %0d during the freeze, %0d loads in its last 4000 cycles, %0d rollbacks, %0d cycles",
             test_name, dac_i[0], dac_q[0], loads, nsd_loop_pkg::loop_rollbacks[0], cycle);
    expect_true(loads == 0, "DAC loaded during the freeze after the restoring load");
    set_freeze(1'b0);
    wait_mode(0, MODE_ADAPT, 80 * window_cycles());
    loop_summary(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // Disable during identification and enable again
  // ---------------------------------------------------------------------------
  localparam int LOOP_FIRST_START_I  = 140;
  localparam int LOOP_FIRST_START_Q  = 116;
  localparam int LOOP_SECOND_START_I = 150;
  localparam int LOOP_SECOND_START_Q = 108;
  localparam int LOOP_SETTLE_CYCLES  = 3000;

  task automatic write_start_codes(input int code_i, input int code_q);
    cfg.start_i[0] = CODE_W'(code_i);
    cfg.start_q[0] = CODE_W'(code_q);
    reg_write(REG_START_BASE + START_I_OFFSET, cfg.start_i[0]);
    reg_write(REG_START_BASE + START_Q_OFFSET, cfg.start_q[0]);
  endtask

  function automatic void expect_element(input string when, input mode_e mode, input int step,
                                         input int abandons, input int starts);
    expect_true(nsd_loop_pkg::loop_mode[0] == int'(mode), $sformatf(
                "%s: mode %0d, expected %s", when, nsd_loop_pkg::loop_mode[0], mode.name()));
    expect_true(nsd_loop_pkg::loop_ident_step[0] == step, $sformatf(
                "%s: identification step %0d, expected %0d", when,
                nsd_loop_pkg::loop_ident_step[0], step));
    expect_true(nsd_loop_pkg::loop_abandons[0] == abandons, $sformatf(
                "%s: %0d abandons, expected %0d", when, nsd_loop_pkg::loop_abandons[0], abandons));
    expect_true(nsd_loop_pkg::loop_ident_starts[0] == starts, $sformatf(
                "%s: %0d identification starts, expected %0d", when,
                nsd_loop_pkg::loop_ident_starts[0], starts));
  endfunction

  function automatic void expect_codes(input string what, input int actual_i, input int actual_q,
                                       input int expected_i, input int expected_q);
    expect_true(actual_i == expected_i && actual_q == expected_q, $sformatf(
                "%s %0d %0d, expected %0d %0d", what, actual_i, actual_q, expected_i, expected_q));
  endfunction

  task automatic test_loop_disable_ident();
    longint n;
    int     delta;
    int     abandons;
    int     starts;

    loop_cfg(10);
    cfg.start_i[0] = CODE_W'(LOOP_FIRST_START_I);
    cfg.start_q[0] = CODE_W'(LOOP_FIRST_START_Q);
    loop_strobe_on = 1'b1;
    start_engine();
    n = window_cycles();
    delta = 1 << cfg.delta_log2;

    // Disable at the minus-I point
    wait_step(0, int'(IDENT_MINUS_I), 60 * n);
    abandons = nsd_loop_pkg::loop_abandons[0];
    starts = nsd_loop_pkg::loop_ident_starts[0];
    cfg.enable = '0;
    reg_write(REG_CTRL, ctrl_word());
    cycles(LOOP_SETTLE_CYCLES);
    expect_element("disabled", MODE_DISABLED, int'(IDENT_IDLE), abandons + 1, starts);
    expect_codes("disabled: DAC", int'(dac_i[0]), int'(dac_q[0]), LOOP_FIRST_START_I,
                 LOOP_FIRST_START_Q);
    expect_true(!nsd_loop_pkg::loop_load_pending[0], "disabled: restoring load not granted");

    // A freeze finds no identification to abandon
    set_freeze(1'b1);
    cycles(LOOP_SETTLE_CYCLES);
    expect_element("frozen while disabled", MODE_DISABLED, int'(IDENT_IDLE), abandons + 1, starts);

    // Enabled again while frozen, from new start codes. The enable's load is
    // not a restoring one, so the DAC keeps the centre until the freeze ends.
    write_start_codes(LOOP_SECOND_START_I, LOOP_SECOND_START_Q);
    cfg.enable = 1'b1;
    reg_write(REG_CTRL, ctrl_word());
    cycles(LOOP_SETTLE_CYCLES);
    expect_element("enabled while frozen", MODE_IDENTIFY, int'(IDENT_IDLE), abandons + 1, starts);
    expect_codes("enabled while frozen: committed code", nsd_loop_pkg::loop_code[0][0],
                 nsd_loop_pkg::loop_code[0][1], LOOP_SECOND_START_I, LOOP_SECOND_START_Q);
    expect_codes("enabled while frozen: DAC", int'(dac_i[0]), int'(dac_q[0]),
                 LOOP_FIRST_START_I, LOOP_FIRST_START_Q);

    // Disabled and enabled again before the identification has started
    cfg.enable = '0;
    reg_write(REG_CTRL, ctrl_word());
    cycles(LOOP_SETTLE_CYCLES);
    expect_element("disabled while waiting", MODE_DISABLED, int'(IDENT_IDLE), abandons + 1,
                   starts);
    cfg.enable = 1'b1;
    reg_write(REG_CTRL, ctrl_word());
    cycles(LOOP_SETTLE_CYCLES);
    expect_element("enabled again while frozen", MODE_IDENTIFY, int'(IDENT_IDLE), abandons + 1,
                   starts);

    // Identification restarts from the plus-I point around the new start codes,
    // in Nisida-DPD-4 once the receiver observes the element
    set_freeze(1'b0);
    wait_step(0, int'(IDENT_PLUS_I), 4 * n);
    expect_element("after the freeze", MODE_IDENTIFY, int'(IDENT_PLUS_I), abandons + 1,
                   starts + 1);
    expect_codes("after the freeze: centre",
                 int'(nsd_loop_pkg::nsd_loop_ctrl_get(0, "centre_i")),
                 int'(nsd_loop_pkg::nsd_loop_ctrl_get(0, "centre_q")), LOOP_SECOND_START_I,
                 LOOP_SECOND_START_Q);
    expect_codes("after the freeze: committed code", nsd_loop_pkg::loop_code[0][0],
                 nsd_loop_pkg::loop_code[0][1], LOOP_SECOND_START_I + delta,
                 LOOP_SECOND_START_Q);
    wait_mode(0, MODE_ADAPT, 60 * n);
    expect_true(nsd_loop_pkg::loop_abandons[0] == abandons + 1 &&
                nsd_loop_pkg::loop_ident_starts[0] == starts + 1, $sformatf(
                "identification took %0d abandons and %0d starts",
                nsd_loop_pkg::loop_abandons[0] - abandons,
                nsd_loop_pkg::loop_ident_starts[0] - starts));

    // A freeze in ADAPT finds no identification to abandon
    set_freeze(1'b1);
    cycles(LOOP_SETTLE_CYCLES);
    expect_element("frozen in ADAPT", MODE_ADAPT, int'(IDENT_IDLE), abandons + 1, starts + 1);
    set_freeze(1'b0);
    cycles(LOOP_SETTLE_CYCLES);
    loop_summary(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  // The repository holds this file as dv/tb/nsd_tests_loop.svh
  function automatic string repo_root(input string path);
    for (int i = path.len() - 1; i >= 6; i--)
      if (path.substr(i - 6, i) == "/dv/tb/") return path.substr(0, i - 7);
    return ".";
  endfunction

  // ---------------------------------------------------------------------------
  // Tests by name
  // ---------------------------------------------------------------------------
  task automatic run_loop_test(input string name, output bit known);
    known = 1'b1;
    if (!$value$plusargs("repo=%s", loop_repo)) loop_repo = repo_root(`__FILE__);
    nsd_loop_pkg::loop_clear();
    case (name)
      "loop_converge_16k":        test_loop_converge(14, 0.0, 1'b0, 1'b1);
      "loop_converge_16k_s2":     test_loop_converge(14, 0.0, 1'b0, 1'b1);
      "loop_rotated_88":          test_loop_converge(14, 88.0, 1'b0, 1'b0);
      "loop_rotated_m92":         test_loop_converge(14, -92.0, 1'b0, 1'b0);
      "loop_swapped":             test_loop_converge(14, 30.0, 1'b1, 1'b0);
      "loop_accuracy_4k":         test_loop_accuracy(12, 24);
      "loop_accuracy_16k":        test_loop_accuracy(14, 12);
      "loop_rail_bounds":         test_loop_rail(1'b1);
      "loop_rail_beyond":         test_loop_rail(1'b0);
      "loop_optimum_c03":         test_loop_fraction(0.3);
      "loop_optimum_c05":         test_loop_fraction(0.5);
      "loop_freeze_ident":        test_loop_freeze();
      "loop_refused_enable":      test_loop_refused();
      "loop_txoff_ident":         test_loop_txoff_ident();
      "loop_adapt_step":          test_loop_adapt_step();
      "loop_steps_no_park":       test_loop_ident_steps(3, 0);
      "loop_steps_park":          test_loop_ident_steps(2, 2);
      "loop_freeze_ident_drain":  test_loop_freeze_drain(1'b0);
      "loop_freeze_trip_drain":   test_loop_freeze_drain(1'b1);
      "loop_disable_ident":       test_loop_disable_ident();
      default:                    known = 1'b0;
    endcase
  endtask
