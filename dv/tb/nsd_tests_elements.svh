// =============================================================================
// nsd_tests_elements.svh
// Four-element round robin and skew search tests
// =============================================================================

  // ---------------------------------------------------------------------------
  // Element test settings
  // ---------------------------------------------------------------------------
  localparam int ELEM_UPDATE_TARGET = 10;
  localparam int SKEW_TOLERANCE     = 1;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic bit elem_build_ok();
    if (ELEMENTS != 4) fail("the test needs the four-element build");
    return ELEMENTS == 4;
  endfunction

  function automatic void elem_report(input string name);
    for (int e = 0; e < ELEMENTS; e++) begin
      $display("%s: element %0d %0d verdicts, %0d accepted, %0d solved, %0d poor fits, %0d updates, %0d switches to it, %0d alarm events, %0d priority picks, %0d bank writes",
               name, e, nsd_elem_pkg::elem_verdicts[e], nsd_elem_pkg::elem_accepts[e],
               nsd_elem_pkg::elem_solved[e], nsd_elem_pkg::elem_poor_fit[e],
               nsd_elem_pkg::elem_updates[e], nsd_elem_pkg::elem_switches_to[e],
               nsd_elem_pkg::elem_alarm_events[e], nsd_elem_pkg::elem_priority_picks[e],
               nsd_elem_pkg::elem_bank_writes[e]);
    end
    $display("%s: %0d switches, longest dwell %0d verdicts and %0d results, %0d loads in SKEW, %0d cycles",
             name, nsd_elem_pkg::elem_switches, nsd_elem_pkg::elem_dwell_verdicts_max,
             nsd_elem_pkg::elem_dwell_results_max, nsd_elem_pkg::elem_skew_loads, cycle);
    expect_true(nsd_elem_pkg::elem_bank_faults == 0, $sformatf(
                "%0d bank writes while the switch was away from the element",
                nsd_elem_pkg::elem_bank_faults));
    expect_true(nsd_elem_pkg::elem_port_faults == 0, $sformatf(
                "%0d observed-element or blank mismatches", nsd_elem_pkg::elem_port_faults));
    if (nsd_loop_pkg::loop_mismatches != 0)
      fail($sformatf("%0d loop checker mismatches", nsd_loop_pkg::loop_mismatches));
  endfunction

  // Completion flags of forked watchers
  bit elem_done[4];

  task automatic wait_until(input string what, input longint limit, input int flag);
    longint stop = cycle + limit;
    while (!elem_done[flag] && cycle < stop) @(posedge clk);
    if (!elem_done[flag]) fail($sformatf("%s not within %0d cycles", what, limit));
  endtask

  // Residuals far apart, so that every solved window can be told by its r3
  function automatic void elem_distinct_plants();
    real b3_re[4] = '{-0.02, -0.08, -0.14, -0.20};
    real b3_im[4] = '{0.04, -0.03, 0.06, -0.06};
    for (int e = 0; e < ELEMENTS; e++) begin
      void'(nsd_plant_set_elem(e, "b3_re", b3_re[e]));
      void'(nsd_plant_set_elem(e, "b3_im", b3_im[e]));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Switches with the longest tx_en delay
  // ---------------------------------------------------------------------------
  // The settle blank of a switch must cover the pairs sampled after it, 63
  // cycles behind the event. The observation checker compares every pair, tag,
  // outcome and snapshot with the model across each switch, and each solved
  // window must show its own element's residual.
  task automatic test_elem_switch_delay(input int switches);
    real mean_re[4];
    real mean_im[4];
    int  count  [4];

    if (!elem_build_ok()) return;
    elem_distinct_plants();
    cfg.tx_delay      = 6'd63;
    cfg.dwell_results = 8'd3;
    cfg.dwell_windows = 8'd6;
    start_engine();
    fork
      begin
        while (nsd_elem_pkg::elem_switches < switches) @(posedge clk);
        elem_done[0] = 1'b1;
      end
    join_none
    wait_until($sformatf("%0d switches", switches), longint'(switches) * 12 * window_cycles() +
               40_000, 0);
    expect_switch_outcomes(1'b1);

    foreach (count[e]) begin
      mean_re[e] = 0.0;
      mean_im[e] = 0.0;
      count[e]   = 0;
    end
    foreach (nsd_elem_pkg::elem_results[index]) begin
      nsd_elem_pkg::elem_result_t result = nsd_elem_pkg::elem_results[index];
      if (result.status != int'(RES_OK)) continue;
      mean_re[result.elem] += real'(result.r3_re) / 1048576.0;
      mean_im[result.elem] += real'(result.r3_im) / 1048576.0;
      count[result.elem]++;
    end
    for (int e = 0; e < ELEMENTS; e++) begin
      expect_true(count[e] != 0, $sformatf("no solved window of element %0d", e));
      if (count[e] != 0) begin
        mean_re[e] /= count[e];
        mean_im[e] /= count[e];
      end
      $display("%s: element %0d mean r3 %.4f %.4f over %0d windows, plant cubic residual %.4f %.4f",
               test_name, e, mean_re[e], mean_im[e], count[e], nsd_plant_get(e, "r3_re"),
               nsd_plant_get(e, "r3_im"));
    end

    // Means lie at least 0.09 apart. The r3 of one 1,024-pair window scatters
    // by about 0.008 rms, so a window must lie within 0.035 of its own mean
    // and nearer to it than to any other.
    foreach (nsd_elem_pkg::elem_results[index]) begin
      nsd_elem_pkg::elem_result_t result = nsd_elem_pkg::elem_results[index];
      real re;
      real im;
      real own;
      int  nearest = result.elem;
      if (result.status != int'(RES_OK)) continue;
      re  = real'(result.r3_re) / 1048576.0;
      im  = real'(result.r3_im) / 1048576.0;
      own = (re - mean_re[result.elem]) ** 2 + (im - mean_im[result.elem]) ** 2;
      for (int e = 0; e < ELEMENTS; e++) begin
        if ((re - mean_re[e]) ** 2 + (im - mean_im[e]) ** 2 < own) nearest = e;
      end
      expect_true(own < 0.035 * 0.035 && nearest == result.elem, $sformatf(
                  "window %0d of element %0d has r3 %.4f %.4f, nearest element %0d", result.seq,
                  result.elem, re, im, nearest));
    end
    elem_report(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // One element always rejected, one in lasting alarm
  // ---------------------------------------------------------------------------
  // Element 1 drives the observation ADC into its rails, so every window fails
  // the clip limit. Element 2 has no Q axis, so its Jacobian is singular and
  // every identification fails. Elements 0 and 3 must keep adapting.
  task automatic test_elem_starve(input int updates);

    if (!elem_build_ok()) return;
    void'(nsd_plant_set_elem(1, "gain", 4.0));
    void'(nsd_plant_set_elem(2, "q_axis_gain", 0.0));
    cfg.boundary_load_en = 1'b1;
    cfg.dwell_results    = 8'd4;
    cfg.dwell_windows    = 8'd8;
    cfg.ident_holdoff    = 8'd2;

    // A rotation has det/|J|^2 = 0.5. A dead axis leaves noise, near 0.1 of
    // a live column when measured 16 codes either side.
    cfg.jac_tau    = 16'h4000;
    cfg.delta_log2 = 3'd4;
    loop_strobe_on       = 1'b1;
    start_engine();
    fork
      begin
        while (nsd_elem_pkg::elem_updates[0] < updates || nsd_elem_pkg::elem_updates[3] < updates ||
               nsd_elem_pkg::elem_alarm_events[2] < 2)
          @(posedge clk);
        elem_done[0] = 1'b1;
      end
    join_none
    wait_until("updates of the served elements", 800 * window_cycles(), 0);
    loop_strobe_on = 1'b0;

    expect_true(nsd_elem_pkg::elem_accepts[1] == 0, "a window of the clipping element passed");
    expect_true(nsd_elem_pkg::elem_switches_to[1] >= 2, "the rejected element was not served twice");
    expect_true(nsd_elem_pkg::elem_dwell_verdicts_max <= int'(cfg.dwell_windows) + 2, $sformatf(
                "a dwell ran %0d windows, limit %0d", nsd_elem_pkg::elem_dwell_verdicts_max,
                cfg.dwell_windows));
    expect_true(nsd_elem_pkg::elem_alarm_events[2] >= 2, "no lasting alarm on element 2");
    expect_true(nsd_elem_pkg::elem_priority_picks[2] <= nsd_elem_pkg::elem_alarm_events[2],
                $sformatf("%0d priority picks for %0d alarm events",
                          nsd_elem_pkg::elem_priority_picks[2],
                          nsd_elem_pkg::elem_alarm_events[2]));
    expect_true(nsd_loop_pkg::loop_mode[2] == int'(MODE_IDENTIFY), "element 2 left IDENTIFY");

    // Picks on top of the round robin, at most one per alarm event
    for (int e = 0; e < ELEMENTS; e++) begin
      expect_true(nsd_elem_pkg::elem_switches_to[2] <= nsd_elem_pkg::elem_switches_to[e] +
                  nsd_elem_pkg::elem_alarm_events[2] + 1, $sformatf(
                  "element 2 in alarm observed %0d times, element %0d %0d times",
                  nsd_elem_pkg::elem_switches_to[2], e, nsd_elem_pkg::elem_switches_to[e]));
    end
    for (int e = 0; e < ELEMENTS; e += 3) begin
      expect_true(nsd_elem_pkg::elem_updates[e] >= updates, $sformatf(
                  "element %0d made %0d updates, wanted %0d", e, nsd_elem_pkg::elem_updates[e],
                  updates));
    end
    elem_report(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // Bank writes with loads in TX-off gaps and at boundaries
  // ---------------------------------------------------------------------------
  // Grants reach every element with a pending code, so elements that are not
  // observed load too. The checker flags a bank write away from its element.
  task automatic test_elem_bank_settle(input int gaps);
    longint n = window_cycles();

    if (!elem_build_ok()) return;
    cfg.boundary_load_en = 1'b1;
    cfg.dwell_results    = 8'd3;
    cfg.dwell_windows    = 8'd6;
    start_engine();
    repeat (gaps) begin
      cycles(nsd_random_range(int'(n), int'(4 * n)));
      if (nsd_random_range(0, 2) == 0) begin
        @(posedge clk);
        #1 load_strobe = 1'b1;
        @(posedge clk);
        #1 load_strobe = 1'b0;
      end else begin
        set_tx(1'b0);
        cycles(nsd_random_range(int'(cfg.load_guard) + 50, 1200));
        set_tx(1'b1);
      end
    end
    for (int e = 0; e < ELEMENTS; e++) begin
      expect_true(nsd_elem_pkg::elem_bank_writes[e] != 0, $sformatf(
                  "bank %0d never written", e));
    end
    expect_true(nsd_elem_pkg::elem_switches >= 4, "fewer than four switches");
    elem_report(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // Convergence of all four elements
  // ---------------------------------------------------------------------------
  task automatic elem_converge_watch(input int elem, input int window_limit, output int updates,
                                     output real optimum[2]);
    int first;
    int results;
    int first_result;
    int history[$][3];

    wait_mode(elem, MODE_ADAPT, 400 * window_cycles());
    first        = int'(nsd_elem_pkg::elem_updates[elem]);
    results      = int'(nsd_elem_pkg::elem_solved[elem]);
    first_result = nsd_loop_pkg::loop_results.size();
    history.push_back('{0, int'(dac_i[elem]), int'(dac_q[elem])});
    while (int'(nsd_elem_pkg::elem_solved[elem]) - results < window_limit && !test_failed) begin
      @(posedge clk);
      if (dac_load[elem])
        history.push_back('{int'(nsd_elem_pkg::elem_updates[elem]) - first, int'(dac_i[elem]),
                            int'(dac_q[elem])});
    end

    if (fit_optimum(elem, first_result, optimum) < 4)
      fail($sformatf("element %0d has too few windows near its final codes", elem));
    updates = -1;
    foreach (history[i]) begin
      real dist_i = real'(history[i][1]) - optimum[0];
      real dist_q = real'(history[i][2]) - optimum[1];
      if (dist_i <= 0.5 && dist_i >= -0.5 && dist_q <= 0.5 && dist_q >= -0.5) begin
        updates = history[i][0];
        break;
      end
    end
  endtask

  task automatic test_elem_converge(input int log2n, input int window_limit);
    int  updates [4];
    real optimum [4][2];
    int  worst = 0;

    if (!elem_build_ok()) return;
    void'(nsd_plant_set("snr_db", 35.0));
    loop_cfg(log2n);
    loop_strobe_on = 1'b1;
    start_engine();
    fork
      elem_converge_watch(0, window_limit, updates[0], optimum[0]);
      elem_converge_watch(1, window_limit, updates[1], optimum[1]);
      elem_converge_watch(2, window_limit, updates[2], optimum[2]);
      elem_converge_watch(3, window_limit, updates[3], optimum[3]);
    join
    loop_strobe_on = 1'b0;

    for (int e = 0; e < ELEMENTS; e++) begin
      $display("%s: element %0d fit optimum %.2f %.2f, plant cubic optimum %.2f %.2f, codes %0d %0d, %0d updates to the half-LSB floor (target %0d)",
               test_name, e, optimum[e][0], optimum[e][1], nsd_plant_get(e, "opt_i"),
               nsd_plant_get(e, "opt_q"), dac_i[e], dac_q[e], updates[e], ELEM_UPDATE_TARGET);
      if (updates[e] < 0) fail($sformatf("element %0d never reached the half-LSB floor", e));
      else if (updates[e] > worst) worst = updates[e];
    end
    expect_true(worst <= ELEM_UPDATE_TARGET, $sformatf("%0d updates to the floor, target %0d",
                                                       worst, ELEM_UPDATE_TARGET));
    elem_report(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // Skew search
  // ---------------------------------------------------------------------------
  // Coherence falls by about 1.2e-4 per squared code from the plant's best
  // code (central-difference delay of the OFDM stimulus, 1/64 sample a code).
  // At the default margin of 2.4e-4 a centre two codes off loses to its
  // neighbour by 3.7e-4, so the search must end within one code of the best.
  int skew_found[4];

  // No code change while an element searches. A load of the unchanged start
  // codes after the enable is allowed.
  task automatic skew_watch(input int elem, input longint limit);
    logic [CODE_W-1:0] code_i;
    logic [CODE_W-1:0] code_q;
    longint            stop = cycle + limit;

    while (nsd_loop_pkg::loop_mode[elem] != int'(MODE_SKEW) && cycle < stop) @(posedge clk);
    code_i = dac_i[elem];
    code_q = dac_q[elem];
    while (nsd_loop_pkg::loop_mode[elem] == int'(MODE_SKEW) && cycle < stop) begin
      @(posedge clk);
      expect_true(dac_i[elem] == code_i && dac_q[elem] == code_q, $sformatf(
                  "element %0d DAC code changed during its skew search", elem));
    end
    if (nsd_loop_pkg::loop_mode[elem] == int'(MODE_SKEW))
      fail($sformatf("element %0d still in SKEW after %0d cycles", elem, limit));
    elem_done[elem] = 1'b1;
  endtask

  task automatic skew_read(input int elem);
    int unsigned value;
    reg_read(REG_ELEM_BASE + reg_addr_t'(elem) * REG_ELEM_STRIDE + ELEM_SKEW_CODE_OFFSET, value);
    skew_found[elem] = int'(value);
  endtask

  function automatic void skew_judge(input int elem, input int start);
    int best = int'(nsd_plant_get(0, "skew_best"));
    int off = skew_found[elem] - best;
    $display("%s: element %0d search from code %0d found code %0d, best code %0d, tolerance %0d",
             test_name, elem, start, skew_found[elem], best, SKEW_TOLERANCE);
    expect_true(off <= SKEW_TOLERANCE && off >= -SKEW_TOLERANCE, $sformatf(
                "element %0d search from %0d ended at %0d, best code %0d", elem, start,
                skew_found[elem], best));
  endfunction

  // One element, searched again from each start code
  task automatic test_skew_starts();
    int starts[3] = '{22, 43, 31};

    cfg.skew_en = 1'b1;
    write_config();
    set_tx(1'b1);
    foreach (starts[index]) begin
      elem_done[0] = 1'b0;
      cfg.skew_start[0] = SKEW_W'(starts[index]);
      reg_write(REG_SKEW_START_BASE, cfg.skew_start[0]);
      cfg.enable = 1;
      fork
        skew_watch(0, 200 * window_cycles());
      join_none
      reg_write(REG_CTRL, ctrl_word());
      wait_until("end of the skew search", 201 * window_cycles(), 0);
      skew_read(0);
      skew_judge(0, starts[index]);
      cfg.enable = 0;
      reg_write(REG_CTRL, ctrl_word());
    end
    elem_report(test_name);
  endtask

  // Four elements searching at once through the round robin
  task automatic test_skew_elements();
    int starts[4] = '{22, 27, 38, 42};

    if (!elem_build_ok()) return;
    cfg.skew_en = 1'b1;
    foreach (starts[e]) cfg.skew_start[e] = SKEW_W'(starts[e]);
    fork
      skew_watch(0, 600 * window_cycles());
      skew_watch(1, 600 * window_cycles());
      skew_watch(2, 600 * window_cycles());
      skew_watch(3, 600 * window_cycles());
    join_none
    start_engine();
    while (!(elem_done[0] && elem_done[1] && elem_done[2] && elem_done[3])) @(posedge clk);
    for (int e = 0; e < ELEMENTS; e++) begin
      skew_read(e);
      skew_judge(e, starts[e]);
    end
    elem_report(test_name);
  endtask

  // Poor-fit limit set just above the aligned residual, search started 10
  // codes off, where every window is a poor fit
  task automatic test_skew_poor_fit();
    int unsigned resid_sum = 0;
    int          resid_count = 0;
    int          first;
    int          poor_before;

    // Aligned residual, measured at the best code
    cfg.skew_start[0] = SKEW_W'(32);
    start_engine();
    first = nsd_elem_pkg::elem_results.size();
    wait_verdicts(8, 10 * window_cycles() + 20_000);
    for (int index = first; index < nsd_elem_pkg::elem_results.size(); index++) begin
      if (nsd_elem_pkg::elem_results[index].status inside {int'(RES_OK), int'(RES_RESIDUAL)}) begin
        resid_sum += nsd_elem_pkg::elem_results[index].resid;
        resid_count++;
      end
    end
    if (resid_count == 0) begin
      fail("no solved window at the best code");
      return;
    end
    cfg.resid_max = 16'(3 * resid_sum / resid_count);
    $display("%s: aligned residual %0d of 2^-16 over %0d windows, limit set to %0d", test_name,
             resid_sum / resid_count, resid_count, cfg.resid_max);

    // Search from 10 codes below
    cfg.enable = 0;
    reg_write(REG_CTRL, ctrl_word());
    cfg.skew_en       = 1'b1;
    cfg.skew_start[0] = SKEW_W'(22);
    write_config();
    poor_before = nsd_elem_pkg::elem_poor_fit[0];
    cfg.enable = 1;
    fork
      skew_watch(0, 200 * window_cycles());
    join_none
    reg_write(REG_CTRL, ctrl_word());
    wait_until("end of the skew search", 201 * window_cycles(), 0);
    skew_read(0);
    skew_judge(0, 22);
    $display("%s: %0d poor fits during the search", test_name,
             nsd_elem_pkg::elem_poor_fit[0] - poor_before);
    expect_true(nsd_elem_pkg::elem_poor_fit[0] > poor_before, "no poor fit at the start code");
    elem_report(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  task automatic run_element_test(input string name, output bit known);
    known = 1'b1;
    nsd_random_seed(seed);
    case (name)
      "elem_switch_delay": test_elem_switch_delay(16);
      "elem_starve":       test_elem_starve(8);
      "elem_bank_settle":  test_elem_bank_settle(24);
      "elem_converge_16k": test_elem_converge(14, 30);
      "skew_starts":       test_skew_starts();
      "skew_elements":     test_skew_elements();
      "skew_poor_fit":     test_skew_poor_fit();
      default:             known = 1'b0;
    endcase
  endtask
