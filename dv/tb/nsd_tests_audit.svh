// =============================================================================
// nsd_tests_audit.svh
// Short-fault cause priority and wrong-sign runs
// =============================================================================

  // ---------------------------------------------------------------------------
  // Short-fault causes meeting in one window
  // ---------------------------------------------------------------------------
  // At the reset limits, three windows each carry two short faults, so that
  // two causes fail together, and a fourth carries one. The primary cause
  // is the lower cause value, the other stays in the mask, and each cause
  // counter counts only the windows of which it is the primary cause. Clean
  // windows lie between the faulty ones.
  localparam int  AUDIT_GAP_PAIRS   = 24;
  localparam real AUDIT_DC_COUNTS   = 100.0;
  localparam int  AUDIT_SEGMENT     = 128;
  localparam real AUDIT_TONE_LEVEL  = 0.25;
  localparam int  AUDIT_TONE_PAIRS  = 256;
  localparam real AUDIT_LOW_GAIN    = 0.3;
  localparam int  AUDIT_LOW_PAIRS   = 128;

  typedef enum int {
    AUDIT_FAULT_GAP,
    AUDIT_FAULT_DC,
    AUDIT_FAULT_TONE,
    AUDIT_FAULT_LOW
  } audit_fault_e;

  function automatic void audit_fault(input audit_fault_e fault, input longint plant_at);
    case (fault)
      AUDIT_FAULT_GAP:  void'(nsd_plant_fault("gap", 0, plant_at, AUDIT_GAP_PAIRS, 0.0));
      AUDIT_FAULT_DC:
        void'(nsd_plant_fault("dc_jump", RAIL_OBS_Q, plant_at, AUDIT_SEGMENT, AUDIT_DC_COUNTS));
      AUDIT_FAULT_TONE:
        void'(nsd_plant_fault("const_env", 0, plant_at, AUDIT_TONE_PAIRS, AUDIT_TONE_LEVEL));
      default:
        void'(nsd_plant_fault("idle", 0, plant_at, AUDIT_LOW_PAIRS, AUDIT_LOW_GAIN));
    endcase
  endfunction

  function automatic cause_e audit_cause(input audit_fault_e fault);
    case (fault)
      AUDIT_FAULT_GAP:  return CAUSE_GAP_RUN;
      AUDIT_FAULT_DC:   return CAUSE_DC;
      AUDIT_FAULT_TONE: return CAUSE_CREST;
      default:          return CAUSE_BLOCK_LEVEL;
    endcase
  endfunction

  task automatic test_audit_short_priority();
    audit_fault_e first_fault [4] = '{AUDIT_FAULT_GAP, AUDIT_FAULT_DC, AUDIT_FAULT_TONE,
                                      AUDIT_FAULT_LOW};
    audit_fault_e second_fault[4] = '{AUDIT_FAULT_DC, AUDIT_FAULT_TONE, AUDIT_FAULT_LOW,
                                      AUDIT_FAULT_LOW};
    longint       n;
    int           primaries[CAUSES];

    // A 100-count offset on one observation rail raises the segment's y power
    // by about 0.8 octave, so the segment gain test is widened to keep its
    // cause out of the way
    cfg.gain_tol = '1;
    obs2_clear();
    obs2_start();
    n = window_cycles();
    wait_verdicts(3, 5 * n + 20_000);
    primaries = '{default: 0};

    for (int item = 0; item < 4; item++) begin
      framer_t     state;
      longint      plant_at;
      int          seq;
      cause_e      first_cause;
      cause_e      second_cause;
      cause_mask_t mask;

      // Segment 2 and segments 5 to 6, so the two faults never share a block
      obs2_wait_pair(2 * AUDIT_SEGMENT, state, plant_at);
      seq = state.seq;
      audit_fault(first_fault[item], plant_at);
      if (item < 3) audit_fault(second_fault[item], plant_at + 3 * AUDIT_SEGMENT);
      obs2_wait_verdict(seq + 1, 4 * n + 20_000);

      first_cause  = audit_cause(first_fault[item]);
      second_cause = audit_cause(second_fault[item]);
      mask         = obs2_window(seq).mask;
      obs2_report("short_priority", seq);
      $display("%s: window %0d with %s and %s faults, cause %s, mask 0x%05x", test_name, seq,
               first_cause.name(), second_cause.name(), cause_name(int'(obs2_window(seq).cause)),
               mask);
      expect_seq_cause(seq, first_cause, first_cause);
      expect_true(mask[first_cause] && mask[second_cause], $sformatf(
                  "window %0d: mask 0x%05x lacks %s or %s", seq, mask, first_cause.name(),
                  second_cause.name()));
      expect_seq_cause(seq + 1, CAUSE_NONE, CAUSE_NONE);
      primaries[first_cause]++;
    end

    foreach (first_fault[item]) begin
      cause_e      cause;
      int unsigned counter;

      cause = audit_cause(first_fault[item]);
      reg_read(reg_cause_counter(int'(cause)), counter);
      $display("%s: CNT_CAUSE(%s) reads %0d, %0d windows with it as the primary cause", test_name,
               cause.name(), counter, primaries[cause]);
      expect_true(counter == obs_cause_count[cause] && counter == primaries[cause], $sformatf(
                  "CNT_CAUSE(%s) reads %0d, %0d verdicts, %0d placed", cause.name(), counter,
                  obs_cause_count[cause], primaries[cause]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Short loop settings
  // ---------------------------------------------------------------------------
  // N = 1,024 with two results per identification point and a short filter,
  // so that TRACK and a seeded reference come within about a hundred windows.
  // The one-window watchdog test is off, because the tests move the plant.
  localparam int AUDIT_CODE_ONE = 4096;

  function automatic void audit_loop_cfg();
    loop_cfg(10);
    cfg.ident_avg_log2 = 3'd1;
    cfg.conv_filt_log2 = 3'd3;
    cfg.wd_floor       = '1;
    loop_strobe_on     = 1'b1;
    nsd_loop_pkg::loop_update_log_on = 1'b1;
  endfunction

  task automatic audit_enable(input int mask);
    cfg.enable = mask[MAX_ELEMENTS-1:0];
    reg_write(REG_CTRL, ctrl_word());
  endtask

  task automatic audit_read_elem(input int elem, input int offset, output int value,
                                 input int width = 32);
    int unsigned word;
    reg_read(elem_addr(elem, offset), word);
    value = int'(word << (32 - width)) >>> (32 - width);
  endtask

  function automatic int audit_model(input int elem, input string field);
    return int'(nsd_loop_pkg::nsd_loop_ctrl_get(elem, field));
  endfunction

  // b3 of element 0 is moved until the plant's least-squares optimum lands on
  // the target codes
  function automatic void audit_place(input real target_i, input real target_q);
    for (int pass = 0; pass < 8; pass++) begin
      void'(nsd_plant_set_elem(0, "b3_re", nsd_plant_get(0, "b3_re") +
                               (nsd_plant_get(0, "lsq_opt_i") - target_i) * LOOP_A3_LSB));
      void'(nsd_plant_set_elem(0, "b3_im", nsd_plant_get(0, "b3_im") +
                               (nsd_plant_get(0, "lsq_opt_q") - target_q) * LOOP_A3_LSB));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // First window after a level drop
  // ---------------------------------------------------------------------------
  // Bursts of two loud windows alternate with bursts of one quiet window, with
  // 600 cycles of TX-off between them. The quiet window takes p from its own
  // first block, so it must be accepted and solved as well as any window at
  // its level. Loud windows at 0.25 of full scale or above are held to the 1/8
  // LSB-equivalent target. Below that level the Nisida-DPD-1 bound of 0.12
  // lies under the accuracy figures of accuracy_levels, so a window solved one
  // step below the scale of its level can exceed it.
  localparam int  AUDIT_LOUD_WINDOWS = 2;
  localparam int  AUDIT_DROP_GAP     = 600;
  localparam int  AUDIT_DROPS        = 16;
  localparam int  AUDIT_DROP_LOG2N   = 12;
  localparam real AUDIT_FS010_LSB    = ELEMENTS == 1 ? 0.12 : 0.35;
  localparam real AUDIT_FS005_LSB    = 0.69;

  task automatic audit_burst(input real rms_fs, input int windows, input int gap,
                             output int seqs[$]);
    longint stop = cycle + longint'(windows + 2) * window_cycles() + 20_000;

    seqs.delete();
    void'(nsd_plant_set("x_gain", rms_fs / OBS2_STIM_RMS));
    set_tx(1'b1);
    while (seqs.size() < windows && cycle < stop) begin
      @(posedge clk);
      if (obs2_fe_bus.last === 1'b1) seqs.push_back(int'(obs2_fe_bus.tag.seq));
    end

    // The tail guard must pass after the last close
    cycles(int'(cfg.guard_off) + OBS2_BURST_TAIL);
    set_tx(1'b0);
    if (seqs.size() < windows)
      fail($sformatf("a burst at %0.2f FS rms closed %0d of %0d windows", rms_fs, seqs.size(),
                     windows));
    cycles(gap);
  endtask

  // Writes the solved windows of the list and returns their count
  function automatic int audit_write_results(input string path, input int seqs[$]);
    int file = $fopen(path, "w");
    int count = 0;

    foreach (seqs[index]) begin
      int found = obs2_result_index(seqs[index]);
      if (found < 0 || nsd_loop_pkg::loop_results[found].status != int'(RES_OK)) continue;
      $fdisplay(file, "%0d %0d %0d %0d", seqs[index], nsd_loop_pkg::loop_results[found].r3_re,
                nsd_loop_pkg::loop_results[found].r3_im, nsd_loop_pkg::loop_results[found].rho2);
      count++;
    end
    $fclose(file);
    return count;
  endfunction

  // Distance of a solved window's r3 from the double-precision fit of its own
  // pairs in LSB-equivalents, or -1.0 if the window has no r3 or no fit
  function automatic real audit_distance(input int seq, input real fit_re[int],
                                         input real fit_im[int]);
    int  found = obs2_result_index(seq);
    real error_re;
    real error_im;

    if (found < 0 || nsd_loop_pkg::loop_results[found].status != int'(RES_OK)) return -1.0;
    if (!fit_re.exists(seq)) return -1.0;
    error_re = real'(nsd_loop_pkg::loop_results[found].r3_re) * 2.0 ** -20 - fit_re[seq];
    error_im = real'(nsd_loop_pkg::loop_results[found].r3_im) * 2.0 ** -20 - fit_im[seq];
    return $sqrt(error_re ** 2 + error_im ** 2) / OPERATING_ACCURACY_A3;
  endfunction

  // One line per solved window, in the form that make accuracy-tail reads
  function automatic void audit_measure_line(input int seq, input real rms_fs, input real distance);
    obs2_window_t w = obs2_window(seq);

    $display("%s: window %0d at %.2f of full scale, p %0d, level p %0d, r3 %.4f LSB-equivalent from the fit",
             test_name, seq, rms_fs, w.tag.phi_shift,
             obs2_nominal_phi(rms_fs, AUDIT_DROP_LOG2N), distance);
  endfunction

  task automatic audit_reference(input string results, input real tolerance, input string label);
    string command;
    int    rc;

    command = $sformatf("python3 %s/dv/model/ls_ref.py audit_pairs.txt --results %s --lsb %.10e --tolerance %f --name %s_%s_%s",
                        loop_repo, results, OPERATING_ACCURACY_A3, tolerance, test_name,
                        build_name, label);
    rc = $system({command, " > audit_", label, "_reference.txt 2>&1"});
    void'($system({"grep -v '^TEST' audit_", label, "_reference.txt"}));
    if (rc != 0) fail($sformatf("%s windows: r3 beyond %0.3f LSB-equivalent of the double-precision fit, see audit_%s_reference.txt",
                                label, tolerance, label));
  endtask

  task automatic test_audit_phi_drop(input real loud_rms, input real quiet_rms,
                                     input real loud_lsb, input real quiet_lsb);
    int  seqs[$];
    int  loud[$];
    int  quiet[$];
    real fit_re[int];
    real fit_im[int];
    int  solved_quiet = 0;
    int  refused = 0;
    int  high_peak = 0;
    real worst = 0.0;
    real level_of[int];
    int  measured = 0;

    void'(nsd_plant_set("a3_lsb", OPERATING_ACCURACY_A3));
    cfg.win_log2 = LOG2N_W'(AUDIT_DROP_LOG2N);
    cfg.occ_min  = '0;
    obs2_clear();
    nsd_loop_pkg::loop_pair_file = $fopen("audit_pairs.txt", "w");
    obs2_start();
    set_tx(1'b0);
    cycles(AUDIT_DROP_GAP);

    for (int drop = 0; drop < AUDIT_DROPS && !test_failed; drop++) begin
      audit_burst(loud_rms, AUDIT_LOUD_WINDOWS, AUDIT_DROP_GAP, seqs);
      if (seqs.size() == AUDIT_LOUD_WINDOWS) loud.push_back(seqs[AUDIT_LOUD_WINDOWS - 1]);
      foreach (seqs[index]) level_of[seqs[index]] = loud_rms;
      audit_burst(quiet_rms, 1, AUDIT_DROP_GAP, seqs);
      if (seqs.size() == 1) quiet.push_back(seqs[0]);
      foreach (seqs[index]) level_of[seqs[index]] = quiet_rms;
    end
    cycles(2000);
    $fclose(nsd_loop_pkg::loop_pair_file);
    nsd_loop_pkg::loop_pair_file = 0;
    expect_true(obs_verdicts < OPERATING_SEQ_LIMIT, $sformatf(
                "%0d windows opened, so sequence numbers repeat in the pair file", obs_verdicts));
    obs2_fits("audit_pairs.txt", "audit_fits.txt", fit_re, fit_im);

    // Every solved window of the bursts
    foreach (level_of[seq]) begin
      real distance = audit_distance(seq, fit_re, fit_im);
      if (distance < 0.0) continue;
      audit_measure_line(seq, level_of[seq], distance);
      measured++;
    end
    $display("%s: %0d solved windows measured", test_name, measured);

    // Verdicts of the first quiet windows
    foreach (quiet[index]) begin
      obs2_window_t w = obs2_window(quiet[index]);
      int           found = obs2_result_index(quiet[index]);
      real          peak_phi = 1.5 * $ln(real'(w.peak_x > 0 ? w.peak_x : 1)) / $ln(2.0) - 13.0
                               + real'(w.tag.phi_shift);
      string        verdict;
      string        distance = "no r3";

      obs2_report("phi_drop", quiet[index]);
      if (!w.seen) continue;
      if (peak_phi >= 9.0) high_peak++;
      verdict = w.accept ? "accepted" : $sformatf("refused with %s", cause_name(int'(w.cause)));

      if (w.accept && found >= 0 && nsd_loop_pkg::loop_results[found].status == int'(RES_OK)) begin
        real error = audit_distance(quiet[index], fit_re, fit_im);

        solved_quiet++;
        if (error >= 0.0) begin
          if (error > worst) worst = error;
          distance = $sformatf("r3 %0d %0d, %0.4f LSB-equivalent from the fit",
                               nsd_loop_pkg::loop_results[found].r3_re,
                               nsd_loop_pkg::loop_results[found].r3_im, error);
        end else begin
          distance = "no double-precision fit";
          fail($sformatf("first quiet window %0d has no double-precision fit", quiet[index]));
        end
      end
      $display("%s: first quiet window %0d %s, p %0d, own p %0d, peak |phi| about 2^%0.2f, %s",
               test_name, quiet[index], verdict, w.tag.phi_shift, obs2_own_phi(quiet[index]),
               peak_phi, distance);

      if (w.mask[CAUSE_PHI_SCALE]) refused++;
      if (w.closed) obs2_expect_own_scale(test_name, quiet[index]);
      expect_true(w.closed && w.accept, $sformatf(
                  "first quiet window %0d ended with %s, mask 0x%05x", quiet[index],
                  cause_name(int'(w.cause)), w.mask));
    end
    $display("%s: %0d drops, %0d first quiet windows with peak |phi| at or above 2^9, %0d refused with PHI_SCALE, %0d of %0d accepted and solved",
             test_name, quiet.size(), high_peak, refused, solved_quiet, quiet.size());
    if (solved_quiet == 0) fail("no first quiet window solved");
    else
      $display("%s: worst r3 distance of a solved first quiet window %0.4f LSB-equivalent, bound %0.3f",
               test_name, worst, quiet_lsb);
    expect_true(quiet.size() == AUDIT_DROPS, $sformatf("%0d of %0d drops ran", quiet.size(),
                                                       AUDIT_DROPS));

    // r3 against the double-precision fit of each window's own pairs
    if (audit_write_results("audit_loud.txt", loud) == 0) fail("no loud window solved");
    else audit_reference("audit_loud.txt", loud_lsb, "loud");
    if (audit_write_results("audit_quiet.txt", quiet) != 0)
      audit_reference("audit_quiet.txt", quiet_lsb, "quiet");
    loop_summary(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // Windows at steady levels
  // ---------------------------------------------------------------------------
  // x holds each level while tx_en stays high for a burst of windows, and
  // tx_en is low for 3,000 cycles between levels, at N = 4,096 and the reset
  // configuration. The verdicts are the observation checker's to judge, and
  // most windows must be solved. The r3 of every solved window must lie within
  // the accuracy figure of its level of the double-precision fit of its own
  // pairs. At 0.25 of full scale and above that is the 1/8 LSB-equivalent
  // target. Below it the target is missed, and the figures are the worst
  // errors that make accuracy-tail measured. A window whose scale block reads
  // its level high takes p one step below the scale of its nominal level and
  // carries about twice the rounding error, so these windows set the figures.
  // A test can require some of them.
  localparam int  AUDIT_LEVEL_GAP   = 3000;
  localparam int  AUDIT_LEVEL_COUNT = 5;
  localparam real AUDIT_LEVEL_RMS[AUDIT_LEVEL_COUNT] = '{0.25, 0.35, 0.10, 0.08, 0.05};
  localparam real AUDIT_TAIL_010_LSB = 0.33;
  localparam real AUDIT_TAIL_008_LSB = ELEMENTS == 1 ? 0.49 : 0.55;
  localparam real AUDIT_TAIL_005_LSB = ELEMENTS == 1 ? 1.74 : 1.91;

  function automatic real audit_level_lsb(input real rms_fs);
    if (rms_fs >= 0.25) return OPERATING_ACCURACY_LSB;
    if (rms_fs >= 0.10) return AUDIT_TAIL_010_LSB;
    if (rms_fs >= 0.08) return AUDIT_TAIL_008_LSB;
    return AUDIT_TAIL_005_LSB;
  endfunction

  task automatic test_audit_levels(input int first, input int count, input int windows,
                                   input int coarse_min);
    int  seqs[$];
    int  level_seqs[AUDIT_LEVEL_COUNT][$];
    real fit_re[int];
    real fit_im[int];
    int  coarse = 0;
    int  measured = 0;

    void'(nsd_plant_set("a3_lsb", OPERATING_ACCURACY_A3));
    cfg.win_log2 = LOG2N_W'(AUDIT_DROP_LOG2N);
    obs2_clear();
    nsd_loop_pkg::loop_pair_file = $fopen("audit_pairs.txt", "w");
    obs2_start();
    set_tx(1'b0);
    cycles(AUDIT_LEVEL_GAP);

    for (int level = first; level < first + count && !test_failed; level++) begin
      audit_burst(AUDIT_LEVEL_RMS[level], windows, AUDIT_LEVEL_GAP, seqs);
      level_seqs[level] = seqs;
    end
    cycles(2000);
    $fclose(nsd_loop_pkg::loop_pair_file);
    nsd_loop_pkg::loop_pair_file = 0;
    expect_true(obs_verdicts < OPERATING_SEQ_LIMIT, $sformatf(
                "%0d windows opened, so sequence numbers repeat in the pair file", obs_verdicts));
    obs2_fits("audit_pairs.txt", "audit_fits.txt", fit_re, fit_im);

    for (int level = first; level < first + count; level++) begin
      real rms_fs = AUDIT_LEVEL_RMS[level];
      real bound = audit_level_lsb(rms_fs);
      int  level_p = obs2_nominal_phi(rms_fs, AUDIT_DROP_LOG2N);
      int  level_coarse = 0;
      int  level_refused = 0;
      int  level_unsolved = 0;
      real worst = 0.0;

      foreach (level_seqs[level][index]) begin
        int           seq = level_seqs[level][index];
        obs2_window_t w = obs2_window(seq);
        real          distance = audit_distance(seq, fit_re, fit_im);

        if (!(w.seen && w.closed && w.accept)) begin
          obs2_report(test_name, seq);
          level_refused++;
          continue;
        end
        if (distance < 0.0) begin
          int found = obs2_result_index(seq);
          $display("%s: window %0d at %.2f of full scale accepted, %s", test_name, seq, rms_fs,
                   found < 0 ? "no window result" :
                   $sformatf("result status %0d", nsd_loop_pkg::loop_results[found].status));
          level_unsolved++;
          continue;
        end
        audit_measure_line(seq, rms_fs, distance);
        measured++;
        if (int'(w.tag.phi_shift) == level_p - 1) level_coarse++;
        if (distance > worst) worst = distance;
        if (distance > bound)
          fail($sformatf("window %0d at %.2f of full scale, p %0d: r3 %.4f LSB-equivalent from the fit, beyond %.3f",
                         seq, rms_fs, w.tag.phi_shift, distance, bound));
      end
      coarse += level_coarse;
      $display("%s: %0d windows at %.2f of full scale (level p %0d), %0d refused, %0d accepted and not solved, %0d solved one step below the level's scale, worst r3 %.4f LSB-equivalent from the fit, bound %.3f",
               test_name, level_seqs[level].size(), rms_fs, level_p, level_refused,
               level_unsolved, level_coarse, worst, bound);
      expect_true(2 * (level_refused + level_unsolved) <= windows, $sformatf(
                  "%0d refused and %0d unsolved of %0d windows at %.2f of full scale",
                  level_refused, level_unsolved, windows, rms_fs));
    end
    $display("%s: %0d solved windows measured", test_name, measured);
    expect_true(coarse >= coarse_min, $sformatf(
                "%0d windows solved one step below the scale of their level, %0d wanted", coarse,
                coarse_min));
    loop_summary(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // Own-level phi scale test at its edge
  // ---------------------------------------------------------------------------
  // Each burst closes a window at a loud level, and from pair 100 of the next
  // window, after its scale block, x falls to a quiet level on a fine grid
  // across the edge of the qualifier's own-level test, at N = 4,096. That
  // window keeps the loud scale of its block. The first phase falls from 0.10
  // of full scale rms, where p = 4 and the edge lies near a mean of 0.068.
  // The second falls from 0.12 (p = 3), where the margin can be exactly zero,
  // and the third from 0.009 (p = 14), where only the p <= 13 term keeps the
  // rule from refusing. The grids sit a little below the edge, because the
  // loud pairs before the fall raise the window's mean. The expected
  // PHI_SCALE bit of every closed window is formed here from the window's
  // fe_bus pairs and the specification's formulas, and not from the
  // observation model, so that the check does not lean on it.
  localparam int  AUDIT_EDGE_PHASES                     = 3;
  localparam real AUDIT_EDGE_LOUD  [AUDIT_EDGE_PHASES] = '{0.10, 0.12, 0.009};
  localparam real AUDIT_EDGE_LOWEST[AUDIT_EDGE_PHASES] = '{0.055, 0.0825, 0.004};
  localparam real AUDIT_EDGE_STEP  [AUDIT_EDGE_PHASES] = '{0.002, 0.0005, 0.0005};
  localparam int  AUDIT_EDGE_LEVELS[AUDIT_EDGE_PHASES] = '{11, 7, 4};
  localparam int  AUDIT_EDGE_ROUNDS[AUDIT_EDGE_PHASES] = '{2, 2, 1};
  localparam int  AUDIT_EDGE_FALL_PAIR = 100;
  localparam int  AUDIT_EDGE_SIDE_MIN  = 2;
  localparam int  AUDIT_EDGE_OFFSET    = 832;
  localparam int  AUDIT_EDGE_STEP_LOG  = 32;
  localparam int  AUDIT_EDGE_OWN_MAX   = 13;
  localparam int  AUDIT_EDGE_LOW_LOG2  = 18;
  localparam int  AUDIT_EDGE_PHI_MAX   = 32767;

  typedef struct {
    bit     open;
    int     pairs;
    longint sum_x;
    bit     scaled;
    int     phi_shift;
    int     phi_margin;
    int     log2n;
    longint peak_phi;
    bit     above_low;
    bit     close_seen;
    bit     close_low;
    bit     stats_seen;
    int     stats_pwr_x;
  } audit_edge_window_t;

  typedef struct {
    logic signed [ADC_W-1:0] re;
    logic signed [ADC_W-1:0] im;
    logic [POW_W-1:0]        x_pow;
    bit                      clip;
  } audit_edge_pair_t;

  typedef struct {
    int    pwr_x;
    int    lg16;
    int    margin;
    bit    rule;
    bit    phi_low;
    bit    expected;
    bit    seen;
    string problem;
  } audit_edge_result_t;

  audit_edge_window_t audit_edge_windows[256];
  audit_edge_pair_t   audit_edge_block[$];
  bit                 audit_edge_on;
  corr_close_t        audit_close;

  if (ELEMENTS == 4) begin : g_audit_close_dpd4
    assign audit_close = g_dpd4.u_dut.u_core.corr_close;
  end else begin : g_audit_close_dpd1
    assign audit_close = g_dpd1.u_dut.u_core.corr_close;
  end

  // One regressor component as the correlation engine forms it
  function automatic longint audit_edge_phi(input logic signed [ADC_W-1:0] x,
                                            input logic [POW_W-1:0] x_pow, input int shift);
    longint product = longint'(x) * longint'(x_pow);
    longint full = (product * (longint'(1) << shift) + 4096) >>> 13;
    if (full > AUDIT_EDGE_PHI_MAX) return AUDIT_EDGE_PHI_MAX;
    if (full < -AUDIT_EDGE_PHI_MAX - 1) return -AUDIT_EDGE_PHI_MAX - 1;
    return full;
  endfunction

  // One pair of a window, scaled with the window's p and m
  function automatic void audit_edge_take(input int seq, input audit_edge_pair_t pair);
    longint phi_re;
    longint phi_im;
    longint phi_power;
    int     shift = audit_edge_windows[seq].phi_shift;

    if (pair.clip) return;
    phi_re = audit_edge_phi(pair.re, pair.x_pow, shift);
    phi_im = audit_edge_phi(pair.im, pair.x_pow, shift);
    phi_power = phi_re * phi_re + phi_im * phi_im;
    audit_edge_windows[seq].sum_x += longint'(pair.x_pow);
    if (phi_power > audit_edge_windows[seq].peak_phi) audit_edge_windows[seq].peak_phi = phi_power;
    if (phi_power >= longint'(1) << (AUDIT_EDGE_LOW_LOG2 + 2 * audit_edge_windows[seq].phi_margin))
      audit_edge_windows[seq].above_low = 1'b1;
  endfunction

  // Window records from fe_bus, the close report and qual_stats. Every pair is
  // multiplied with the p and m of the entry after the scale block, so the
  // block's pairs wait for it.
  always @(posedge clk) begin
    if (audit_edge_on && core_rst_n_sync === 1'b1) begin
      if (obs2_fe_bus.pair === 1'b1) begin
        automatic int               seq = int'(obs2_fe_bus.tag.seq);
        automatic audit_edge_pair_t pair = '{obs2_fe_bus.x.re, obs2_fe_bus.x.im,
                                             obs2_fe_bus.x_pow, obs2_fe_bus.clip === 1'b1};

        if (obs2_fe_bus.first === 1'b1) begin
          audit_edge_windows[seq] = '{default: 0};
          audit_edge_windows[seq].open  = 1'b1;
          audit_edge_windows[seq].log2n = int'(obs2_fe_bus.tag.log2n);
          audit_edge_block.delete();
        end
        audit_edge_windows[seq].pairs++;

        if (!audit_edge_windows[seq].scaled && audit_edge_windows[seq].pairs <= OBS2_SCALE_PAIRS) begin
          audit_edge_block.push_back(pair);
        end else begin
          if (!audit_edge_windows[seq].scaled) begin
            audit_edge_windows[seq].scaled     = 1'b1;
            audit_edge_windows[seq].phi_shift  = int'(obs2_fe_bus.tag.phi_shift);
            audit_edge_windows[seq].phi_margin = int'(obs2_fe_bus.phi_margin);
            if (audit_edge_windows[seq].phi_shift == OBS2_PHI_MAX)
              audit_edge_windows[seq].above_low = 1'b1;
            foreach (audit_edge_block[index]) audit_edge_take(seq, audit_edge_block[index]);
            audit_edge_block.delete();
          end
          audit_edge_take(seq, pair);
        end
      end

      if (audit_close.valid === 1'b1) begin
        audit_edge_windows[audit_close.tag.seq].close_seen = 1'b1;
        audit_edge_windows[audit_close.tag.seq].close_low  = audit_close.phi_low;
      end

      if (obs2_verdict.valid === 1'b1 && obs2_stats.tag.seq === obs2_verdict.tag.seq) begin
        audit_edge_windows[obs2_verdict.tag.seq].stats_seen  = 1'b1;
        audit_edge_windows[obs2_verdict.tag.seq].stats_pwr_x = int'(obs2_stats.pwr_x);
      end
    end
  end

  // Expected and seen PHI_SCALE bit of a closed window
  function automatic audit_edge_result_t audit_edge_judge(input int seq);
    audit_edge_window_t record = audit_edge_windows[seq&8'hFF];
    obs2_window_t       w = obs2_window(seq);
    audit_edge_result_t result = '{problem: "", default: 0};
    int                 z;

    result.pwr_x    = int'(record.sum_x >>> record.log2n);
    result.lg16     = obs2_lg16(longint'(result.pwr_x));
    z               = result.lg16 + OBS2_PEAK_TO_MEAN[record.log2n];
    result.margin   = AUDIT_EDGE_OFFSET - 3 * z - AUDIT_EDGE_STEP_LOG * (record.phi_shift + 2);
    result.rule     = record.phi_shift <= AUDIT_EDGE_OWN_MAX && result.margin >= 0;
    result.phi_low  = !record.above_low;
    result.expected = result.rule || result.phi_low;
    result.seen     = w.mask[CAUSE_PHI_SCALE];

    if (!record.open) result.problem = "no first pair on fe_bus";
    else if (!record.scaled) result.problem = "no pair after the scale block";
    else if (record.phi_shift != obs2_own_phi(seq) || int'(w.tag.phi_shift) != record.phi_shift)
      result.problem = $sformatf("p %0d on fe_bus and %0d at the verdict, its first %0d pairs give %0d",
                                 record.phi_shift, w.tag.phi_shift, OBS2_SCALE_PAIRS,
                                 obs2_own_phi(seq));
    else if (record.pairs != 1 << record.log2n)
      result.problem = $sformatf("%0d pairs on fe_bus for N = %0d", record.pairs,
                                 1 << record.log2n);
    else if (!record.close_seen) result.problem = "no close report";
    else if (record.close_low != result.phi_low)
      result.problem = $sformatf("close report phi_low %0d, %0d from the pairs (peak |phi|^2 %0d)",
                                 record.close_low, result.phi_low, record.peak_phi);
    else if (!record.stats_seen) result.problem = "no qual_stats of the window at its verdict";
    else if (record.stats_pwr_x != result.pwr_x)
      result.problem = $sformatf("qual_stats.pwr_x %0d, %0d from the pairs", record.stats_pwr_x,
                                 result.pwr_x);
    return result;
  endfunction

  // A window at the loud level, then one that falls to the quiet level after
  // its scale block, and the tail guard. Returns the second window, or -1.
  task automatic audit_edge_burst(input real loud_rms, input real quiet_rms, output int seq);
    framer_t state;
    longint  plant_at;
    longint  n = window_cycles();
    longint  stop;
    bit      closed = 1'b0;

    seq = -1;
    void'(nsd_plant_set("x_gain", loud_rms / OBS2_STIM_RMS));
    set_tx(1'b1);
    obs2_wait_pair(int'(n) + AUDIT_EDGE_FALL_PAIR, state, plant_at);
    void'(nsd_plant_fault("x_gain", 0, plant_at, n, quiet_rms / loud_rms));

    stop = cycle + 2 * n;
    while (!closed && cycle < stop) begin
      @(posedge clk);
      closed = obs2_fe_bus.last === 1'b1 && int'(obs2_fe_bus.tag.seq) == ((state.seq + 1) & 8'hFF);
    end
    cycles(int'(cfg.guard_off) + OBS2_BURST_TAIL);
    set_tx(1'b0);
    if (closed) seq = (state.seq + 1) & 8'hFF;
    else fail($sformatf("window %0d with the fall to %0.4f FS rms never closed", state.seq + 1,
                        quiet_rms));
    cycles(AUDIT_DROP_GAP);
  endtask

  task automatic test_audit_phi_edge();
    real window_level[int];
    bit  quiet[int];
    int  drops = 0;
    int  planned = 0;
    int  rule_refuses = 0;
    int  rule_keeps = 0;
    int  edge_zero = 0;
    int  clamp_keeps = 0;
    int  closed = 0;
    int  low_windows = 0;
    int  mismatches = 0;

    cfg.win_log2 = LOG2N_W'(AUDIT_DROP_LOG2N);
    cfg.occ_min  = '0;
    obs2_clear();
    foreach (audit_edge_windows[seq]) audit_edge_windows[seq] = '{default: 0};
    audit_edge_on = 1'b1;
    obs2_start();
    set_tx(1'b0);
    cycles(AUDIT_DROP_GAP);

    for (int phase = 0; phase < AUDIT_EDGE_PHASES; phase++) begin
      planned += AUDIT_EDGE_ROUNDS[phase] * AUDIT_EDGE_LEVELS[phase];
      for (int round = 0; round < AUDIT_EDGE_ROUNDS[phase] && !test_failed; round++) begin
        for (int step = 0; step < AUDIT_EDGE_LEVELS[phase] && !test_failed; step++) begin
          real level = AUDIT_EDGE_LOWEST[phase] + AUDIT_EDGE_STEP[phase] * real'(step);
          int  seq;
          audit_edge_burst(AUDIT_EDGE_LOUD[phase], level, seq);
          if (seq >= 0) begin
            window_level[(seq - 1) & 8'hFF] = AUDIT_EDGE_LOUD[phase];
            window_level[seq] = level;
            quiet[seq] = 1'b1;
            drops++;
          end
        end
      end
    end
    cycles(2000);
    audit_edge_on = 1'b0;
    expect_true(obs_verdicts < OPERATING_SEQ_LIMIT, $sformatf(
                "%0d windows opened, so sequence numbers repeat", obs_verdicts));

    // Every closed window, with a line for each window with a fall
    foreach (obs2_order[index]) begin
      int                 seq = obs2_order[index];
      obs2_window_t       w = obs2_window(seq);
      audit_edge_result_t result;
      string              expected;
      string              seen;

      if (!w.closed) continue;
      closed++;
      result   = audit_edge_judge(seq);
      if (result.phi_low) low_windows++;
      expected = result.expected ? "PHI_SCALE" : "no PHI_SCALE";
      seen     = result.seen ? "PHI_SCALE" : "no PHI_SCALE";
      if (quiet.exists(seq)) begin
        $display("%s: level %0.4f window %0d p %0d pwr_x %0d lg16 %0d margin %0d phi_low %0d expected %s seen %s (%s, mask 0x%05x)",
                 test_name, window_level[seq], seq, w.tag.phi_shift, result.pwr_x, result.lg16,
                 result.margin, result.phi_low, expected, seen, cause_name(int'(w.cause)),
                 w.mask);
        if (result.rule) rule_refuses++;
        else if (!result.phi_low) rule_keeps++;
        if (result.rule && result.margin == 0) edge_zero++;
        if (w.tag.phi_shift > AUDIT_EDGE_OWN_MAX && result.margin >= 0 && !result.phi_low)
          clamp_keeps++;
      end
      if (result.problem != "" || result.expected != result.seen) begin
        mismatches++;
        fail($sformatf("window %0d at %0.4f FS rms, p %0d, pwr_x %0d, margin %0d, phi_low %0d: expected %s, seen %s%s",
                       seq, window_level.exists(seq) ? window_level[seq] : 0.0,
                       w.tag.phi_shift, result.pwr_x, result.margin, result.phi_low, expected,
                       seen, result.problem == "" ? "" : {", ", result.problem}));
      end
    end

    $display("%s: %0d windows with a fall, %0d refused by the rule (%0d at margin 0), %0d kept by it with phi_low clear (%0d by p above %0d alone), %0d closed windows (%0d with phi_low), %0d mismatches",
             test_name, quiet.num(), rule_refuses, edge_zero, rule_keeps, clamp_keeps,
             AUDIT_EDGE_OWN_MAX, closed, low_windows, mismatches);
    expect_true(drops == planned, $sformatf("%0d of %0d bursts closed a window with a fall", drops,
                                            planned));
    expect_true(rule_refuses >= AUDIT_EDGE_SIDE_MIN && rule_keeps >= AUDIT_EDGE_SIDE_MIN,
                $sformatf("%0d windows with a fall refused and %0d kept by the rule, %0d of each needed",
                          rule_refuses, rule_keeps, AUDIT_EDGE_SIDE_MIN));
    expect_true(edge_zero != 0, "no window with a fall at margin 0");
    expect_true(clamp_keeps != 0, $sformatf(
                "no window with a fall kept by p above %0d alone", AUDIT_EDGE_OWN_MAX));
  endtask

  // ---------------------------------------------------------------------------
  // Reference clear after a poor fit of another element
  // ---------------------------------------------------------------------------
  // Elements 0 and 1 seed their references from two windows each. Element 1 is
  // disabled, and a tiny absolute limit with POOR_FIT_RESEED = 1 turns every
  // window of element 0 into a poor fit, the first of them a reseed. With a
  // poor fit of element 0 as the last result, enabling element 1 again must
  // clear its reference, and its identification must seed a new one from its
  // first two RES_OK windows once the limits are back.
  localparam int AUDIT_TINY_RESID_MAX = 1;

  task automatic audit_wait_ref_valid(input int elem, input bit valid, input longint limit,
                                      output bit seen);
    longint stop = cycle + limit;
    int     state;

    audit_read_elem(elem, ELEM_STATE_OFFSET, state);
    while (state[STATE_REF_VALID_BIT] != valid && cycle < stop) begin
      cycles(2000);
      audit_read_elem(elem, ELEM_STATE_OFFSET, state);
    end
    seen = state[STATE_REF_VALID_BIT] == valid;
    if (!seen)
      fail($sformatf("element %0d REF_VALID not %0d within %0d cycles", elem, valid, limit));
  endtask

  task automatic test_audit_ref_clear();
    longint n;
    int     state;
    int     reference;
    int     first_result;
    int     seeds[$];
    bit     seen;
    longint stop;

    audit_loop_cfg();
    cfg.resid_ref_log2 = 3'd1;
    write_config();
    audit_enable(4'b0011);
    set_tx(1'b1);
    n = window_cycles();
    audit_wait_ref_valid(0, 1'b1, 60 * n, seen);
    if (seen) audit_wait_ref_valid(1, 1'b1, 60 * n, seen);
    if (!seen) return;

    audit_enable(4'b0001);
    cfg.poor_fit_reseed = 8'd1;
    reg_write(REG_POOR_FIT_RESEED, cfg.poor_fit_reseed);
    cfg.resid_max = 16'(AUDIT_TINY_RESID_MAX);
    reg_write(REG_RESID_MAX, cfg.resid_max);
    first_result = nsd_loop_pkg::loop_results.size();

    // A reseed of element 0, then a poor fit of it as the last result
    stop = cycle + 20 * n;
    while (cycle < stop && (nsd_loop_pkg::loop_reseeds[0] == 0 ||
                            nsd_loop_pkg::loop_results.size() == 0 ||
                            nsd_loop_pkg::loop_results[$].status != int'(RES_RESIDUAL) ||
                            nsd_loop_pkg::loop_results[$].elem != 0))
      @(posedge clk);
    if (nsd_loop_pkg::loop_reseeds[0] == 0) begin
      fail("no reseed of element 0");
      return;
    end
    $display("%s: element 0 reseeded, last result window %0d with status %0d at cycle %0d",
             test_name, nsd_loop_pkg::loop_results[$].seq, nsd_loop_pkg::loop_results[$].status,
             cycle);

    audit_enable(4'b0011);
    audit_read_elem(1, ELEM_STATE_OFFSET, state);
    audit_read_elem(1, ELEM_RESID_REF_OFFSET, reference);
    $display("%s: element 1 enabled again, STATE 0x%04h, RESID_REF %0d", test_name, state,
             reference);
    expect_true(!state[STATE_REF_VALID_BIT] && reference == 0, $sformatf(
                "element 1 enabled again with REF_VALID %0d and RESID_REF %0d",
                state[STATE_REF_VALID_BIT], reference));

    // New seed once the identification runs and the limit is back. The
    // reference is read with TX off, so that no result moves it during the
    // read, and is rebuilt from the element's results by the update rule.
    wait_step(1, int'(IDENT_PLUS_I), 40 * n);
    first_result = nsd_loop_pkg::loop_results.size();
    cfg.resid_max       = 16'(RESET_RESID_MAX);
    cfg.poor_fit_reseed = 8'(RESET_POOR_FIT_RESEED);
    reg_write(REG_RESID_MAX, cfg.resid_max);
    reg_write(REG_POOR_FIT_RESEED, cfg.poor_fit_reseed);
    audit_wait_ref_valid(1, 1'b1, 60 * n, seen);
    if (!seen) return;
    set_tx(1'b0);
    cycles(3000);
    audit_read_elem(1, ELEM_STATE_OFFSET, state);
    audit_read_elem(1, ELEM_RESID_REF_OFFSET, reference);

    begin
      longint sum = 0;
      int     expected = 0;
      bit     valid = 1'b0;

      for (int i = first_result; i < nsd_loop_pkg::loop_results.size(); i++) begin
        nsd_loop_pkg::loop_result_t result = nsd_loop_pkg::loop_results[i];
        if (result.elem != 1 || result.status != int'(RES_OK)) continue;
        expect_true(result.seeding == !valid, $sformatf(
                    "element 1 window %0d has seeding %0d with the reference %s", result.seq,
                    result.seeding, valid ? "seeded" : "collecting"));
        if (!valid) begin
          seeds.push_back(result.resid);
          sum += result.resid;
          valid = seeds.size() == 2;
        end else begin
          sum = sum - (sum >>> 1) + result.resid;
        end
        expected = int'(sum >>> 1);
      end
      $display("%s: element 1 seeded again from %p, STATE 0x%04h, RESID_REF %0d, expected %0d",
               test_name, seeds, state, reference, expected);
      expect_true(valid && state[STATE_REF_VALID_BIT] && reference == expected, $sformatf(
                  "element 1 REF_VALID %0d and RESID_REF %0d, expected 1 and %0d from its results",
                  state[STATE_REF_VALID_BIT], reference, expected));
    end
    loop_summary(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // IDENT_AVG_LOG2 written during identification
  // ---------------------------------------------------------------------------
  // The field is lowered from 3 to 1 when the PLUS_I point has taken three
  // results, and in a second identification raised from 1 to 3 after the
  // first result. Each identification keeps the value that it started with,
  // so it ends after 4 M of its own results, and the Jacobian read back
  // matches the model.
  localparam int AUDIT_IDENT_SLACK = 24;

  task automatic audit_ident_write(input int old_log2, input int new_log2, input int taken);
    longint n = window_cycles();
    int     results;
    int     needed = 4 << old_log2;
    int     jac[4];
    int     expected[4];
    longint stop;

    wait_step(0, int'(IDENT_PLUS_I), 40 * n);
    results = int'(nsd_loop_pkg::loop_window_results);
    stop = cycle + 20 * n;
    while (audit_model(0, "count") < taken && cycle < stop) @(posedge clk);
    if (audit_model(0, "count") < taken) begin
      fail($sformatf("PLUS_I point never took %0d results", taken));
      return;
    end
    cfg.ident_avg_log2 = 3'(new_log2);
    reg_write(REG_IDENT_AVG_LOG2, cfg.ident_avg_log2);
    $display("%s: IDENT_AVG_LOG2 %0d -> %0d at cycle %0d, PLUS_I count %0d", test_name, old_log2,
             new_log2, cycle, audit_model(0, "count"));

    stop = cycle + longint'(needed + AUDIT_IDENT_SLACK) * (n + 200);
    while (nsd_loop_pkg::loop_mode[0] == int'(MODE_IDENTIFY) && cycle < stop) @(posedge clk);
    $display("%s: identification ended after %0d window results, %0d needed, mode %0d",
             test_name, int'(nsd_loop_pkg::loop_window_results) - results, needed,
             nsd_loop_pkg::loop_mode[0]);
    expect_true(nsd_loop_pkg::loop_mode[0] == int'(MODE_ADAPT), $sformatf(
                "element 0 still in mode %0d after %0d window results, identification needs %0d",
                nsd_loop_pkg::loop_mode[0], int'(nsd_loop_pkg::loop_window_results) - results,
                needed));

    audit_read_elem(0, ELEM_J00_OFFSET, jac[0], 24);
    audit_read_elem(0, ELEM_J01_OFFSET, jac[1], 24);
    audit_read_elem(0, ELEM_J10_OFFSET, jac[2], 24);
    audit_read_elem(0, ELEM_J11_OFFSET, jac[3], 24);
    expected = '{audit_model(0, "j00"), audit_model(0, "j01"), audit_model(0, "j10"),
                 audit_model(0, "j11")};
    $display("%s: J %0d %0d %0d %0d, model %0d %0d %0d %0d", test_name, jac[0], jac[1], jac[2],
             jac[3], expected[0], expected[1], expected[2], expected[3]);
    expect_true(jac == expected, "Jacobian read back differs from the model");
  endtask

  task automatic test_audit_ident_avg();
    audit_loop_cfg();
    cfg.ident_avg_log2 = 3'd3;
    write_config();
    audit_enable(1);
    set_tx(1'b1);
    audit_ident_write(3, 1, 3);
    if (test_failed) return;

    // A new identification, started by enabling the element again
    audit_enable(0);
    cycles(3000);
    audit_enable(1);
    audit_ident_write(1, 3, 1);
    loop_summary(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // TRACK_HYST lowered in TRACK
  // ---------------------------------------------------------------------------
  // Element 0 tracks with TRACK_HYST = 0x7FF while its optimum sits 0.8 code
  // off the held codes on both axes, so a residual grows past the band of
  // 0x100. The field is lowered right after an update, and the next update
  // must bring both residuals inside +-(0.5 + h) codes with the codes of the
  // model.
  localparam int  AUDIT_HYST_HIGH  = 'h7FF;
  localparam int  AUDIT_HYST_LOW   = 'h100;
  localparam real AUDIT_HYST_SHIFT = 0.8;

  task automatic test_audit_track_hyst();
    longint      n;
    longint      stop;
    int unsigned updates;
    int          residual[2];
    int          band = AUDIT_CODE_ONE / 2 + AUDIT_HYST_LOW;
    int          state;
    bit          wide = 1'b0;

    audit_loop_cfg();
    cfg.track_hyst = 11'(AUDIT_HYST_HIGH);
    audit_place(128.3, 128.3);
    write_config();
    audit_enable(1);
    set_tx(1'b1);
    n = window_cycles();
    wait_mode(0, MODE_TRACK, 150 * n);
    if (test_failed) return;
    audit_place(real'(dac_i[0]) + AUDIT_HYST_SHIFT, real'(dac_q[0]) + AUDIT_HYST_SHIFT);
    $display("%s: TRACK at codes %0d %0d, optimum moved to %.2f %.2f at cycle %0d", test_name,
             dac_i[0], dac_q[0], nsd_plant_get(0, "lsq_opt_i"), nsd_plant_get(0, "lsq_opt_q"),
             cycle);

    // Lowered just after an update that leaves a residual outside the new band
    stop = cycle + 150 * n;
    while (!wide && cycle < stop && nsd_loop_pkg::loop_mode[0] == int'(MODE_TRACK)) begin
      updates = nsd_loop_pkg::loop_updates;
      while (nsd_loop_pkg::loop_updates == updates && cycle < stop) @(posedge clk);
      cycles(2);
      residual = '{audit_model(0, "res_i"), audit_model(0, "res_q")};
      foreach (residual[axis])
        if (residual[axis] > band + AUDIT_CODE_ONE / 16 || residual[axis] < -band - AUDIT_CODE_ONE / 16)
          wide = 1'b1;
    end
    if (!wide) begin
      fail($sformatf("no residual beyond %0d in TRACK", band));
      return;
    end
    cfg.track_hyst = 11'(AUDIT_HYST_LOW);
    updates = nsd_loop_pkg::loop_updates;
    reg_write(REG_TRACK_HYST, cfg.track_hyst);
    $display("%s: TRACK_HYST 0x%03h at cycle %0d with residuals %0d %0d, model %0d %0d",
             test_name, AUDIT_HYST_LOW, cycle, residual[0], residual[1],
             audit_model(0, "res_i"), audit_model(0, "res_q"));
    expect_true(nsd_loop_pkg::loop_updates == updates, "an update came before the write landed");

    // Next update
    stop = cycle + 8 * n;
    while (nsd_loop_pkg::loop_updates == updates && cycle < stop) @(posedge clk);
    cycles(4);
    audit_read_elem(0, ELEM_STATE_OFFSET, state);
    audit_read_elem(0, ELEM_RES_I_OFFSET, residual[0], 14);
    audit_read_elem(0, ELEM_RES_Q_OFFSET, residual[1], 14);
    $display("%s: after the next update STATE 0x%04h, RES %0d %0d, codes %0d %0d", test_name,
             state, residual[0], residual[1], dac_i[0], dac_q[0]);
    expect_true(nsd_loop_pkg::loop_updates != updates, "no update after the write");
    foreach (residual[axis])
      expect_true(residual[axis] <= band && residual[axis] >= -band, $sformatf(
                  "residual %0d of axis %0d outside +-%0d after the update", residual[axis],
                  axis, band));
    loop_summary(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // Tests by name
  // ---------------------------------------------------------------------------
  // The wrong-sign runs with the Q optimum at the centre, at the window
  // lengths that operating.list runs with the Q optimum 15 codes away.
  task automatic run_audit_test(input string name, output bit known);
    known = 1'b1;
    case (name)
      "short_fault_priority": test_audit_short_priority();
      "wd_wrong_sign_16k":    test_track_wrong_sign(14, 0, 1'b0);
      "wd_wrong_sign_64k":    test_track_wrong_sign(16, 0, 1'b0);
      "phi_drop_first":       test_audit_phi_drop(0.35, 0.10, OPERATING_ACCURACY_LSB,
                                                  AUDIT_FS010_LSB);
      "phi_drop_first_005":   test_audit_phi_drop(0.10, 0.05, AUDIT_FS010_LSB,
                                                  AUDIT_FS005_LSB);
      "phi_drop_first_006":   test_audit_phi_drop(0.10, 0.06, AUDIT_FS010_LSB,
                                                  AUDIT_FS005_LSB);
      "phi_drop_first_008":   test_audit_phi_drop(0.10, 0.08, AUDIT_FS010_LSB,
                                                  AUDIT_FS010_LSB);
      "accuracy_levels":      test_audit_levels(0, AUDIT_LEVEL_COUNT, 24, 0);
      "accuracy_coarse_010":  test_audit_levels(2, 1, 32, 1);
      "phi_own_edge":         test_audit_phi_edge();
      "ref_clear_poor_fit":   test_audit_ref_clear();
      "ident_avg_write":      test_audit_ident_avg();
      "track_hyst_lower":     test_audit_track_hyst();
      default:                known = 1'b0;
    endcase
  endtask
