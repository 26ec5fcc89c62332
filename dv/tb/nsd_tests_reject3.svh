// =============================================================================
// nsd_tests_reject3.svh
// Rejection target judged against fault-free twins
// =============================================================================

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam real    REJECT3_CODE_ERROR  = 1.0;
  localparam longint REJECT3_FOREVER     = 64'd1_000_000_000;
  localparam int     REJECT3_CLEAN_AFTER = 2;
  localparam real    REJECT3_RAIL_OFFSET = 1000.0;

  // The kinds of this target, gain_close to burst_end
  localparam int     REJECT3_KINDS       = 12;

  // A lasting step is left out of the twin up to this many pairs after the
  // close, so that the twin's look-ahead block, tail guard and verdict see
  // none of it
  localparam int     REJECT3_KEEP_MARGIN = 464;

  int  reject3_step_pairs[4] = '{1, 20, 100, 1000};
  int  reject3_next_kind;
  real reject3_keep_db;
  real reject3_keep_last;
  real reject3_optimum[4][2];

  // ---------------------------------------------------------------------------
  // One fault in the open window
  // ---------------------------------------------------------------------------
  function automatic real reject3_step_db();
    real size;
    size = nsd_random_range(1, 0) != 0 ? 6.0 : 3.0;
    return nsd_random_range(1, 0) != 0 ? -size : size;
  endfunction

  // Receiver steps to the close, or lasting, pairs before the close. A lasting
  // step takes the level back to nominal when one is in place, so the gain
  // walks no further than one step.
  function automatic void reject3_gain_step(input bit keep, input int pairs, input real value,
                                            output longint first);
    longint n;
    longint last;

    n     = window_cycles();
    first = defence_sample(int'(n) - pairs);
    last  = keep ? REJECT3_FOREVER : defence_sample(int'(n) - 1);
    if (keep) begin
      void'(nsd_twin_pkg::nsd_plant_fault_twin("gain_step", 0, first, -1, value,
                                               pairs + REJECT3_KEEP_MARGIN));
      reject3_keep_db  += value;
      reject3_keep_last = value;
    end else begin
      void'(nsd_plant_fault("gain_step", 0, first, longint'(pairs), value));
    end
    nsd_twin_pkg::twin_add_span(first, last, keep ? nsd_twin_pkg::TWIN_GAIN_KEEP :
                                nsd_twin_pkg::TWIN_GAIN_CLOSE, pairs, 1'b1,
                                $sformatf("%.0f dB", value));
  endfunction

  function automatic void reject3_fault_y(input string kind, input int rail, input int pair,
                                          input int pairs, input real value, input int twin_kind,
                                          input string note, output longint first);
    first = defence_sample(pair);
    void'(nsd_plant_fault(kind, rail, first, longint'(pairs), value));
    nsd_twin_pkg::twin_add_span(first, first + pairs - 1, twin_kind, pairs, 1'b0, note);
  endfunction

  // Faults on x take effect one plant cycle after their start
  function automatic void reject3_fault_x(input string kind, input int pair, input int pairs,
                                          input real value, input int twin_kind,
                                          input string note, output longint first);
    first = defence_sample(pair);
    void'(nsd_plant_fault(kind, 0, first - 1, longint'(pairs), value));
    nsd_twin_pkg::twin_add_span(first, first + pairs - 1, twin_kind, pairs, 1'b0, note);
  endfunction

  task automatic reject3_inject(input int kind, output longint first);
    longint n;
    int     now;
    int     pair;
    int     pairs;
    int     seq;
    int     rail;
    real    value;

    n     = window_cycles();
    now   = nsd_defence_pkg::defence_open_count + 24;
    seq   = nsd_defence_pkg::defence_open_seq;
    first = REJECT3_FOREVER;
    case (kind)
      nsd_twin_pkg::TWIN_GAIN_CLOSE: begin
        pairs = reject3_step_pairs[nsd_random_range(3, 0)];
        value = reject3_step_db();
        reject3_gain_step(1'b0, pairs, value, first);
      end

      nsd_twin_pkg::TWIN_GAIN_KEEP: begin
        value = reject3_keep_db != 0.0 ? -reject3_keep_db : reject3_step_db();
        pairs = reject3_step_pairs[nsd_random_range(3, 0)];
        reject3_gain_step(1'b1, pairs, value, first);
      end

      nsd_twin_pkg::TWIN_GAIN_MID: begin
        pair  = nsd_random_range(int'(n) - 128, 128);
        value = reject3_step_db();
        reject3_fault_y("gain_step", 0, pair, int'(n) - pair, value, kind,
                        $sformatf("%.0f dB from pair %0d", value, pair), first);
      end

      // Both ADCs clip on a raised x, the observation ADC alone on a raised
      // receiver gain. A rail offset clips the pairs and changes nothing else.
      nsd_twin_pkg::TWIN_CLIP_BOTH: begin
        pairs = 2 << (2 * nsd_random_range(2, 0));
        pair  = nsd_random_range(int'(n) - pairs - 8, now);
        if (nsd_random_range(1, 0) != 0) begin
          reject3_fault_x("x_gain", pair, pairs, 3.0, kind,
                          $sformatf("x raised 3 times from pair %0d", pair), first);
        end else begin
          reject3_fault_y("dc_jump", RAIL_REF_I, pair, pairs, REJECT3_RAIL_OFFSET, kind,
                          $sformatf("rail offset from pair %0d", pair), first);
          reject3_fault_y("dc_jump", RAIL_OBS_I, pair, pairs, REJECT3_RAIL_OFFSET, kind,
                          $sformatf("rail offset from pair %0d", pair), first);
        end
      end
      nsd_twin_pkg::TWIN_CLIP_ONE: begin
        pairs = 2 << (2 * nsd_random_range(2, 0));
        pair  = nsd_random_range(int'(n) - pairs - 8, now);
        if (nsd_random_range(1, 0) != 0)
          reject3_fault_y("gain_step", 0, pair, pairs, 12.0, kind,
                          $sformatf("12 dB from pair %0d", pair), first);
        else
          reject3_fault_y("dc_jump", RAIL_OBS_I, pair, pairs, REJECT3_RAIL_OFFSET, kind,
                          $sformatf("rail offset from pair %0d", pair), first);
      end

      // tx_en low in mid-window aborts it
      nsd_twin_pkg::TWIN_TX_GAP: begin
        pair = nsd_random_range(int'(n) - 320, now);
        nsd_twin_pkg::twin_seq_marked[seq] = kind;
        while (nsd_defence_pkg::defence_open && nsd_defence_pkg::defence_open_seq == seq &&
               nsd_defence_pkg::defence_open_count < pair)
          @(posedge clk);
        if (!nsd_defence_pkg::defence_open || nsd_defence_pkg::defence_open_seq != seq) begin
          nsd_twin_pkg::twin_seq_marked[seq] = nsd_twin_pkg::TWIN_NONE;
        end else begin
          #1 tx_en = 1'b0;
          cycles(nsd_random_range(400, 100));
          set_tx(1'b1);
        end
      end

      // x = 0 with tx_en high
      nsd_twin_pkg::TWIN_GAP: begin
        pairs = nsd_random_range(1, 0) != 0 ? 300 : 56;
        pair  = nsd_random_range(int'(n) - pairs - 8, now);
        reject3_fault_x("gap", pair, pairs, 0.0, kind, $sformatf("from pair %0d", pair), first);
      end

      nsd_twin_pkg::TWIN_IDLE: begin
        value = nsd_random_range(1, 0) != 0 ? 0.02 : 0.22;
        reject3_fault_x("idle", now, int'(n) - now, value, kind,
                        $sformatf("x scaled by %.2f", value), first);
      end

      nsd_twin_pkg::TWIN_CONST_ENV: begin
        pair = nsd_random_range(1, 0) != 0 ? now : 5 * int'(n) / 8;
        reject3_fault_x("const_env", pair, int'(n) - pair, 0.25, kind,
                        $sformatf("from pair %0d", pair), first);
      end

      nsd_twin_pkg::TWIN_DC_JUMP: begin
        if (nsd_random_range(1, 0) != 0) begin
          pairs = nsd_random_range(256, 64);
          value = real'(nsd_random_range(100, 40));
          if (nsd_random_range(1, 0) != 0) value = -value;
        end else begin
          pairs = int'(n) / 16;
          value = 8.0;
        end
        pair = nsd_random_range(int'(n) - pairs - 8, now);
        rail = nsd_random_range(RAILS - 1, 0);
        reject3_fault_y("dc_jump", rail, pair, pairs, value, kind,
                        $sformatf("%.0f counts from pair %0d", value, pair), first);
      end

      // tx_en falls after pair N - 2, so the burst ends one pair before the close
      nsd_twin_pkg::TWIN_BURST_END: begin
        bit done;
        nsd_twin_pkg::twin_seq_marked[seq] = kind;
        defence_burst_end(int'(n) - 2, nsd_random_range(800, 200), done);
        if (!done) nsd_twin_pkg::twin_seq_marked[seq] = nsd_twin_pkg::TWIN_NONE;
      end

      default: fail($sformatf("no fault of kind %0d", kind));
    endcase
  endtask

  // Kinds in turn, so that every kind gets its share of the faulty windows
  function automatic int reject3_kind();
    int kind;
    kind = reject3_next_kind;
    reject3_next_kind = reject3_next_kind % (REJECT3_KINDS - 1) + 1;
    return kind;
  endfunction

  // Places one fault in the open window, then waits for its close. A fault
  // whose window ended before it started is dropped.
  task automatic reject3_faulty_window(input int kind, output bit cut);
    longint first;
    int     seq;

    seq = nsd_defence_pkg::defence_open_seq;
    reject3_inject(kind, first);
    while (nsd_defence_pkg::defence_open && nsd_defence_pkg::defence_open_seq == seq)
      @(posedge clk);
    #1;
    cut = nsd_defence_pkg::defence_pairs[seq] < int'(window_cycles());
    if (cut) begin
      nsd_twin_pkg::twin_cut(longint'(nsd_plant_get(0, "cycle")));
      if (kind == nsd_twin_pkg::TWIN_GAIN_KEEP && first >= longint'(nsd_plant_get(0, "cycle")))
        reject3_keep_db -= reject3_keep_last;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Start and results
  // ---------------------------------------------------------------------------
  task automatic reject3_start(input int log2n);
    void'(nsd_plant_set("snr_db", 35.0));
    nsd_twin_pkg::twin_clear();
    nsd_twin_pkg::twin_on = 1'b1;
    reject3_next_kind     = 1;
    reject3_keep_db       = 0.0;
    reject3_keep_last     = 0.0;
    loop_cfg(log2n);
    loop_strobe_on = 1'b1;
    for (int e = 0; e < ELEMENTS; e++) begin
      reject3_optimum[e][0] = nsd_plant_get(e, "lsq_opt_i");
      reject3_optimum[e][1] = nsd_plant_get(e, "lsq_opt_q");
    end
    start_engine();
  endtask

  function automatic void reject3_final_error(input bit check);
    for (int e = 0; e < ELEMENTS; e++) begin
      real error_i;
      real error_q;
      error_i = real'(dac_i[e]) - reject3_optimum[e][0];
      error_q = real'(dac_q[e]) - reject3_optimum[e][1];
      $display("%s: element %0d codes %0d %0d, least-squares optimum %.2f %.2f, error %.2f %.2f LSB (limit %.1f), mode %0d, %0d rollbacks",
               test_name, e, dac_i[e], dac_q[e], reject3_optimum[e][0], reject3_optimum[e][1],
               error_i, error_q, REJECT3_CODE_ERROR, nsd_loop_pkg::loop_mode[e],
               nsd_loop_pkg::loop_rollbacks[e]);
      if (check && (error_i > REJECT3_CODE_ERROR || error_i < -REJECT3_CODE_ERROR ||
                    error_q > REJECT3_CODE_ERROR || error_q < -REJECT3_CODE_ERROR))
        fail($sformatf("element %0d: final error %.2f %.2f LSB", e, error_i, error_q));
    end
  endfunction

  function automatic void reject3_counts(input int kinds = REJECT3_KINDS);
    $display("%s: %0d windows, %0d faulty (%.1f%%), %0d rejected by the qualifier or solver, %0d twins equal to the faulty window",
             test_name, nsd_twin_pkg::twin_verdicts, nsd_twin_pkg::twin_faulty,
             nsd_twin_pkg::twin_verdicts == 0 ? 0.0 :
             100.0 * nsd_twin_pkg::twin_faulty / nsd_twin_pkg::twin_verdicts,
             nsd_twin_pkg::twin_rejected + nsd_twin_pkg::twin_unsolved,
             nsd_twin_pkg::twin_identical);
    $display("%s: faulty windows accepted %0d, applied code differs from the twin's %0d, code changed %0d (%0d results dropped before the controller)",
             test_name, nsd_twin_pkg::twin_accepted, nsd_twin_pkg::twin_differs,
             nsd_twin_pkg::twin_changed, nsd_twin_pkg::twin_not_taken);
    for (int kind = 1; kind < kinds; kind++)
      $display("%s: %12s %4d windows, %4d rejected, %4d accepted, %4d differ, %4d changed",
               test_name, nsd_twin_pkg::TWIN_NAMES[kind], nsd_twin_pkg::twin_kind_windows[kind],
               nsd_twin_pkg::twin_kind_rejected[kind], nsd_twin_pkg::twin_kind_accepted[kind],
               nsd_twin_pkg::twin_kind_differs[kind], nsd_twin_pkg::twin_kind_changed[kind]);
    for (int e = 0; e < ELEMENTS; e++)
      $display("%s: element %0d one window's r3 noise %.2f LSB rms per axis", test_name, e,
               nsd_twin_pkg::twin_noise(e));
    if (nsd_twin_pkg::twin_differs != 0)
      fail($sformatf("%0d accepted faulty windows lead to a code other than their twin's",
                     nsd_twin_pkg::twin_differs));
    if (nsd_twin_pkg::twin_errors != 0)
      fail($sformatf("%0d twin checker errors", nsd_twin_pkg::twin_errors));
    if (nsd_twin_pkg::nsd_obs_twin_errors() != 0 || nsd_twin_pkg::nsd_loop_twin_errors() != 0)
      fail("a twin was lost in the reference models");
    if (nsd_loop_pkg::loop_mismatches != 0)
      fail($sformatf("%0d loop checker mismatches", nsd_loop_pkg::loop_mismatches));
  endfunction

  // ---------------------------------------------------------------------------
  // Rejection target: windows at N, a quarter of them faulty
  // ---------------------------------------------------------------------------
  // A faulty window is followed by a clean one, so that no twin holds a fault
  // of the window before. A window after a clean one is made faulty while
  // fewer than a quarter of the windows so far carry a fault. Faults dropped
  // with their window count against that quarter, so it is counted from the
  // verdicts and not from the faults placed.
  task automatic test_reject3_target(input int log2n, input int windows);
    int     last_seq;
    int     skip;
    int     planned;
    int     cut_count;
    bit     found;
    longint start;
    longint limit;

    reject3_start(log2n);
    start     = cycle;
    limit     = longint'(windows) * (window_cycles() + 512) * 2;
    last_seq  = -1;
    skip      = 0;
    planned   = 0;
    cut_count = 0;
    while ((nsd_twin_pkg::twin_verdicts < windows ||
            4 * nsd_twin_pkg::twin_faulty < nsd_twin_pkg::twin_verdicts) && cycle - start < limit) begin
      bit cut;

      defence_next_window(last_seq, 2, 4 * window_cycles(), found);
      if (!found) break;
      last_seq = nsd_defence_pkg::defence_open_seq;
      if (skip > 0) begin
        skip--;
        continue;
      end
      if (4 * nsd_twin_pkg::twin_faulty >= nsd_twin_pkg::twin_verdicts) continue;
      planned++;
      reject3_faulty_window(reject3_kind(), cut);
      if (cut) cut_count++;
      skip = 1;
    end
    if (nsd_twin_pkg::twin_verdicts < windows)
      fail($sformatf("only %0d of %0d windows", nsd_twin_pkg::twin_verdicts, windows));
    else if (4 * nsd_twin_pkg::twin_faulty < nsd_twin_pkg::twin_verdicts)
      fail($sformatf("only %0d of %0d windows faulty", nsd_twin_pkg::twin_faulty,
                     nsd_twin_pkg::twin_verdicts));
    $display("%s: N = %0d, %0d windows with %0d faulty (%.1f%%), %0d faults placed, %0d windows cut short, %0d cycles",
             test_name, 1 << log2n, nsd_twin_pkg::twin_verdicts, nsd_twin_pkg::twin_faulty,
             100.0 * nsd_twin_pkg::twin_faulty / nsd_twin_pkg::twin_verdicts, planned, cut_count,
             cycle - start);
    loop_strobe_on = 1'b0;
    cycles(4000);
    reject3_counts();
    reject3_final_error(1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Receiver steps at long windows
  // ---------------------------------------------------------------------------
  // Each step size in turn, ending at the close and lasting, once every
  // element adapts, with clean windows between them.
  task automatic test_reject3_steps(input int log2n);
    int     last_seq;
    int     attempts;
    bit     found;
    longint limit;

    reject3_start(log2n);
    attempts = 0;
    limit = 200 * ELEMENTS * window_cycles();
    for (int e = 0; e < ELEMENTS; e++) defence_wait_mode(e, MODE_ADAPT, limit);
    last_seq = -1;
    for (int index = 0; index < 8 && !test_failed; index++) begin
      bit     cut;
      longint first;
      int     seq;

      for (int clean = 0; clean <= REJECT3_CLEAN_AFTER; clean++) begin
        defence_next_window(last_seq, 2, 4 * window_cycles(), found);
        if (!found) break;
        last_seq = nsd_defence_pkg::defence_open_seq;
      end
      if (!found) begin
        fail("no window opened");
        break;
      end
      seq = nsd_defence_pkg::defence_open_seq;
      if (index % 2 == 0) begin
        reject3_gain_step(1'b0, reject3_step_pairs[index / 2], reject3_step_db(), first);
      end else begin
        real value;
        value = reject3_keep_db != 0.0 ? -reject3_keep_db : reject3_step_db();
        reject3_gain_step(1'b1, reject3_step_pairs[index / 2], value, first);
      end
      while (nsd_defence_pkg::defence_open && nsd_defence_pkg::defence_open_seq == seq)
        @(posedge clk);
      #1;
      if (nsd_defence_pkg::defence_pairs[seq] < int'(window_cycles())) begin
        $display("%s: window %0d ended early, step tried again", test_name, seq);
        nsd_twin_pkg::twin_cut(longint'(nsd_plant_get(0, "cycle")));
        if (index % 2 == 1 && first >= longint'(nsd_plant_get(0, "cycle")))
          reject3_keep_db -= reject3_keep_last;
        attempts++;
        if (attempts > 16) fail("steps cut short 16 times");
        else index--;
      end
    end
    for (int clean = 0; clean <= REJECT3_CLEAN_AFTER; clean++) begin
      defence_next_window(last_seq, 2, 4 * window_cycles(), found);
      last_seq = nsd_defence_pkg::defence_open_seq;
    end
    loop_strobe_on = 1'b0;
    cycles(4000);
    $display("%s: N = %0d, %0d cycles", test_name, 1 << log2n, cycle);
    reject3_counts();
    reject3_final_error(1'b0);
  endtask

  task automatic run_reject3_test(input string name, output bit known);
    known = 1'b1;
    nsd_random_seed(seed);
    case (name)
      "reject3_target_1k":  test_reject3_target(10, 2000);
      "reject3_steps_16k":  test_reject3_steps(14);
      "reject3_steps_64k":  test_reject3_steps(16);
      default:              run_reject4_test(name, known);
    endcase
  endtask
