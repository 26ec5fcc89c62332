// =============================================================================
// nsd_tests_targets.svh
// Target tests with settings a user would choose
// =============================================================================

  // ---------------------------------------------------------------------------
  // Target test settings
  // ---------------------------------------------------------------------------
  localparam int  TARGET_UPDATES       = 10;
  localparam int  TARGET_STEP_MAX      = 15;
  localparam int  TARGET_HALVE_UPDATES = 8;
  localparam int  TARGET_CAL_RESULTS   = 32;
  localparam real TARGET_RESID_FACTOR  = 2.0;
  localparam real TARGET_RESID_CLOSE   = 1.15;
  localparam int  TARGET_GAIN_TOL      = 16;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic void target_step_cfg(input int step_max, input int halve_updates);
    cfg.step_max         = 4'(step_max);
    cfg.mu_halve_updates = 8'(halve_updates);
  endfunction

  function automatic string target_step_text();
    return $sformatf("step_max %0d, adapt step 2^-%0d halved every %0d updates down to 2^-%0d",
                     cfg.step_max, cfg.mu_adapt_log2, cfg.mu_halve_updates, cfg.mu_track_log2);
  endfunction

  task automatic target_wait_adapted(input int elem, input longint limit);
    longint stop;

    stop = cycle + limit;
    while (nsd_loop_pkg::loop_mode[elem] != int'(MODE_ADAPT) &&
           nsd_loop_pkg::loop_mode[elem] != int'(MODE_TRACK) && cycle < stop)
      @(posedge clk);
    if (nsd_loop_pkg::loop_mode[elem] != int'(MODE_ADAPT) &&
        nsd_loop_pkg::loop_mode[elem] != int'(MODE_TRACK))
      fail($sformatf("element %0d never left identification within %0d cycles", elem, limit));
  endtask

  // ---------------------------------------------------------------------------
  // Convergence from mid-scale at 16,384 pairs and 35 dB
  // ---------------------------------------------------------------------------
  task automatic test_target_converge(input int step_max, input int halve_updates,
                                      input bit check_target);
    int  updates [4];
    real optimum [4][2];
    int  worst;

    void'(nsd_plant_set("snr_db", 35.0));
    loop_rotation = 0.0;
    loop_swap     = 1'b0;
    loop_cfg(14);
    target_step_cfg(step_max, halve_updates);
    loop_strobe_on = 1'b1;
    start_engine();

    if (ELEMENTS == 1) begin
      converge(0, 40, updates[0], optimum[0]);
    end else begin
      fork
        elem_converge_watch(0, 30, updates[0], optimum[0]);
        elem_converge_watch(1, 30, updates[1], optimum[1]);
        elem_converge_watch(2, 30, updates[2], optimum[2]);
        elem_converge_watch(3, 30, updates[3], optimum[3]);
      join
    end
    loop_strobe_on = 1'b0;

    worst = 0;
    for (int e = 0; e < ELEMENTS; e++) begin
      $display("%s: element %0d fit optimum %.2f %.2f, codes %0d %0d, %0d updates to the half-LSB floor (target %0d)",
               test_name, e, optimum[e][0], optimum[e][1], dac_i[e], dac_q[e], updates[e],
               TARGET_UPDATES);
      if (updates[e] < 0) fail($sformatf("element %0d never reached the half-LSB floor", e));
      else if (updates[e] > worst) worst = updates[e];
    end
    $display("%s: %s, worst %0d updates (target %0d%s), %0d rollbacks, %0d cycles", test_name,
             target_step_text(), worst, TARGET_UPDATES, check_target ? "" : ", reported only",
             nsd_loop_pkg::loop_rollbacks[0], cycle);
    if (check_target)
      expect_true(worst <= TARGET_UPDATES, $sformatf("%0d updates to the floor, target %0d",
                                                     worst, TARGET_UPDATES));
    if (ELEMENTS == 1) loop_summary(test_name);
    else elem_report(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // Rejection at 1,024 pairs with the poor-fit limit set from telemetry
  // ---------------------------------------------------------------------------
  // The host reads the residual fraction of clean results once every element
  // has left identification, and sets the limit a fixed factor above the
  // median. Faults start only after that.
  task automatic target_set_resid_max(input real factor);
    int unsigned readings[$];
    int unsigned value;
    int unsigned median;
    int unsigned limit;
    int          results;

    for (int e = 0; e < ELEMENTS; e++) target_wait_adapted(e, 400 * (window_cycles() + 256));
    while (readings.size() < TARGET_CAL_RESULTS && !test_failed) begin
      results = int'(nsd_loop_pkg::loop_window_results);
      while (int'(nsd_loop_pkg::loop_window_results) == results) @(posedge clk);
      reg_read(REG_TLM_RESID, value);
      readings.push_back(value);
    end
    if (readings.size() == 0) return;

    readings.sort();
    median = readings[readings.size() / 2];
    limit  = int'($ceil(real'(median) * factor));
    if (limit > 65535) limit = 65535;
    cfg.resid_max = 16'(limit);
    reg_write(REG_RESID_MAX, limit);
    $display("%s: clean residual fraction over %0d results: min %0d, median %0d, max %0d (/65536), poor-fit limit set to %0d (/65536)",
             test_name, readings.size(), readings[0], median, readings[readings.size() - 1],
             limit);
  endtask

  // Windows that the qualifier accepted and the solver refused, block steps
  // included, because the faulty count of the checker includes them too
  function automatic int unsigned target_unsolved();
    return nsd_defence_pkg::defence_status_count[RES_SINGULAR] +
           nsd_defence_pkg::defence_status_count[RES_RANGE] +
           nsd_defence_pkg::defence_status_count[RES_RESIDUAL] +
           nsd_defence_pkg::defence_status_count[RES_BLOCK_STEP];
  endfunction

  // The checker marks a faulty window that moved a bank some cycles after its
  // outcome, and its entry lasts until the sequence number comes round again.
  function automatic void target_count_changed(inout int seqs[$], input int age,
                                               inout int unsigned changed);
    while (seqs.size() != 0 &&
           ((nsd_defence_pkg::defence_open_seq - seqs[0]) & 255) >= age) begin
      if (nsd_defence_pkg::defence_changed[seqs[0]]) changed++;
      void'(seqs.pop_front());
    end
  endfunction

  task automatic test_target_reject(input int windows, input real factor);
    int          last_seq;
    int          planned;
    int          cut;
    bit          found;
    longint      start;
    longint      limit;
    int unsigned base_verdicts;
    int unsigned base_unsolved;
    int unsigned base_rejected;
    int unsigned clean_qual;
    int unsigned clean_solver;
    int unsigned changed;
    int          faulty_seqs[$];

    void'(nsd_plant_set("snr_db", 35.0));
    defence_cfg(10);
    cfg.good_thresh   = 16'h4000;
    cfg.wd_floor      = METRIC_W'(32'h0001_0000);
    cfg.gain_tol      = 8'(TARGET_GAIN_TOL);
    defence_strobe_on = 1'b1;
    start_engine();
    target_set_resid_max(factor);

    // Measured run
    base_verdicts = nsd_defence_pkg::defence_verdicts;
    base_unsolved = target_unsolved();
    base_rejected = obs_verdicts - obs_accepts;
    start    = cycle;
    limit    = longint'(windows) * (window_cycles() + 256) * 2;
    last_seq = -1;
    planned  = 0;
    cut      = 0;
    changed  = 0;
    while (nsd_defence_pkg::defence_verdicts - base_verdicts < windows &&
           cycle - start < limit) begin
      defence_next_window(last_seq, 2, 4 * window_cycles(), found);
      if (!found) break;
      last_seq = nsd_defence_pkg::defence_open_seq;
      target_count_changed(faulty_seqs, 4, changed);
      if (nsd_random_range(0, 99) < DEFENCE_FAULT_PERCENT) begin
        int seq;
        planned++;
        seq = nsd_defence_pkg::defence_open_seq;
        faulty_seqs.push_back(seq);
        defence_inject(nsd_random_range(1, nsd_defence_pkg::FAULT_BURST_END));
        while (nsd_defence_pkg::defence_open && nsd_defence_pkg::defence_open_seq == seq)
          @(posedge clk);
        #1;
        if (nsd_defence_pkg::defence_pairs[seq] < int'(window_cycles())) begin
          nsd_plant_clear_faults();
          nsd_defence_pkg::defence_cut_spans(longint'(nsd_plant_get(0, "cycle")));
          cut++;
        end
      end
    end
    if (nsd_defence_pkg::defence_verdicts - base_verdicts < windows)
      fail($sformatf("only %0d of %0d windows", nsd_defence_pkg::defence_verdicts - base_verdicts,
                     windows));
    cycles(2000);

    // Clean windows lost to the tighter limits
    clean_qual   = (obs_verdicts - obs_accepts) - base_rejected -
                   nsd_defence_pkg::defence_faulty_rejected;
    clean_solver = target_unsolved() - base_unsolved - nsd_defence_pkg::defence_faulty_unsolved;
    target_count_changed(faulty_seqs, 0, changed);

    $display("%s: gain tolerance %0d/64 octave, poor-fit limit %0d/65536 (%.2f times the clean median), %0d windows after calibration, %0d faults planned, %0d cut short, %0d faulty",
             test_name, cfg.gain_tol, cfg.resid_max, factor,
             nsd_defence_pkg::defence_verdicts - base_verdicts, planned, cut,
             nsd_defence_pkg::defence_faulty);
    $display("%s: %0d faulty windows accepted and solved, %0d of them moved a code or residual, clean windows rejected: %0d by the qualifier (any cause, halts included) and %0d by the solver, %0d cycles",
             test_name, nsd_defence_pkg::defence_faulty_solved, changed, clean_qual, clean_solver,
             cycle - start);
    for (int elem = 0; elem < ELEMENTS; elem++) defence_expect_codes(elem);
    defence_summary();
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  task automatic run_target_test(input string name, output bit known);
    known = 1'b1;
    case (name)
      "target_converge_16k", "target_converge_16k_s1", "target_converge_16k_s2",
      "target_converge_16k_s3", "target_converge_16k_s4":
        test_target_converge(TARGET_STEP_MAX, TARGET_HALVE_UPDATES, 1'b1);
      "target_converge_16k_limit":
        test_target_converge(TARGET_STEP_MAX, RESET_MU_HALVE_UPDATES, 1'b0);
      "target_converge_16k_schedule":
        test_target_converge(RESET_STEP_MAX, TARGET_HALVE_UPDATES, 1'b0);
      "target_reject_2k":
        test_target_reject(DEFENCE_WINDOWS, TARGET_RESID_FACTOR);
      "target_reject_2k_close":
        test_target_reject(DEFENCE_WINDOWS, TARGET_RESID_CLOSE);
      default: known = 1'b0;
    endcase
  endtask
