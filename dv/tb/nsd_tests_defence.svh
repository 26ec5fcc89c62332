// =============================================================================
// nsd_tests_defence.svh
// Bad-data defence and watchdog tests of the closed loop
// =============================================================================

  // ---------------------------------------------------------------------------
  // Defence test settings
  // ---------------------------------------------------------------------------
  localparam int  DEFENCE_WINDOWS       = 2000;
  localparam int  DEFENCE_FAULT_PERCENT = 25;
  localparam real DEFENCE_A3_LSB        = 1.0 / 512.0;
  localparam real DEFENCE_CODE_ERROR    = 1.0;
  localparam int  DEFENCE_FIT_RESULTS   = 200;

  // Loads go out on a commanded boundary whenever one is pending
  bit defence_strobe_on;

  initial begin
    defence_strobe_on = 1'b0;
    forever begin
      @(posedge clk);
      if (defence_strobe_on && |nsd_loop_pkg::loop_load_pending && !load_strobe) begin
        #1 load_strobe = 1'b1;
        @(posedge clk);
        #1 load_strobe = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic void defence_cfg(input int log2n);
    cfg.win_log2         = LOG2N_W'(log2n);
    cfg.boundary_load_en = 1'b1;
    cfg.tx_delay         = 6'd4;
  endfunction

  task automatic defence_wait_mode(input int elem, input mode_e mode, input longint limit);
    longint stop;

    stop = cycle + limit;
    while (nsd_loop_pkg::loop_mode[elem] != int'(mode) && cycle < stop) @(posedge clk);
    if (nsd_loop_pkg::loop_mode[elem] != int'(mode))
      fail($sformatf("element %0d not in %s after %0d cycles", elem, mode.name(), limit));
  endtask

  // A window that has just opened, with at most count pairs on fe_bus so far
  task automatic defence_next_window(input int last_seq, input int count, input longint limit,
                                     output bit found);
    longint stop;

    stop  = cycle + limit;
    found = 1'b0;
    while (cycle < stop) begin
      @(posedge clk);
      #1;
      if (nsd_defence_pkg::defence_open && nsd_defence_pkg::defence_open_seq != last_seq &&
          nsd_defence_pkg::defence_open_count <= count) begin
        found = 1'b1;
        break;
      end
    end
  endtask

  // Wait until window seq has its verdict and, if accepted, its result
  task automatic defence_wait_outcome(input int seq, input longint limit);
    longint stop;

    stop = cycle + limit;
    while (cycle < stop && nsd_defence_pkg::defence_cause[seq] < 0) @(posedge clk);
    if (nsd_defence_pkg::defence_cause[seq] == int'(CAUSE_NONE))
      while (cycle < stop && nsd_defence_pkg::defence_status[seq] < 0) @(posedge clk);
    cycles(40);
    if (nsd_defence_pkg::defence_cause[seq] < 0) fail($sformatf("window %0d never ended", seq));
  endtask

  function automatic string defence_outcome(input int seq);
    int          cause;
    int          status;
    res_status_e value;

    cause  = nsd_defence_pkg::defence_cause[seq];
    status = nsd_defence_pkg::defence_status[seq];
    if (cause < 0) return "no verdict";
    if (cause != int'(CAUSE_NONE)) return cause_name(cause);
    if (status < 0) return "accepted, no result";
    value = res_status_e'(status);
    return $sformatf("accepted, %s, residual fraction %0d/65536", value.name(),
                     nsd_defence_pkg::defence_resid[seq]);
  endfunction

  function automatic bit defence_rejected(input int seq);
    int cause;
    int status;

    cause  = nsd_defence_pkg::defence_cause[seq];
    status = nsd_defence_pkg::defence_status[seq];
    return cause > int'(CAUSE_NONE) || (cause == int'(CAUSE_NONE) && status > int'(RES_OK));
  endfunction

  // Plant sample of pair index of the open window
  function automatic longint defence_sample(input int index);
    return nsd_defence_pkg::defence_open_first + longint'(index);
  endfunction

  // Faults on x take effect one plant cycle after their start, faults on the
  // receiver in the same cycle.
  function automatic void defence_fault_x(
      input string kind, input longint first, input longint last, input real value,
      input int fault, input nsd_defence_pkg::span_mode_e mode = nsd_defence_pkg::SPAN_OVERLAP);
    void'(nsd_plant_fault(kind, 0, first - 1, last - first + 1, value));
    nsd_defence_pkg::defence_add_span(first, last, fault, mode);
  endfunction

  function automatic void defence_fault_y(
      input string kind, input int index, input longint first, input longint last,
      input real value, input int fault,
      input nsd_defence_pkg::span_mode_e mode = nsd_defence_pkg::SPAN_OVERLAP);
    void'(nsd_plant_fault(kind, index, first, last - first + 1, value));
    nsd_defence_pkg::defence_add_span(first, last, fault, mode);
  endfunction

  // tx_en low so that the last pair in service is pair last_pair of the open
  // window, with the alignment delay of the front end. Nothing is done if the
  // window ends first.
  task automatic defence_burst_end(input int last_pair, input int off_cycles, output bit done);
    longint drop;
    int     seq;

    seq  = nsd_defence_pkg::defence_open_seq;
    drop = defence_sample(last_pair + 1) + 1 - longint'(cfg.tx_delay);
    done = 1'b0;
    while (cycle < drop - 1 && nsd_defence_pkg::defence_open &&
           nsd_defence_pkg::defence_open_seq == seq)
      @(posedge clk);
    if (cycle < drop - 1) return;
    #1 tx_en = 1'b0;
    done = 1'b1;
    cycles(off_cycles);
    set_tx(1'b1);
  endtask

  // Codes of the unquantized optimum from the exact solves of the last results
  // measured within 3 codes of the present DAC codes
  function automatic int defence_optimum(input int elem, output real optimum[2]);
    int count;
    int first;

    optimum = '{0.0, 0.0};
    count   = 0;
    first   = nsd_loop_pkg::loop_results.size() - DEFENCE_FIT_RESULTS * ELEMENTS;
    if (first < 0) first = 0;
    for (int i = first; i < nsd_loop_pkg::loop_results.size(); i++) begin
      nsd_loop_pkg::loop_result_t result;
      result = nsd_loop_pkg::loop_results[i];
      if (result.elem != elem || result.status != int'(RES_OK)) continue;
      if (result.code_i - int'(dac_i[elem]) > 3 || int'(dac_i[elem]) - result.code_i > 3 ||
          result.code_q - int'(dac_q[elem]) > 3 || int'(dac_q[elem]) - result.code_q > 3)
        continue;
      optimum[0] += real'(result.code_i) - result.r3_exact_re / DEFENCE_A3_LSB;
      optimum[1] += real'(result.code_q) - result.r3_exact_im / DEFENCE_A3_LSB;
      count++;
    end
    if (count != 0) optimum = '{optimum[0] / count, optimum[1] / count};
    return count;
  endfunction

  function automatic void defence_expect_codes(input int elem);
    real optimum[2];
    real error_i;
    real error_q;
    int  count;

    count   = defence_optimum(elem, optimum);
    error_i = real'(dac_i[elem]) - optimum[0];
    error_q = real'(dac_q[elem]) - optimum[1];
    $display("%s: element %0d codes %0d %0d, fit optimum %.2f %.2f from %0d windows, error %.2f %.2f LSB (limit %.1f), mode %0d, last good %0d %0d, %0d code changes",
             test_name, elem, dac_i[elem], dac_q[elem], optimum[0], optimum[1], count, error_i,
             error_q, DEFENCE_CODE_ERROR, nsd_loop_pkg::loop_mode[elem],
             nsd_loop_pkg::loop_good[elem][0], nsd_loop_pkg::loop_good[elem][1],
             nsd_loop_pkg::loop_code_changes[elem][0] + nsd_loop_pkg::loop_code_changes[elem][1]);
    if (count < 4) fail($sformatf("element %0d: only %0d windows near the final codes", elem, count));
    else if (error_i > DEFENCE_CODE_ERROR || error_i < -DEFENCE_CODE_ERROR ||
             error_q > DEFENCE_CODE_ERROR || error_q < -DEFENCE_CODE_ERROR)
      fail($sformatf("element %0d: final code error %.2f %.2f LSB", elem, error_i, error_q));
  endfunction

  function automatic void defence_summary();
    $display("%s: %0d verdicts, %0d faulty (%0d rejected by the qualifier, %0d by the solver, %0d solved), %0d updates, %0d bank comparisons, %0d skipped, %0d rollbacks, %0d cycles",
             test_name, nsd_defence_pkg::defence_verdicts, nsd_defence_pkg::defence_faulty,
             nsd_defence_pkg::defence_faulty_rejected, nsd_defence_pkg::defence_faulty_unsolved,
             nsd_defence_pkg::defence_faulty_solved, nsd_defence_pkg::defence_updates,
             nsd_defence_pkg::defence_compares, nsd_defence_pkg::defence_compare_skips,
             nsd_loop_pkg::loop_rollbacks[0], cycle);
    for (int kind = 1; kind < nsd_defence_pkg::FAULT_KINDS; kind++) begin
      nsd_defence_pkg::fault_kind_e value;
      value = nsd_defence_pkg::fault_kind_e'(kind);
      if (nsd_defence_pkg::defence_kind_windows[kind] != 0)
        $display("%s: fault %s in %0d windows, %0d rejected", test_name, value.name(),
                 nsd_defence_pkg::defence_kind_windows[kind],
                 nsd_defence_pkg::defence_kind_caught[kind]);
    end
    if (nsd_defence_pkg::defence_errors != 0)
      fail($sformatf("%0d defence checker errors", nsd_defence_pkg::defence_errors));
    if (nsd_loop_pkg::loop_mismatches != 0)
      fail($sformatf("%0d loop checker mismatches", nsd_loop_pkg::loop_mismatches));
  endfunction

  // ---------------------------------------------------------------------------
  // Fault mix
  // ---------------------------------------------------------------------------
  // One fault of the given kind in the open window
  task automatic defence_inject(input int kind);
    longint n;
    int     now;
    int     first;
    int     length;
    int     seq;
    real    step_db;

    n       = window_cycles();
    now     = nsd_defence_pkg::defence_open_count + 24;
    step_db = (nsd_random_range(0, 1) != 0 ? 6.0 : 3.0) * (nsd_random_range(0, 1) != 0 ? -1.0 : 1.0);
    case (kind)
      nsd_defence_pkg::FAULT_CLIP_BOTH: begin
        first = nsd_random_range(now, int'(n) - 80);
        defence_fault_x("x_gain", defence_sample(first), defence_sample(first + 63), 3.0, kind);
      end
      nsd_defence_pkg::FAULT_CLIP_ONE: begin
        first = nsd_random_range(now, int'(n) - 80);
        defence_fault_y("gain_step", 0, defence_sample(first), defence_sample(first + 63), 12.0,
                        kind);
      end
      nsd_defence_pkg::FAULT_GAIN_MID: begin
        first = nsd_random_range(128, int'(n) - 128);
        defence_fault_y("gain_step", 0, defence_sample(first), defence_sample(int'(n) - 1),
                        step_db, kind, nsd_defence_pkg::SPAN_STEP);
      end
      nsd_defence_pkg::FAULT_GAIN_LATE: begin
        int pairs[3] = '{1, 20, 100};
        first = int'(n) - pairs[nsd_random_range(0, 2)];
        defence_fault_y("gain_step", 0, defence_sample(first), defence_sample(int'(n) - 1),
                        step_db, kind, nsd_defence_pkg::SPAN_STEP);
      end
      nsd_defence_pkg::FAULT_TX_GAP: begin
        first = nsd_random_range(now, int'(n) - 320);
        defence_fault_x("gap", defence_sample(first), defence_sample(first + 299), 0.0, kind);
      end
      nsd_defence_pkg::FAULT_IDLE: begin
        first = now;
        defence_fault_x("idle", defence_sample(now), defence_sample(int'(n) - 1), 0.02, kind);
      end
      nsd_defence_pkg::FAULT_CONST_ENV: begin
        first = now;
        defence_fault_x("const_env", defence_sample(now), defence_sample(int'(n) - 1), 0.25, kind);
      end
      nsd_defence_pkg::FAULT_DC_JUMP: begin
        length = nsd_random_range(64, 256);
        first  = nsd_random_range(now, int'(n) - length - 8);
        defence_fault_y("dc_jump", nsd_random_range(0, RAILS - 1), defence_sample(first),
                        defence_sample(first + length - 1),
                        real'(nsd_random_range(40, 100)) * (nsd_random_range(0, 1) != 0 ? -1.0 : 1.0),
                        kind);
      end
      nsd_defence_pkg::FAULT_BURST_END: begin
        bit done;
        first = int'(n) - 1;
        seq = nsd_defence_pkg::defence_open_seq;
        nsd_defence_pkg::defence_seq_kind[seq] = kind;
        defence_burst_end(int'(n) - 2, nsd_random_range(200, 800), done);
        if (!done) nsd_defence_pkg::defence_seq_kind[seq] = nsd_defence_pkg::FAULT_NONE;
      end
      default: fail($sformatf("no fault of kind %0d", kind));
    endcase
    if (kind != nsd_defence_pkg::FAULT_BURST_END)
      nsd_defence_pkg::defence_note[nsd_defence_pkg::defence_open_seq] =
          $sformatf("pair %0d, %.0f dB steps", first, step_db);
  endtask

  // ---------------------------------------------------------------------------
  // Rejection target: 2,000 windows at N = 1,024, a quarter of them faulty
  // ---------------------------------------------------------------------------
  task automatic test_defence_reject(input int windows);
    int     last_seq;
    int     planned;
    int     handled;
    int     cut;
    bit     found;
    longint start;
    longint limit;

    // The r3 noise of a 1,024-pair window is about 1.6 codes rms at -9 dBFS,
    // so TRACK entry and the watchdog floor are set above it.
    void'(nsd_plant_set("snr_db", 35.0));
    defence_cfg(10);
    cfg.good_thresh   = 16'h4000;
    cfg.wd_floor      = METRIC_W'(32'h0001_0000);
    defence_strobe_on = 1'b1;
    start_engine();
    start    = cycle;
    limit    = longint'(windows) * (window_cycles() + 256) * 2;
    last_seq = -1;
    planned  = 0;
    handled  = 0;
    cut      = 0;
    while (nsd_defence_pkg::defence_verdicts < windows && cycle - start < limit) begin
      defence_next_window(last_seq, 2, 4 * window_cycles(), found);
      if (!found) break;
      last_seq = nsd_defence_pkg::defence_open_seq;
      handled++;
      if (nsd_random_range(0, 99) < DEFENCE_FAULT_PERCENT) begin
        int seq;
        planned++;
        seq = nsd_defence_pkg::defence_open_seq;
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
    if (nsd_defence_pkg::defence_verdicts < windows)
      fail($sformatf("only %0d of %0d windows", nsd_defence_pkg::defence_verdicts, windows));
    cycles(2000);
    $display("%s: %0d windows, %0d faults planned in %0d windows caught open, %0d cut short, %0d windows faulty (%.1f%%), %0d cycles",
             test_name, nsd_defence_pkg::defence_verdicts, planned, handled, cut,
             nsd_defence_pkg::defence_faulty,
             100.0 * nsd_defence_pkg::defence_faulty / nsd_defence_pkg::defence_verdicts,
             cycle - start);
    for (int elem = 0; elem < ELEMENTS; elem++) defence_expect_codes(elem);
    defence_summary();
  endtask

  // ---------------------------------------------------------------------------
  // Receiver gain steps late in the window, one case at a time
  // ---------------------------------------------------------------------------
  task automatic test_defence_gain_steps(input int log2n);
    real step_db[2] = '{-3.0, -6.0};
    int  pairs[3] = '{1, 20, 100};
    int  last_seq;
    bit  found;
    int  seq;
    longint n;

    void'(nsd_plant_set("snr_db", 35.0));
    defence_cfg(log2n);
    defence_strobe_on = 1'b1;
    start_engine();
    n = window_cycles();
    defence_wait_mode(0, MODE_TRACK, 150 * n);
    last_seq = -1;
    foreach (step_db[size]) begin
      foreach (pairs[position]) begin
        int first;

        // A window cut short by a load blank is tried again
        for (int attempt = 0; attempt < 3; attempt++) begin
          defence_next_window(last_seq, 2, 4 * n, found);
          if (!found) break;
          seq      = nsd_defence_pkg::defence_open_seq;
          last_seq = seq;
          first    = int'(n) - pairs[position];
          nsd_defence_pkg::defence_seq_kind[seq] = nsd_defence_pkg::FAULT_GAIN_LATE;
          defence_fault_y("gain_step", 0, defence_sample(first), defence_sample(int'(n) - 1),
                          step_db[size], nsd_defence_pkg::FAULT_GAIN_LATE, nsd_defence_pkg::SPAN_STEP);
          defence_wait_outcome(seq, 3 * n);
          if (nsd_defence_pkg::defence_pairs[seq] == int'(n)) break;
          $display("%s: window %0d ended after %0d pairs, tried again", test_name, seq,
                   nsd_defence_pkg::defence_pairs[seq]);
        end
        if (!found || nsd_defence_pkg::defence_pairs[seq] != int'(n)) begin
          fail("no whole window for the gain step");
          break;
        end
        $display("%s: %.0f dB step %0d pairs before the close of window %0d: %s, bank %s",
                 test_name, step_db[size], pairs[position], seq, defence_outcome(seq),
                 nsd_defence_pkg::defence_changed[seq] ? "changed" : "unchanged");
        if (!defence_rejected(seq))
          fail($sformatf("%.0f dB step %0d pairs before the close not rejected (%s)",
                         step_db[size], pairs[position], defence_outcome(seq)));
      end
    end
    defence_summary();
  endtask

  // ---------------------------------------------------------------------------
  // Corner cases
  // ---------------------------------------------------------------------------
  // Enable, identify, and wait for the first ADAPT updates
  task automatic defence_start_adapt(input int log2n);
    void'(nsd_plant_set("snr_db", 35.0));
    defence_cfg(log2n);
    defence_start();
  endtask

  // The r3 noise of a 16,384-pair window at -9 dBFS is about 0.5 codes rms,
  // so the watchdog floor of the watchdog tests sits above it. The good
  // threshold keeps its reset value, because convergence is judged on the
  // filtered error.
  task automatic defence_start_watchdog();
    void'(nsd_plant_set("snr_db", 35.0));
    defence_cfg(14);
    cfg.wd_floor    = METRIC_W'(32'h0000_1000);
    defence_start();
  endtask

  task automatic defence_start();
    defence_strobe_on = 1'b1;
    start_engine();
    defence_wait_mode(0, MODE_ADAPT, 80 * window_cycles());
  endtask

  // Windows that ended with all N pairs inside plant samples first to last
  task automatic defence_windows_inside(input longint first, input longint last, input int count,
                                        output int seqs[$]);
    int     last_seq;
    bit     found;
    longint n;

    n        = window_cycles();
    last_seq = nsd_defence_pkg::defence_open_seq;
    seqs.delete();
    for (int window = 0; window < count; window++) begin
      int seq;
      defence_next_window(last_seq, 2, 4 * n, found);
      if (!found) break;
      seq      = nsd_defence_pkg::defence_open_seq;
      last_seq = seq;
      defence_wait_outcome(seq, 3 * n);
      if (nsd_defence_pkg::defence_pairs[seq] == int'(n) &&
          nsd_defence_pkg::defence_first[seq] >= first &&
          nsd_defence_pkg::defence_first[seq] + n - 1 <= last)
        seqs.push_back(seq);
      else
        $display("%s: window %0d not wholly inside the fault: %s", test_name, seq,
                 defence_outcome(seq));
    end
  endtask

  // Constant envelope over whole windows, with the limits that catch it off.
  // The phi scale assumes the peak-to-mean of Gaussian-like x, so a tone of
  // 0.25 of full scale gets p = 0 and a peak |phi| of 2^8, below the PHI_SCALE
  // threshold of 2^9, and is refused there before it reaches the solver. At
  // 0.4 of full scale p stays clamped at 0 and the peak |phi| is about 2^10,
  // so only the crest test and the solver's determinant test are left, and
  // the loud run turns the crest test off too.
  localparam real DEFENCE_TONE      = 0.25;
  localparam real DEFENCE_TONE_LOUD = 0.4;

  task automatic test_defence_const_env(input bit loud);
    bit     found;
    bit     hit;
    int     expected;
    int     seqs[$];
    longint n;
    longint first;
    longint last;

    cfg.papr_min = '0;
    cfg.occ_min  = '0;
    if (loud) cfg.crest_min = '0;
    defence_start_adapt(10);
    n = window_cycles();
    defence_next_window(-1, 2, 4 * n, found);
    first = defence_sample(int'(n) / 2);
    last  = first + 6 * n;
    defence_fault_x("const_env", first, last, loud ? DEFENCE_TONE_LOUD : DEFENCE_TONE,
                    nsd_defence_pkg::FAULT_CONST_ENV, nsd_defence_pkg::SPAN_WHOLE);
    defence_windows_inside(first, last, 6, seqs);
    expected = 0;
    foreach (seqs[i]) begin
      $display("%s: window %0d inside the tone: %s", test_name, seqs[i], defence_outcome(seqs[i]));
      // A loud tone is refused by the phi scale test through the clamp
      // margin, or, above the margin's reach, by the singular test
      hit = nsd_defence_pkg::defence_cause[seqs[i]] == int'(CAUSE_PHI_SCALE);
      if (loud)
        hit = hit || (nsd_defence_pkg::defence_cause[seqs[i]] == int'(CAUSE_NONE) &&
                      nsd_defence_pkg::defence_status[seqs[i]] == int'(RES_SINGULAR));
      if (hit) expected++;
      else fail($sformatf("window %0d inside the tone ended %s, expected %s", seqs[i],
                          defence_outcome(seqs[i]),
                          loud ? "CAUSE_PHI_SCALE or RES_SINGULAR" : "CAUSE_PHI_SCALE"));
    end
    if (seqs.size() < 2) fail($sformatf("only %0d whole windows inside the tone", seqs.size()));
    $display("%s: tone of %.2f of full scale, %0d of %0d whole windows %s, %0d cycles", test_name,
             loud ? DEFENCE_TONE_LOUD : DEFENCE_TONE, expected, seqs.size(),
             loud ? "refused by CAUSE_PHI_SCALE or RES_SINGULAR" : "refused by CAUSE_PHI_SCALE", cycle);
    defence_summary();
  endtask

  // One observation rail held at full scale for several windows
  task automatic test_defence_one_rail();
    bit     found;
    int     seqs[$];
    longint n;
    longint first;
    longint last;

    defence_start_adapt(10);
    n = window_cycles();
    defence_next_window(-1, 2, 4 * n, found);
    first = defence_sample(int'(n) / 2);
    last  = first + 5 * n;
    defence_fault_y("dc_jump", RAIL_OBS_I, first, last, 1000.0, nsd_defence_pkg::FAULT_ONE_RAIL);
    defence_windows_inside(first, last, 5, seqs);
    foreach (seqs[i]) begin
      $display("%s: window %0d with the rail saturated: %s", test_name, seqs[i],
               defence_outcome(seqs[i]));
      if (!defence_rejected(seqs[i]))
        fail($sformatf("window %0d with the rail saturated accepted and solved", seqs[i]));
    end
    if (seqs.size() < 2) fail($sformatf("only %0d whole windows with the rail saturated", seqs.size()));
    $display("%s: %0d cycles", test_name, cycle);
    defence_summary();
  endtask

  // A 6 dB receiver step in the middle of a window during ADAPT, undone two
  // windows later
  task automatic test_defence_gain_converge();
    bit     found;
    longint n;

    defence_start_adapt(14);
    n = window_cycles();
    wait_verdicts(2, 2 * (n + 3000));
    defence_next_window(-1, 2, 4 * n, found);
    defence_fault_y("gain_step", 0, defence_sample(int'(n) / 2),
                    defence_sample(int'(n) / 2) + 2 * n - 1, -6.0,
                    nsd_defence_pkg::FAULT_GAIN_MID, nsd_defence_pkg::SPAN_STEP);
    wait_verdicts(4, 4 * (n + 3000));
    $display("%s: %0d windows with a step edge, %0d of them rejected by the qualifier and %0d by the solver",
             test_name, nsd_defence_pkg::defence_faulty, nsd_defence_pkg::defence_faulty_rejected,
             nsd_defence_pkg::defence_faulty_unsolved);
    expect_true(nsd_defence_pkg::defence_faulty >= 2, "the step edges fell in fewer than two windows");
    expect_true(nsd_defence_pkg::defence_faulty_solved == 0, "a window with a step edge was solved");
    defence_wait_mode(0, MODE_TRACK, 150 * n);
    wait_verdicts(12, 12 * (n + 3000));
    defence_expect_codes(0);
    expect_true(nsd_loop_pkg::loop_rollbacks[0] == 0 && nsd_loop_pkg::loop_parks[0] == 0,
                $sformatf("%0d rollbacks and %0d parks after a receiver step",
                          nsd_loop_pkg::loop_rollbacks[0], nsd_loop_pkg::loop_parks[0]));
    defence_summary();
  endtask

  // The burst ends one pair before the close, three times during ADAPT
  task automatic test_defence_burst_end();
    int     last_seq;
    bit     found;
    int     seq;
    longint n;

    defence_start_adapt(10);
    n        = window_cycles();
    last_seq = -1;
    for (int burst = 0; burst < 3; burst++) begin
      bit done;

      // A window cut short by a load blank is tried again
      done = 1'b0;
      for (int attempt = 0; attempt < 8 && !done; attempt++) begin
        defence_next_window(last_seq, 2, 4 * n, found);
        if (!found) break;
        seq      = nsd_defence_pkg::defence_open_seq;
        last_seq = seq;
        nsd_defence_pkg::defence_seq_kind[seq] = nsd_defence_pkg::FAULT_BURST_END;
        defence_burst_end(int'(n) - 2, 600, done);
        if (!done) nsd_defence_pkg::defence_seq_kind[seq] = nsd_defence_pkg::FAULT_NONE;
      end
      if (!done) begin
        fail("no window lasted until the burst end");
        break;
      end
      defence_wait_outcome(seq, 3 * n);
      $display("%s: window %0d, %0d pairs in service: %s", test_name, seq,
               nsd_defence_pkg::defence_pairs[seq], defence_outcome(seq));
      expect_true(nsd_defence_pkg::defence_pairs[seq] == int'(n) - 1,
                  $sformatf("window %0d ended after %0d pairs, expected %0d", seq,
                            nsd_defence_pkg::defence_pairs[seq], n - 1));
      expect_true(nsd_defence_pkg::defence_cause[seq] == int'(CAUSE_ABORT),
                  $sformatf("window %0d ended %s, expected CAUSE_ABORT", seq,
                            defence_outcome(seq)));
    end
    $display("%s: %0d cycles", test_name, cycle);
    defence_summary();
  endtask

  // ---------------------------------------------------------------------------
  // Watchdog at the top level
  // ---------------------------------------------------------------------------
  // Start codes far from the optimum: the error shrinks, so nothing trips
  task automatic test_defence_wd_far_start();
    longint n;

    cfg.start_i[0] = 8'd60;
    cfg.start_q[0] = 8'd200;
    defence_start_watchdog();
    n = window_cycles();
    defence_wait_mode(0, MODE_TRACK, 150 * n);
    wait_verdicts(16, 16 * (n + 3000));
    $display("%s: start 60 200, TRACK at codes %0d %0d, %0d rollbacks, %0d parks, %0d cycles",
             test_name, dac_i[0], dac_q[0], nsd_loop_pkg::loop_rollbacks[0],
             nsd_loop_pkg::loop_parks[0], cycle);
    expect_true(nsd_loop_pkg::loop_rollbacks[0] == 0 && nsd_loop_pkg::loop_parks[0] == 0,
                "the watchdog tripped on a shrinking error");
    defence_expect_codes(0);
    defence_summary();
  endtask

  // A PA step in TRACK: one rollback to the saved codes, identification and a
  // new save
  task automatic test_defence_wd_track_step();
    localparam reg_addr_t ELEMENT_BLOCK = 14'h1100;
    localparam int        GOOD_I_WORD   = 'h05;
    localparam int        GOOD_Q_WORD   = 'h06;

    int unsigned good_i;
    int unsigned good_q;
    int unsigned new_good_i;
    int unsigned new_good_q;
    int          saves;
    longint      n;
    longint      stop;

    defence_start_watchdog();
    n = window_cycles();
    defence_wait_mode(0, MODE_TRACK, 150 * n);
    stop = cycle + 80 * n;
    while (nsd_loop_pkg::loop_saves[0] == 0 && cycle < stop) @(posedge clk);
    expect_true(nsd_loop_pkg::loop_saves[0] != 0, "no save in TRACK");
    reg_read(ELEMENT_BLOCK + reg_addr_t'(GOOD_I_WORD), good_i);
    reg_read(ELEMENT_BLOCK + reg_addr_t'(GOOD_Q_WORD), good_q);
    saves = int'(nsd_loop_pkg::loop_saves[0]);
    $display("%s: last good %0d %0d read after %0d saves, DAC %0d %0d", test_name, good_i,
             good_q, saves, dac_i[0], dac_q[0]);

    // the cubic optimum moves by about 15 codes on the I axis
    void'(nsd_plant_set_elem(0, "b3_re", nsd_plant_get(0, "b3_re") + 0.03));
    stop = cycle + 40 * n;
    while (nsd_loop_pkg::loop_rollbacks[0] + nsd_loop_pkg::loop_parks[0] == 0 && cycle < stop)
      @(posedge clk);
    expect_true(nsd_loop_pkg::loop_rollbacks[0] == 1, "no rollback after the PA step");
    #1;
    expect_true(int'(nsd_loop_pkg::loop_code[0][0]) == int'(good_i) &&
                int'(nsd_loop_pkg::loop_code[0][1]) == int'(good_q),
                $sformatf("committed %0d %0d after the rollback, last good %0d %0d",
                          nsd_loop_pkg::loop_code[0][0], nsd_loop_pkg::loop_code[0][1], good_i,
                          good_q));

    // The first load after the trip puts the saved codes on the DAC, unless
    // the first identification point around them was committed before the
    // grant, as the Controller Specification allows.
    stop = cycle + 4 * n;
    while (dac_load[0] !== 1'b1 && cycle < stop) @(posedge clk);
    #1;
    if (cycle >= stop) begin
      fail("no load after the rollback");
    end else begin
      int delta;
      delta = 1 << cfg.delta_log2;
      $display("%s: first load after the rollback at cycle %0d: %0d %0d, last good %0d %0d",
               test_name, cycle, dac_i[0], dac_q[0], good_i, good_q);
      expect_true((int'(dac_i[0]) == int'(good_i) || int'(dac_i[0]) == int'(good_i) + delta) &&
                  int'(dac_q[0]) == int'(good_q),
                  $sformatf("DAC %0d %0d after the rollback load, last good %0d %0d", dac_i[0],
                            dac_q[0], good_i, good_q));
    end

    // identification again, then TRACK and a new save
    defence_wait_mode(0, MODE_IDENTIFY, 4 * n);
    defence_wait_mode(0, MODE_TRACK, 150 * n);
    stop = cycle + 80 * n;
    while (int'(nsd_loop_pkg::loop_saves[0]) == saves && cycle < stop) @(posedge clk);
    cycles(100);
    reg_read(ELEMENT_BLOCK + reg_addr_t'(GOOD_I_WORD), new_good_i);
    reg_read(ELEMENT_BLOCK + reg_addr_t'(GOOD_Q_WORD), new_good_q);

    // TRACK finishes the approach at the track step
    wait_verdicts(32, 32 * (n + 3000));
    $display("%s: new last good %0d %0d, DAC %0d %0d, %0d saves, %0d rollbacks, %0d parks, %0d cycles",
             test_name, new_good_i, new_good_q, dac_i[0], dac_q[0], nsd_loop_pkg::loop_saves[0],
             nsd_loop_pkg::loop_rollbacks[0], nsd_loop_pkg::loop_parks[0], cycle);
    expect_true(int'(nsd_loop_pkg::loop_saves[0]) > saves, "no new save after the rollback");
    expect_true(nsd_loop_pkg::loop_rollbacks[0] == 1 && nsd_loop_pkg::loop_parks[0] == 0,
                $sformatf("%0d rollbacks and %0d parks for one PA step",
                          nsd_loop_pkg::loop_rollbacks[0], nsd_loop_pkg::loop_parks[0]));
    defence_expect_codes(0);
    expect_true(new_good_i != good_i, "last good kept the codes from before the PA step");
    expect_true(int'(new_good_i) - int'(dac_i[0]) <= 2 && int'(dac_i[0]) - int'(new_good_i) <= 2,
                "new last good far from the converged code");
    defence_summary();
  endtask

  // ---------------------------------------------------------------------------
  // Tests by name
  // ---------------------------------------------------------------------------
  task automatic run_defence_test(input string name, output bit known);
    known = 1'b1;
    nsd_defence_pkg::defence_clear();
    nsd_loop_pkg::loop_clear();
    case (name)
      "defence_reject_2k":      test_defence_reject(DEFENCE_WINDOWS);
      "defence_gain_step_16k":  test_defence_gain_steps(14);
      "defence_const_env":      test_defence_const_env(1'b0);
      "defence_const_env_loud": test_defence_const_env(1'b1);
      "defence_one_rail":       test_defence_one_rail();
      "defence_gain_converge":  test_defence_gain_converge();
      "defence_burst_end":      test_defence_burst_end();
      "defence_wd_far_start":   test_defence_wd_far_start();
      "defence_wd_track_step":  test_defence_wd_track_step();
      default:                  known = 1'b0;
    endcase
  endtask
