// =============================================================================
// nsd_tests_elem_targets.svh
// Accuracy and stability targets of the four-element build
// =============================================================================

  // ---------------------------------------------------------------------------
  // Four-element target settings
  // ---------------------------------------------------------------------------
  localparam real ELEM_TARGET_A3_LSB       = 1.0 / 2048.0;
  localparam real ELEM_TARGET_ACCURACY_LSB = 0.125;
  localparam int  ELEM_TARGET_STEP_MAX     = 15;
  localparam int  ELEM_TARGET_STABLE       = 64;
  localparam int  ELEM_TARGET_TRIM_WINDOWS = 8;
  localparam int  ELEM_TARGET_SEQ_LIMIT    = 256;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  task automatic elem_target_wait_solved(input int elem, input int count, input longint limit);
    longint stop;
    int     first;

    stop  = cycle + limit;
    first = int'(nsd_elem_pkg::elem_solved[elem]);
    while (int'(nsd_elem_pkg::elem_solved[elem]) - first < count && cycle < stop && !test_failed)
      @(posedge clk);
    if (int'(nsd_elem_pkg::elem_solved[elem]) - first < count)
      fail($sformatf("element %0d solved %0d of %0d windows within %0d cycles", elem,
                     int'(nsd_elem_pkg::elem_solved[elem]) - first, count, limit));
  endtask

  task automatic elem_target_wait_all(input int count, input longint limit);
    fork
      elem_target_wait_solved(0, count, limit);
      elem_target_wait_solved(1, count, limit);
      elem_target_wait_solved(2, count, limit);
      elem_target_wait_solved(3, count, limit);
    join
  endtask

  // ---------------------------------------------------------------------------
  // Accuracy of every solved window against the double-precision fit
  // ---------------------------------------------------------------------------
  // Runs at the smallest supported a3 per code, where 1/8 LSB-equivalent is
  // tightest. The window sequence number keys the pair file, so the run must
  // open fewer than 256 windows.
  task automatic test_elem_target_accuracy(input int log2n, input int per_element);
    string pair_path;
    string command;
    int    result_file;
    int    rc;
    int    failures;

    if (!elem_build_ok()) return;
    pair_path = "elem_pairs.txt";
    void'(nsd_plant_set("a3_lsb", ELEM_TARGET_A3_LSB));
    loop_cfg(log2n);
    cfg.dwell_results = 8'd3;
    cfg.dwell_windows = 8'd6;
    loop_strobe_on    = 1'b1;
    nsd_loop_pkg::loop_pair_file = $fopen(pair_path, "w");
    start_engine();
    elem_target_wait_all(per_element, longint'(per_element) * 12 * (window_cycles() + 3000));
    loop_strobe_on = 1'b0;
    set_tx(1'b0);
    cycles(1000);
    $fclose(nsd_loop_pkg::loop_pair_file);
    nsd_loop_pkg::loop_pair_file = 0;
    expect_true(obs_verdicts < ELEM_TARGET_SEQ_LIMIT, $sformatf(
                "%0d windows opened, so sequence numbers repeat in the pair file", obs_verdicts));

    // One reference run per element
    failures = 0;
    for (int e = 0; e < ELEMENTS; e++) begin
      string result_path;
      int    count;

      result_path = $sformatf("elem_results_%0d.txt", e);
      result_file = $fopen(result_path, "w");
      count = 0;
      foreach (nsd_loop_pkg::loop_results[i]) begin
        if (nsd_loop_pkg::loop_results[i].status != int'(RES_OK) ||
            nsd_loop_pkg::loop_results[i].elem != e)
          continue;
        $fdisplay(result_file, "%0d %0d %0d %0d", nsd_loop_pkg::loop_results[i].seq,
                  nsd_loop_pkg::loop_results[i].r3_re, nsd_loop_pkg::loop_results[i].r3_im,
                  nsd_loop_pkg::loop_results[i].rho2);
        count++;
      end
      $fclose(result_file);
      expect_true(count >= per_element, $sformatf("element %0d has %0d solved windows, wanted %0d",
                                                  e, count, per_element));

      command = $sformatf("python3 %s/dv/model/ls_ref.py %s --results %s --lsb %f --tolerance %f --name %s_%s_element%0d",
                          loop_repo, pair_path, result_path, ELEM_TARGET_A3_LSB,
                          ELEM_TARGET_ACCURACY_LSB, test_name, build_name, e);
      rc = $system({command, $sformatf(" > elem_reference_%0d.txt 2>&1", e)});
      void'($system($sformatf("grep -v '^TEST' elem_reference_%0d.txt", e)));
      if (rc != 0) failures++;
    end
    $display("%s: tolerance %.3f LSB-equivalent at a3 %.6f per code, N = %0d, %0d cycles",
             test_name, ELEM_TARGET_ACCURACY_LSB, ELEM_TARGET_A3_LSB, 1 << log2n, cycle);
    if (failures != 0)
      fail($sformatf("r3 of %0d elements differs from the double-precision reference", failures));
    elem_report(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // Stability with optima a fraction of a code above the code
  // ---------------------------------------------------------------------------
  // The fit optimum sits some tenths of a code from the plant's cubic optimum,
  // so each element's b3 is trimmed twice in TRACK, over 8 and then 16 solved
  // windows, until the fit lands on its target. Then every element must change each code at most once over its
  // next 64 accepted windows.
  real elem_target_optimum[4][2] = '{'{140.3, 120.3}, '{119.5, 137.5}, '{116.3, 131.3},
                                     '{137.5, 119.5}};
  int  elem_target_changes[4][2];
  int  elem_target_first  [4];

  task automatic elem_target_count(input int elem);
    int first_accepts;
    int first_changes[2];

    first_accepts    = int'(nsd_elem_pkg::elem_accepts[elem]);
    first_changes[0] = int'(nsd_loop_pkg::loop_code_changes[elem][0]);
    first_changes[1] = int'(nsd_loop_pkg::loop_code_changes[elem][1]);
    elem_target_first[elem] = nsd_loop_pkg::loop_results.size();
    while (int'(nsd_elem_pkg::elem_accepts[elem]) - first_accepts < ELEM_TARGET_STABLE &&
           !test_failed)
      @(posedge clk);
    elem_target_changes[elem][0] = int'(nsd_loop_pkg::loop_code_changes[elem][0]) -
                                   first_changes[0];
    elem_target_changes[elem][1] = int'(nsd_loop_pkg::loop_code_changes[elem][1]) -
                                   first_changes[1];
    elem_done[elem] = 1'b1;
  endtask

  task automatic test_elem_target_stability();
    longint limit;
    int     first_result;
    int     rollbacks[4];
    real    optimum[2];

    if (!elem_build_ok()) return;
    loop_rotation = 0.0;
    loop_swap     = 1'b0;
    for (int e = 0; e < ELEMENTS; e++) begin
      void'(nsd_plant_set_elem(e, "b3_re", -(elem_target_optimum[e][0] - 128.0) * LOOP_A3_LSB));
      void'(nsd_plant_set_elem(e, "b3_im", -(elem_target_optimum[e][1] - 128.0) * LOOP_A3_LSB));
      void'(nsd_plant_set_elem(e, "b5_re", 0.0));
      void'(nsd_plant_set_elem(e, "b5_im", 0.0));
    end
    loop_cfg(14);
    cfg.step_max   = 4'(ELEM_TARGET_STEP_MAX);
    loop_strobe_on = 1'b1;
    start_engine();
    $display("%s: step_max %0d, adapt step 2^-%0d halved every %0d updates down to 2^-%0d, dwell %0d results or %0d windows",
             test_name, cfg.step_max, cfg.mu_adapt_log2, cfg.mu_halve_updates,
             cfg.mu_track_log2, cfg.dwell_results, cfg.dwell_windows);

    // Every element in TRACK
    limit = 600 * window_cycles();
    fork
      wait_mode(0, MODE_TRACK, limit);
      wait_mode(1, MODE_TRACK, limit);
      wait_mode(2, MODE_TRACK, limit);
      wait_mode(3, MODE_TRACK, limit);
    join
    if (test_failed) begin
      elem_report(test_name);
      return;
    end
    $display("%s: every element in TRACK at cycle %0d", test_name, cycle);

    // Trim b3 so that the fit optimum lands on the target
    limit = 80 * longint'(ELEM_TARGET_TRIM_WINDOWS) * (window_cycles() + 3000);
    for (int trim = 0; trim < 2; trim++) begin
      first_result = nsd_loop_pkg::loop_results.size();
      elem_target_wait_all(ELEM_TARGET_TRIM_WINDOWS << trim, limit);
      for (int e = 0; e < ELEMENTS; e++) begin
        if (fit_optimum(e, first_result, optimum) == 0) continue;
        void'(nsd_plant_set_elem(e, "b3_re", nsd_plant_get(e, "b3_re") +
                                 (optimum[0] - elem_target_optimum[e][0]) * LOOP_A3_LSB));
        void'(nsd_plant_set_elem(e, "b3_im", nsd_plant_get(e, "b3_im") +
                                 (optimum[1] - elem_target_optimum[e][1]) * LOOP_A3_LSB));
      end
    end
    elem_target_wait_all(ELEM_TARGET_TRIM_WINDOWS / 2, limit);
    if (test_failed) begin
      elem_report(test_name);
      return;
    end

    // Code changes over the next 64 accepted windows of each element
    foreach (rollbacks[e]) rollbacks[e] = int'(nsd_loop_pkg::loop_rollbacks[e]);
    elem_done = '{default: 1'b0};
    fork
      elem_target_count(0);
      elem_target_count(1);
      elem_target_count(2);
      elem_target_count(3);
    join_none
    limit = cycle + 8 * ELEM_TARGET_STABLE * (window_cycles() + 3000);
    while (!(elem_done[0] && elem_done[1] && elem_done[2] && elem_done[3]) && cycle < limit &&
           !test_failed)
      @(posedge clk);
    if (!(elem_done[0] && elem_done[1] && elem_done[2] && elem_done[3]))
      fail($sformatf("fewer than %0d accepted windows of some element", ELEM_TARGET_STABLE));

    for (int e = 0; e < ELEMENTS; e++) begin
      int count;

      count = fit_optimum(e, elem_target_first[e], optimum);
      $display("%s: element %0d target %.2f %.2f, fit optimum %.2f %.2f over %0d windows, codes %0d %0d, %0d and %0d changes in %0d accepted windows, mode %0d, %0d rollbacks",
               test_name, e, elem_target_optimum[e][0], elem_target_optimum[e][1], optimum[0],
               optimum[1], count, dac_i[e], dac_q[e], elem_target_changes[e][0],
               elem_target_changes[e][1], ELEM_TARGET_STABLE, nsd_loop_pkg::loop_mode[e],
               int'(nsd_loop_pkg::loop_rollbacks[e]) - rollbacks[e]);
      expect_true(elem_target_changes[e][0] <= 1 && elem_target_changes[e][1] <= 1, $sformatf(
                  "element %0d made %0d and %0d code changes in %0d accepted windows", e,
                  elem_target_changes[e][0], elem_target_changes[e][1], ELEM_TARGET_STABLE));
      expect_true(nsd_loop_pkg::loop_mode[e] == int'(MODE_TRACK), $sformatf(
                  "element %0d left TRACK", e));
      expect_true(int'(nsd_loop_pkg::loop_rollbacks[e]) == rollbacks[e], $sformatf(
                  "element %0d rolled back during the count", e));
    end
    $display("%s: %0d cycles", test_name, cycle);
    elem_report(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // Tests by name
  // ---------------------------------------------------------------------------
  task automatic run_elem_target_test(input string name, output bit known);
    known = 1'b1;
    case (name)
      "elem_target_accuracy_4k":  test_elem_target_accuracy(12, 10);
      "elem_target_accuracy_16k": test_elem_target_accuracy(14, 6);
      "elem_target_stability":    test_elem_target_stability();
      default:                    known = 1'b0;
    endcase
  endtask
