// =============================================================================
// nsd_tests_obs2.svh
// Phi scale, block gain test and look-ahead tests
// =============================================================================

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam real OBS2_STIM_RMS   = 0.2512;  // -12 dBFS of the generated stream
  localparam int  OBS2_BLOCK      = 64;
  localparam int  OBS2_LOOK_DELAY = 7;
  localparam int  OBS2_GUARD_OFF  = 16;
  localparam int  OBS2_LOOK_STEP  = 32;

  // ---------------------------------------------------------------------------
  // Window records taken from the core
  // ---------------------------------------------------------------------------
  verdict_t    obs2_verdict;
  qual_stats_t obs2_stats;
  sample_bus_t obs2_fe_bus;
  logic        obs2_freeze;

  if (ELEMENTS == 4) begin : g_obs2_dpd4
    assign obs2_verdict = g_dpd4.u_dut.u_core.qual_verdict;
    assign obs2_stats   = g_dpd4.u_dut.u_core.qual_stats;
    assign obs2_fe_bus  = g_dpd4.u_dut.u_core.fe_bus;
  end else begin : g_obs2_dpd1
    assign obs2_verdict = g_dpd1.u_dut.u_core.qual_verdict;
    assign obs2_stats   = g_dpd1.u_dut.u_core.qual_stats;
    assign obs2_fe_bus  = g_dpd1.u_dut.u_core.fe_bus;
  end
  assign obs2_freeze = core_cfg.freeze;

  typedef struct {
    bit          seen;
    bit          closed;
    longint      end_cycle;
    longint      verdict_cycle;
    win_tag_t    tag;
    bit          accept;
    bit          block_step;
    cause_e      cause;
    cause_mask_t mask;
    int          peak_x;
    int          block_dev;
  } obs2_window_t;

  obs2_window_t obs2_windows[256];
  int           obs2_order  [$];
  bit           obs2_abort_verdicts[longint];

  // Verdicts of the observed element since obs_sel last moved, as the dwell
  // counts them
  int           obs2_dwell_verdicts;
  logic [ELEM_W-1:0] obs2_sel_before;

  always @(posedge clk) begin
    if (core_rst_n_sync === 1'b1) begin
      if (obs2_fe_bus.last === 1'b1 || obs2_fe_bus.abort === 1'b1) begin
        obs2_windows[obs2_fe_bus.tag.seq].end_cycle = cycle;
        obs2_windows[obs2_fe_bus.tag.seq].closed    = obs2_fe_bus.last;
      end
      if (obs2_verdict.valid === 1'b1) begin
        automatic int seq = int'(obs2_verdict.tag.seq);
        obs2_windows[seq].seen          = 1'b1;
        obs2_windows[seq].verdict_cycle = cycle;
        obs2_windows[seq].tag           = obs2_verdict.tag;
        obs2_windows[seq].accept        = obs2_verdict.accept;
        obs2_windows[seq].block_step    = obs2_verdict.block_step;
        obs2_windows[seq].cause         = obs2_verdict.cause;
        obs2_windows[seq].mask          = obs2_verdict.cause_mask;
        obs2_windows[seq].peak_x        = int'(obs2_stats.peak_x);
        obs2_windows[seq].block_dev     = int'(obs2_stats.block_dev_max);
        obs2_order.push_back(seq);
        if (!obs2_windows[seq].closed) obs2_abort_verdicts[cycle] = 1'b1;
      end
      if (obs_sel !== obs2_sel_before) obs2_dwell_verdicts = 0;
      else if (obs2_verdict.valid === 1'b1 && obs2_verdict.tag.elem == obs_sel)
        obs2_dwell_verdicts++;
      obs2_sel_before = obs_sel;
    end
  end

  // ---------------------------------------------------------------------------
  // Scale block of every window, taken from fe_bus
  // ---------------------------------------------------------------------------
  localparam int OBS2_SCALE_LOG2  = phi_block_log2(LOG2N_LOW);
  localparam int OBS2_SCALE_PAIRS = 1 << OBS2_SCALE_LOG2;

  typedef struct {
    int     elem;
    int     log2n;
    int     pairs;
    longint block_sum;
    bit     block_done;
    int     window_p;
    int     window_m;
    int     tag_errors;
    string  tag_first;
  } obs2_scale_t;

  obs2_scale_t obs2_scales[256];

  // The entries of the block carry p = 0 and m = 0, and every later entry the
  // p and m of the entry right after the block
  always @(posedge clk) begin
    if (core_rst_n_sync === 1'b1 && (obs2_fe_bus.pair === 1'b1 || obs2_fe_bus.abort === 1'b1)) begin
      automatic int    seq     = int'(obs2_fe_bus.tag.seq);
      automatic int    shift   = int'(obs2_fe_bus.tag.phi_shift);
      automatic int    margin  = int'(obs2_fe_bus.phi_margin);
      automatic int    index;
      automatic string problem = "";

      if (obs2_fe_bus.pair === 1'b1 && obs2_fe_bus.first === 1'b1) begin
        obs2_scales[seq]       = '{tag_first: "", default: 0};
        obs2_scales[seq].elem  = int'(obs2_fe_bus.tag.elem);
        obs2_scales[seq].log2n = int'(obs2_fe_bus.tag.log2n);
      end
      index = obs2_scales[seq].pairs;

      if (index < OBS2_SCALE_PAIRS) begin
        if (obs2_fe_bus.pair === 1'b1) obs2_scales[seq].block_sum += longint'(obs2_fe_bus.x_pow);
        if (shift != 0 || margin != 0)
          problem = $sformatf("entry %0d of the scale block has p %0d, m %0d", index, shift, margin);
      end else if (index == OBS2_SCALE_PAIRS && !obs2_scales[seq].block_done) begin
        obs2_scales[seq].block_done = 1'b1;
        obs2_scales[seq].window_p   = shift;
        obs2_scales[seq].window_m   = margin;
      end else if (shift != obs2_scales[seq].window_p || margin != obs2_scales[seq].window_m) begin
        problem = $sformatf("entry %0d has p %0d, m %0d, the entry after the block %0d, %0d", index,
                            shift, margin, obs2_scales[seq].window_p, obs2_scales[seq].window_m);
      end
      if (problem != "") begin
        if (obs2_scales[seq].tag_errors == 0) obs2_scales[seq].tag_first = problem;
        obs2_scales[seq].tag_errors++;
      end
      if (obs2_fe_bus.pair === 1'b1) obs2_scales[seq].pairs++;
    end
  end

  function automatic void obs2_clear();
    foreach (obs2_windows[seq]) obs2_windows[seq] = '{cause: cause_e'(0), default: 0};
    foreach (obs2_scales[seq]) obs2_scales[seq] = '{tag_first: "", default: 0};
    obs2_order.delete();
    obs2_abort_verdicts.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  localparam int OBS2_PHI_MAX    = 15;
  localparam int OBS2_MARGIN_MAX = 2;

  // Expected peak-to-mean ratio of |x|^2 over 2^L pairs, 1/16 octave
  localparam int OBS2_PEAK_TO_MEAN[17] = '{0, 0, 0, 0, 28, 33, 36, 40, 42, 45, 47, 49, 51, 53, 54,
                                           56, 57};

  function automatic int obs2_lg16(input longint sum);
    int exponent;
    longint mantissa;
    if (sum <= 0) return 0;
    exponent = $clog2(sum + 1) - 1;
    mantissa = exponent <= 4 ? sum << (4 - exponent) : sum >> (exponent - 4);
    return 16 * exponent + int'(mantissa) - 16;
  endfunction

  // Unclamped scale q of a scale block whose |x|^2 adds up to sum
  function automatic int obs2_scale_q(input longint sum, input int log2n);
    int z = obs2_lg16(sum) - 16 * OBS2_SCALE_LOG2 + OBS2_PEAK_TO_MEAN[log2n];
    int numerator = 832 - 3 * z;
    return numerator >= 0 ? numerator / 32 : -((-numerator + 31) / 32);
  endfunction

  function automatic int obs2_clamp(input int value, input int high);
    return value < 0 ? 0 : (value > high ? high : value);
  endfunction

  // Phi scale of a scale block holding the nominal power of rms_fs
  function automatic int obs2_nominal_phi(input real rms_fs, input int log2n);
    longint sum = longint'((rms_fs * 512.0) ** 2 * real'(OBS2_SCALE_PAIRS));
    return obs2_clamp(obs2_scale_q(sum, log2n), OBS2_PHI_MAX);
  endfunction

  // p and m of a window, formed here from its own scale block
  function automatic int obs2_own_phi(input int seq);
    obs2_scale_t record = obs2_scales[seq&8'hFF];
    return obs2_clamp(obs2_scale_q(record.block_sum, record.log2n), OBS2_PHI_MAX);
  endfunction

  function automatic int obs2_own_margin(input int seq);
    obs2_scale_t record = obs2_scales[seq&8'hFF];
    return obs2_clamp(-obs2_scale_q(record.block_sum, record.log2n), OBS2_MARGIN_MAX);
  endfunction

  // A closed window carries the scale of its own block, on fe_bus and at its verdict
  function automatic void obs2_expect_own_scale(input string name, input int seq);
    obs2_scale_t  record = obs2_scales[seq&8'hFF];
    obs2_window_t w = obs2_window(seq);
    int           p = obs2_own_phi(seq);
    int           m = obs2_own_margin(seq);

    if (!record.block_done) begin
      fail($sformatf("%s: window %0d has no entry after its scale block", name, seq));
      return;
    end
    expect_true(int'(w.tag.phi_shift) == p && record.window_p == p && record.window_m == m,
                $sformatf("%s: window %0d has p %0d at its verdict and p %0d, m %0d on fe_bus, its first %0d pairs give p %0d, m %0d",
                          name, seq, w.tag.phi_shift, record.window_p, record.window_m,
                          OBS2_SCALE_PAIRS, p, m));
    expect_true(record.tag_errors == 0, $sformatf("%s: window %0d has %0d fe_bus entries off its scale, first %s",
                                                  name, seq, record.tag_errors, record.tag_first));
  endfunction

  function automatic bit obs2_phi_refused(input obs2_window_t w);
    return w.mask[CAUSE_PHI_SAT] || w.mask[CAUSE_PHI_SCALE];
  endfunction

  // One element only, so that no switch resets the phi scale
  task automatic obs2_start();
    cfg.block_tol = 8'(RESET_BLOCK_TOL);
    write_config();
    reg_write(REG_BLOCK_TOL, cfg.block_tol);
    cfg.enable = 1;
    reg_write(REG_CTRL, ctrl_word());
    set_tx(1'b1);
  endtask

  function automatic obs2_window_t obs2_window(input int seq);
    return obs2_windows[seq&8'hFF];
  endfunction

  task automatic obs2_wait_verdict(input int seq, input longint limit);
    longint stop = cycle + limit;
    while (!obs2_windows[seq&8'hFF].seen && cycle < stop) @(posedge clk);
    if (!obs2_windows[seq&8'hFF].seen)
      fail($sformatf("no verdict of window %0d within %0d cycles", seq, limit));
  endtask

  function automatic void obs2_report(input string name, input int seq);
    obs2_window_t w = obs2_window(seq);
    if (!w.seen) $display("%s: window %0d has no verdict", name, seq);
    else if (!w.closed)
      $display("%s: window %0d aborted, %s, verdict %0d cycles after its end", name, seq,
               cause_name(int'(w.cause)), w.verdict_cycle - w.end_cycle);
    else
      $display("%s: window %0d closed, p %0d, %s, block_step %0d, block_dev_max %0d, peak_x %0d, verdict %0d cycles after its end",
               name, seq, w.tag.phi_shift, cause_name(int'(w.cause)), w.block_step, w.block_dev,
               w.peak_x, w.verdict_cycle - w.end_cycle);
  endfunction

  // Pairs of the open window after the checker's step, placed so that the
  // plant cycle of a pair can be computed for a fault
  task automatic obs2_wait_pair(input int pair, output framer_t state, output longint plant_at);
    longint n = window_cycles();
    wait_open_window(pair - 300, pair - 200, state, 4 * n);
    plant_at = plant_cycle() + longint'(pair - state.count) - 3;
  endtask

  // ---------------------------------------------------------------------------
  // Phi scale against the signal level
  // ---------------------------------------------------------------------------
  // Every window, an element's first included, takes p from its own scale
  // block. At a steady level p lies within one step of the scale of the
  // nominal level, and no window saturates or falls below the prediction.
  localparam real OBS2_NEAR_POWER_MIN = 0.04;

  task automatic test_obs2_phi_scale(input real rms_fs, input int windows);
    int nominal = obs2_nominal_phi(rms_fs, int'(cfg.win_log2));
    int checked = 0;

    void'(nsd_plant_set("x_gain", rms_fs / OBS2_STIM_RMS));
    cfg.occ_min = '0;
    obs2_clear();
    obs2_start();
    wait_verdicts(windows, (windows + 2) * window_cycles() + 20_000);

    foreach (obs2_order[index]) begin
      obs2_window_t w = obs2_windows[obs2_order[index]];
      obs2_report("phi_scale", int'(w.tag.seq));
      if (!w.closed) continue;
      checked++;
      obs2_expect_own_scale("phi_scale", int'(w.tag.seq));
      expect_true(int'(w.tag.phi_shift) >= nominal - 1 && int'(w.tag.phi_shift) <= nominal + 1,
                  $sformatf("window %0d has p %0d, nominal scale %0d at %0.3f FS rms", w.tag.seq,
                            w.tag.phi_shift, nominal, rms_fs));
      expect_true(!obs2_phi_refused(w), $sformatf(
                  "clean window %0d at %0.3f FS rms refused by the phi scale, mask 0x%0h, p %0d",
                  w.tag.seq, rms_fs, w.mask, w.tag.phi_shift));
      // Near the power limit a clean window's own power can fall below it
      expect_true(w.accept || (rms_fs < OBS2_NEAR_POWER_MIN && w.cause == CAUSE_POWER_LOW),
                  $sformatf("clean window %0d at %0.3f FS rms rejected with %s", w.tag.seq,
                            rms_fs, cause_name(int'(w.cause))));
    end
    $display("phi_scale: %0.3f FS rms, nominal p %0d, %0d closed windows", rms_fs, nominal,
             checked);
    expect_true(checked >= windows - 1, $sformatf("p checked on only %0d windows", checked));
  endtask

  // ---------------------------------------------------------------------------
  // Saturated phi after a level jump
  // ---------------------------------------------------------------------------
  // At 0.05 FS rms p is about 7. A fivefold level from pair 100 of the next
  // window, after its scale block, saturates its phi, and the window after it
  // takes a low scale from its own block. The block level test is off,
  // because the jump between two blocks would fail it as well.
  localparam int OBS2_JUMP_PAIR = 100;

  task automatic test_obs2_phi_sat();
    framer_t state;
    longint  plant_at;
    longint  n = window_cycles();
    int      seq;

    void'(nsd_plant_set("x_gain", 0.05 / OBS2_STIM_RMS));
    cfg.occ_min   = '0;
    cfg.level_tol = '0;
    obs2_clear();
    obs2_start();
    wait_verdicts(2, 4 * n + 20_000);

    obs2_wait_pair(int'(n) + OBS2_JUMP_PAIR, state, plant_at);
    seq = state.seq + 1;
    void'(nsd_plant_fault("x_gain", 0, plant_at, -1, 5.0));
    wait_verdicts(3, 5 * n + 20_000);

    obs2_report("phi_sat", seq - 1);
    obs2_report("phi_sat", seq);
    obs2_report("phi_sat", seq + 1);
    expect_true(obs2_window(seq - 1).tag.phi_shift >= 4, "the weak window before the jump has p below 4");
    expect_true(obs2_window(seq).tag.phi_shift >= 4, "the window of the jump has p below 4");
    for (int offset = -1; offset <= 1; offset++) obs2_expect_own_scale("phi_sat", seq + offset);
    expect_seq_cause(seq, CAUSE_PHI_SAT, CAUSE_PHI_SAT);
    expect_seq_cause(seq + 1, CAUSE_NONE, CAUSE_NONE);
    expect_true(obs2_window(seq + 1).tag.phi_shift <= 1, "p not lowered after the saturated window");
    expect_primary(CAUSE_PHI_SAT, 1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Level fall after the scale block
  // ---------------------------------------------------------------------------
  // x falls by 9 dB from pair 100 of a window and stays there, so the window
  // keeps the loud scale of its block while its mean power lies about 7 dB
  // lower. The own-level test refuses it with PHI_SCALE, and the window after
  // it takes the quiet scale of its own block. The fall also fails the block
  // level test, and the loud peak over the lower mean the reset PAPR_HIGH
  // limit, so both are opened to leave PHI_SCALE alone.
  localparam real OBS2_FALL_GAIN = 0.3548;  // -9 dB
  localparam int  OBS2_FALL_PAIR = 100;

  task automatic test_obs2_phi_low();
    framer_t     state;
    longint      plant_at;
    longint      n = window_cycles();
    int unsigned counter;
    int          seq;

    cfg.level_tol = '0;
    cfg.papr_max  = '1;
    obs2_clear();
    obs2_start();
    wait_verdicts(2, 4 * n + 20_000);

    obs2_wait_pair(int'(n) + OBS2_FALL_PAIR, state, plant_at);
    seq = state.seq + 1;
    void'(nsd_plant_fault("idle", 0, plant_at, -1, OBS2_FALL_GAIN));
    obs2_wait_verdict(seq + 1, 4 * n + 20_000);

    obs2_report("phi_low", seq - 1);
    obs2_report("phi_low", seq);
    obs2_report("phi_low", seq + 1);
    for (int offset = -1; offset <= 1; offset++) obs2_expect_own_scale("phi_low", seq + offset);
    expect_seq_cause(seq - 1, CAUSE_NONE, CAUSE_NONE);
    expect_seq_cause(seq, CAUSE_PHI_SCALE, CAUSE_PHI_SCALE);
    expect_true(obs2_window(seq).mask == cause_mask_t'(1) << CAUSE_PHI_SCALE, $sformatf(
                "window %0d with the fall after its scale block has mask 0x%05x", seq,
                obs2_window(seq).mask));
    expect_true(obs2_window(seq).tag.phi_shift <= obs2_window(seq - 1).tag.phi_shift + 1, $sformatf(
                "window %0d has p %0d, the loud window before it %0d", seq,
                obs2_window(seq).tag.phi_shift, obs2_window(seq - 1).tag.phi_shift));
    expect_seq_cause(seq + 1, CAUSE_NONE, CAUSE_NONE);
    expect_true(obs2_window(seq + 1).tag.phi_shift >= obs2_window(seq).tag.phi_shift + 3,
                $sformatf("window %0d after the fall has p %0d, the refused window %0d",
                          seq + 1, obs2_window(seq + 1).tag.phi_shift,
                          obs2_window(seq).tag.phi_shift));
    expect_primary(CAUSE_PHI_SCALE, 1'b1);

    reg_read(reg_cause_counter(int'(CAUSE_PHI_SCALE)), counter);
    $display("phi_low: CNT_CAUSE(PHI_SCALE) reads %0d", counter);
    expect_true(counter == obs_cause_count[CAUSE_PHI_SCALE] && counter != 0, $sformatf(
                "CNT_CAUSE(PHI_SCALE) reads %0d, %0d verdicts", counter,
                obs_cause_count[CAUSE_PHI_SCALE]));
  endtask

  // ---------------------------------------------------------------------------
  // r3 against a double-precision fit
  // ---------------------------------------------------------------------------
  // The smallest supported a3 per code makes 1/8 LSB-equivalent tightest
  localparam real OBS2_ACCURACY_A3  = 1.0 / 2048.0;
  localparam real OBS2_ACCURACY_LSB = 0.125;

  function automatic int obs2_result_index(input int seq);
    for (int i = nsd_loop_pkg::loop_results.size() - 1; i >= 0; i--)
      if (nsd_loop_pkg::loop_results[i].seq == seq) return i;
    return -1;
  endfunction

  // Double-precision fit of every window in a pair file, by sequence number
  task automatic obs2_fits(input string pairs, input string fits, output real fit_re[int],
                           output real fit_im[int]);
    string line;
    int    file;
    int    rc;

    fit_re.delete();
    fit_im.delete();
    rc = $system($sformatf("python3 %s/dv/model/ls_ref.py %s > %s 2>&1", loop_repo, pairs, fits));
    file = rc == 0 ? $fopen(fits, "r") : 0;
    if (file == 0) begin
      fail($sformatf("no double-precision fits of the windows, see %s", fits));
      return;
    end

    while ($fgets(line, file)) begin
      int  window;
      real re;
      real im;
      if ($sscanf(line, "%d %f %f", window, re, im) != 3) continue;
      fit_re[window] = re;
      fit_im[window] = im;
    end
    $fclose(file);
  endtask

  // ---------------------------------------------------------------------------
  // Bursts of one window alternating between two levels
  // ---------------------------------------------------------------------------
  // Each burst closes one window and aborts the next. It ends a fixed number
  // of cycles after tx_en rises, or with high = 0 a guard and 80 pairs after
  // the first close. Each window takes its scale from its own first block,
  // and the element must keep getting accepted windows. At N = 4,096 and
  // above, r3 of every accepted window is also held to the 1/8
  // LSB-equivalent target against a double-precision fit of its pairs.
  localparam int  OBS2_BURST_TAIL     = 80;
  localparam real OBS2_QUIET_GAIN     = 0.5012;  // 6 dB
  localparam int  OBS2_REFUSED_RUN    = 3;
  localparam int  OBS2_ACCURACY_LOG2N = 12;

  function automatic int obs2_first_close(input longint since);
    int     found = -1;
    longint earliest = 0;
    foreach (obs2_windows[seq])
      if (obs2_windows[seq].closed && obs2_windows[seq].end_cycle >= since &&
          (found < 0 || obs2_windows[seq].end_cycle < earliest)) begin
        found    = seq;
        earliest = obs2_windows[seq].end_cycle;
      end
    return found;
  endfunction

  function automatic string obs2_level_name(input real rms_fs);
    return $sformatf("%0.1f dBFS", 20.0 * $log10(rms_fs));
  endfunction

  task automatic test_obs2_phi_bursts(input int log2n, input int bursts, input int high,
                                      input int low, input real loud_rms, input real quiet_rms);
    longint      n;
    int          closed_seq[$];
    bit          loud_of[int];
    int          accepted[2] = '{0, 0};
    int          windows[2] = '{0, 0};
    int unsigned causes[2][CAUSE_SLOTS];
    string       level_name[2] = '{obs2_level_name(loud_rms), obs2_level_name(quiet_rms)};
    bit          accuracy = log2n >= OBS2_ACCURACY_LOG2N;
    int          run = 0;
    int          worst_run = 0;
    int          first_seq;
    longint      stop;

    foreach (causes[level, cause]) causes[level][cause] = 0;
    cfg.win_log2 = LOG2N_W'(log2n);
    n = window_cycles();
    cfg.block_tol = 8'(RESET_BLOCK_TOL);
    write_config();
    reg_write(REG_BLOCK_TOL, cfg.block_tol);
    obs2_clear();
    if (accuracy) begin
      void'(nsd_plant_set("a3_lsb", OBS2_ACCURACY_A3));
      nsd_loop_pkg::loop_pair_file = $fopen("phi_bursts_pairs.txt", "w");
    end
    cfg.enable = '1;
    reg_write(REG_CTRL, ctrl_word());

    for (int burst = 0; burst < bursts; burst++) begin
      bit     loud = burst % 2 == 0;
      longint start;

      void'(nsd_plant_set("x_gain", (loud ? loud_rms : quiet_rms) / OBS2_STIM_RMS));
      set_tx(1'b1);
      start = cycle;

      // First closed window of this burst. A close can reach fe_bus a few
      // cycles after tx_en falls, so a fixed burst is searched after its gap.
      first_seq = -1;
      if (high > 0) begin
        cycles(high - 1);
        set_tx(1'b0);
        cycles(low);
        first_seq = obs2_first_close(start);
      end else begin
        stop = cycle + 4 * n + 20_000;
        while (first_seq < 0 && cycle < stop) begin
          @(posedge clk);
          if (obs2_fe_bus.last === 1'b1) first_seq = int'(obs2_fe_bus.tag.seq);
        end
        if (first_seq >= 0) cycles(int'(cfg.guard_off) + OBS2_BURST_TAIL);
        set_tx(1'b0);
      end
      if (first_seq < 0) begin
        fail($sformatf("burst %0d closed no window", burst));
        break;
      end
      obs2_wait_verdict(first_seq, 2 * n + 20_000);
      closed_seq.push_back(first_seq);
      loud_of[first_seq] = loud;
      if (high == 0) cycles(low);
    end

    foreach (closed_seq[index]) begin
      obs2_window_t w = obs2_window(closed_seq[index]);
      int level = loud_of[closed_seq[index]] ? 0 : 1;
      obs2_report({test_name, " ", level_name[level]}, closed_seq[index]);
      windows[level]++;
      causes[level][w.cause]++;
      if (w.accept) begin
        accepted[level]++;
        run = 0;
      end else begin
        run++;
        if (run > worst_run) worst_run = run;
      end
    end
    for (int level = 0; level < 2; level++) begin
      $display("%s: %s, %0d of %0d closed windows accepted", test_name, level_name[level],
               accepted[level], windows[level]);
      for (int cause = 1; cause < CAUSES; cause++)
        if (causes[level][cause] != 0)
          $display("%s: %s, %0d refused by %s", test_name, level_name[level],
                   causes[level][cause], cause_name(cause));
    end
    $display("%s: %0d of %0d closed windows accepted, longest refused run %0d", test_name,
             accepted[0] + accepted[1], closed_seq.size(), worst_run);
    expect_true(closed_seq.size() == bursts, $sformatf(
                "%0d of %0d bursts closed a window", closed_seq.size(), bursts));
    expect_true(4 * (accepted[0] + accepted[1]) >= closed_seq.size(), $sformatf(
                "only %0d of %0d closed windows accepted", accepted[0] + accepted[1],
                closed_seq.size()));
    expect_true(worst_run <= OBS2_REFUSED_RUN, $sformatf(
                "%0d closed windows in a row refused, at most %0d allowed", worst_run,
                OBS2_REFUSED_RUN));
    foreach (closed_seq[index]) obs2_expect_own_scale(test_name, closed_seq[index]);
    if (accuracy) obs2_bursts_accuracy(closed_seq, loud_of, level_name);
  endtask

  task automatic obs2_bursts_accuracy(input int closed_seq[$], input bit loud_of[int],
                                      input string level_name[2]);
    real fit_re[int];
    real fit_im[int];
    real worst[2] = '{0.0, 0.0};
    int  solved[2] = '{0, 0};
    int  other[2] = '{0, 0};
    int  beyond = 0;

    cycles(1000);
    $fclose(nsd_loop_pkg::loop_pair_file);
    nsd_loop_pkg::loop_pair_file = 0;
    obs2_fits("phi_bursts_pairs.txt", "phi_bursts_fits.txt", fit_re, fit_im);

    foreach (closed_seq[index]) begin
      int  seq = closed_seq[index];
      int  level = loud_of[seq] ? 0 : 1;
      int  found = obs2_result_index(seq);
      real error;

      if (!obs2_window(seq).accept) continue;
      if (found < 0 || nsd_loop_pkg::loop_results[found].status != int'(RES_OK)) begin
        other[level]++;
        continue;
      end
      if (!fit_re.exists(seq)) begin
        fail($sformatf("accepted window %0d has no double-precision fit", seq));
        continue;
      end
      error = $sqrt((real'(nsd_loop_pkg::loop_results[found].r3_re) * 2.0 ** -20 - fit_re[seq]) ** 2 +
                    (real'(nsd_loop_pkg::loop_results[found].r3_im) * 2.0 ** -20 - fit_im[seq]) ** 2)
              / OBS2_ACCURACY_A3;
      solved[level]++;
      if (error > worst[level]) worst[level] = error;
      if (error > OBS2_ACCURACY_LSB) beyond++;
      $display("%s: %s window %0d, r3 %0d %0d, %0.4f LSB-equivalent from the fit", test_name,
               level_name[level], seq, nsd_loop_pkg::loop_results[found].r3_re,
               nsd_loop_pkg::loop_results[found].r3_im, error);
    end
    for (int level = 0; level < 2; level++)
      $display("%s: %s, %0d accepted windows solved, %0d with another status, worst r3 %0.4f LSB-equivalent, bound %0.3f",
               test_name, level_name[level], solved[level], other[level], worst[level],
               OBS2_ACCURACY_LSB);
    expect_true(beyond == 0, $sformatf(
                "%0d accepted windows with r3 beyond %0.3f LSB-equivalent of the double-precision fit",
                beyond, OBS2_ACCURACY_LSB));
  endtask

  // ---------------------------------------------------------------------------
  // Four-element switching
  // ---------------------------------------------------------------------------
  // The round robin runs at 0.05 FS rms, where p is about 7. Every window
  // takes its scale from its own block, so no window of any element is
  // refused by the phi scale, the first of each dwell included. ELEM_PHI_SHIFT
  // of each element must then read the p of its latest window that completed
  // its scale block.
  localparam int  OBS2_SWITCH_ROUNDS = 3;
  localparam real OBS2_SWITCH_RMS    = 0.05;

  task automatic test_obs2_phi_switch();
    longint      n = window_cycles();
    int          latest[MAX_ELEMENTS] = '{default: -1};
    int          verdicts[MAX_ELEMENTS] = '{default: 0};
    int          accepts[MAX_ELEMENTS] = '{default: 0};
    int          dwells[MAX_ELEMENTS] = '{default: 0};
    int unsigned causes[MAX_ELEMENTS][CAUSE_SLOTS];
    int          last_elem = -1;
    longint      stop;

    if (ELEMENTS != 4) begin
      fail("the test needs the four-element build");
      return;
    end
    foreach (causes[elem, cause]) causes[elem][cause] = 0;
    void'(nsd_plant_set("x_gain", OBS2_SWITCH_RMS / OBS2_STIM_RMS));
    cfg.occ_min = '0;
    cfg.block_tol = 8'(RESET_BLOCK_TOL);
    write_config();
    reg_write(REG_BLOCK_TOL, cfg.block_tol);
    obs2_clear();
    cfg.enable = '1;
    reg_write(REG_CTRL, ctrl_word());
    set_tx(1'b1);

    stop = cycle + 4 * OBS2_SWITCH_ROUNDS * 48 * (n + 200) + 100_000;
    while (nsd_elem_pkg::elem_switches < 4 * OBS2_SWITCH_ROUNDS && cycle < stop) @(posedge clk);
    expect_true(nsd_elem_pkg::elem_switches >= 4 * OBS2_SWITCH_ROUNDS, $sformatf(
                "only %0d switches within %0d cycles", nsd_elem_pkg::elem_switches, stop));
    set_tx(1'b0);
    cycles(3000);

    foreach (obs2_order[index]) begin
      obs2_window_t w = obs2_windows[obs2_order[index]];
      int elem = int'(w.tag.elem);
      if (elem != last_elem) dwells[elem]++;
      last_elem = elem;
      verdicts[elem]++;
      causes[elem][w.cause]++;
      if (w.accept) accepts[elem]++;
      if (obs2_scales[obs2_order[index]].block_done) latest[elem] = obs2_order[index];
      if (!w.closed) continue;
      obs2_expect_own_scale("phi_switch", obs2_order[index]);
      expect_true(!obs2_phi_refused(w), $sformatf(
                  "window %0d of element %0d refused by the phi scale, mask 0x%0h, p %0d",
                  w.tag.seq, elem, w.mask, w.tag.phi_shift));
    end
    for (int elem = 0; elem < ELEMENTS; elem++) begin
      int unsigned stored;
      int          expected = latest[elem] < 0 ? 0 : obs2_own_phi(latest[elem]);

      reg_read(elem_addr(elem, ELEM_PHI_SHIFT_OFFSET), stored);
      $display("phi_switch: element %0d, %0d dwells, %0d verdicts, %0d accepted, ELEM_PHI_SHIFT %0d, latest scale block in window %0d with p %0d",
               elem, dwells[elem], verdicts[elem], accepts[elem], stored, latest[elem], expected);
      expect_true(latest[elem] >= 0 && stored == expected, $sformatf(
                  "element %0d ELEM_PHI_SHIFT reads %0d, its latest scale block in window %0d gives %0d",
                  elem, stored, latest[elem], expected));
      for (int cause = 1; cause < CAUSES; cause++)
        if (causes[elem][cause] != 0)
          $display("phi_switch: element %0d, %0d refused by %s", elem, causes[elem][cause],
                   cause_name(cause));
      expect_true(dwells[elem] >= OBS2_SWITCH_ROUNDS - 1 && accepts[elem] != 0, $sformatf(
                  "element %0d served in %0d dwells with %0d accepted windows", elem,
                  dwells[elem], accepts[elem]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Short-fault causes, one directed window each
  // ---------------------------------------------------------------------------
  // Each test sets its own limit alone, with the others off, and places one
  // fault in mid-window. The faulty window is refused by that cause alone,
  // the windows on either side are accepted, and the cause counter reads
  // the number of such verdicts.
  typedef enum {
    OBS2_SHORT_GAP_RUN,
    OBS2_SHORT_DC,
    OBS2_SHORT_CREST,
    OBS2_SHORT_LEVEL
  } obs2_short_e;

  localparam int  OBS2_GAP_RUN_LIMIT = 10;
  localparam int  OBS2_GAP_PAIRS     = 20;
  localparam int  OBS2_DC_LIMIT      = 400;
  localparam real OBS2_DC_COUNTS     = 50.0;
  localparam int  OBS2_DC_PAIRS      = 256;
  localparam int  OBS2_CREST_MIN     = 16;  // peak-to-mean 2
  localparam real OBS2_TONE_LEVEL    = 0.25;
  localparam int  OBS2_TONE_PAIRS    = 256;
  localparam int  OBS2_LEVEL_TOL     = 64;  // one octave of x power
  localparam real OBS2_LEVEL_GAIN    = 0.3;
  localparam int  OBS2_LEVEL_PAIRS   = 128;

  task automatic test_obs2_short(input obs2_short_e kind);
    framer_t     state;
    longint      plant_at;
    longint      n = window_cycles();
    int unsigned counter;
    cause_e      cause;
    int          seq;

    cfg.gap_run   = '0;
    cfg.dc_limit  = '0;
    cfg.crest_min = '0;
    cfg.level_tol = '0;
    case (kind)
      OBS2_SHORT_GAP_RUN: begin
        cfg.gap_run = 10'(OBS2_GAP_RUN_LIMIT);
        cause = CAUSE_GAP_RUN;
      end
      OBS2_SHORT_DC: begin
        cfg.dc_limit = 16'(OBS2_DC_LIMIT);
        cause = CAUSE_DC;
      end
      OBS2_SHORT_CREST: begin
        cfg.crest_min = 8'(OBS2_CREST_MIN);
        cause = CAUSE_CREST;
      end
      default: begin
        cfg.level_tol = 8'(OBS2_LEVEL_TOL);
        cause = CAUSE_BLOCK_LEVEL;
      end
    endcase
    obs2_clear();
    obs2_start();
    wait_verdicts(3, 5 * n + 20_000);

    obs2_wait_pair(int'(n / 2) + 40, state, plant_at);
    seq = state.seq;
    case (kind)
      OBS2_SHORT_GAP_RUN: void'(nsd_plant_fault("gap", 0, plant_at, OBS2_GAP_PAIRS, 0.0));
      OBS2_SHORT_DC:
      void'(nsd_plant_fault("dc_jump", RAIL_OBS_Q, plant_at, OBS2_DC_PAIRS, OBS2_DC_COUNTS));
      OBS2_SHORT_CREST:
      void'(nsd_plant_fault("const_env", 0, plant_at, OBS2_TONE_PAIRS, OBS2_TONE_LEVEL));
      default: void'(nsd_plant_fault("idle", 0, plant_at, OBS2_LEVEL_PAIRS, OBS2_LEVEL_GAIN));
    endcase
    obs2_wait_verdict(seq + 1, 4 * n + 20_000);

    obs2_report(cause.name(), seq - 1);
    obs2_report(cause.name(), seq);
    obs2_report(cause.name(), seq + 1);
    expect_seq_cause(seq - 1, CAUSE_NONE, CAUSE_NONE);
    expect_seq_cause(seq, cause, cause);
    expect_true(obs2_window(seq).mask == cause_mask_t'(1) << cause, $sformatf(
                "faulty window %0d has mask 0x%0h, expected %s alone", seq,
                obs2_window(seq).mask, cause.name()));
    expect_seq_cause(seq + 1, CAUSE_NONE, CAUSE_NONE);
    expect_primary(cause, 1'b1);

    reg_read(reg_cause_counter(int'(cause)), counter);
    $display("%s: CNT_CAUSE reads %0d, %0d verdicts", cause.name(), counter,
             obs_cause_count[cause]);
    expect_true(counter == obs_cause_count[cause] && counter != 0, $sformatf(
                "CNT_CAUSE(%s) reads %0d, %0d verdicts", cause.name(), counter,
                obs_cause_count[cause]));
  endtask

  // ---------------------------------------------------------------------------
  // A 3 dB drop lasting one block in mid-window
  // ---------------------------------------------------------------------------
  // The drop covers one whole block, so that block differs from its
  // neighbours by 64 units, above the block tolerance, while its segment
  // changes by about 26.6 units, inside the gain tolerance.
  task automatic test_obs2_block_step(input int log2n);
    framer_t state;
    longint  plant_at;
    longint  n;
    int      seq;

    cfg.win_log2 = 5'(log2n);
    n = window_cycles();
    obs2_clear();
    obs2_start();
    wait_verdicts(1, 3 * n + 20_000);

    obs2_wait_pair(int'(n / 2) + OBS2_BLOCK, state, plant_at);
    seq = state.seq;
    void'(nsd_plant_fault("gain_step", 0, plant_at, OBS2_BLOCK, -3.0));
    wait_verdicts(3, 4 * n + 20_000);

    obs2_report("block_step", seq - 1);
    obs2_report("block_step", seq);
    obs2_report("block_step", seq + 1);
    expect_seq_cause(seq, CAUSE_NONE, CAUSE_NONE);
    expect_true(obs2_window(seq).block_step, $sformatf(
                "window %0d with a one-block 3 dB drop has no block_step", seq));
    expect_true(obs2_window(seq).block_dev <= -int'(cfg.block_tol) ||
                obs2_window(seq).block_dev > int'(cfg.block_tol), $sformatf(
                "block_dev_max %0d of the stepped window", obs2_window(seq).block_dev));
    expect_true(!obs2_window(seq - 1).block_step && !obs2_window(seq + 1).block_step,
                "a clean window next to the step has block_step");
  endtask

  // ---------------------------------------------------------------------------
  // A lasting 3 dB drop in the last 20 pairs of a window
  // ---------------------------------------------------------------------------
  // The last block sees about 15.6 units, and the look-ahead against that
  // block sees the rest, 48 units, well above the 32 that the last block
  // alone could show for any start inside it.
  task automatic test_obs2_step_last_pairs();
    framer_t state;
    longint  plant_at;
    longint  n = window_cycles();
    int      seq;

    obs2_clear();
    obs2_start();
    wait_verdicts(1, 3 * n + 20_000);

    obs2_wait_pair(int'(n) - 20, state, plant_at);
    seq = state.seq;
    void'(nsd_plant_fault("gain_step", 0, plant_at, -1, -3.0));
    wait_verdicts(3, 4 * n + 20_000);

    obs2_report("step_last_pairs", seq);
    obs2_report("step_last_pairs", seq + 1);
    expect_seq_cause(seq, CAUSE_NONE, CAUSE_NONE);
    expect_true(obs2_window(seq).block_step, $sformatf(
                "window %0d with a step in its last 20 pairs has no block_step", seq));
    expect_true(obs2_window(seq).block_dev <= -OBS2_LOOK_STEP, $sformatf(
                "block_dev_max %0d, expected the look-ahead drop of at least %0d units",
                obs2_window(seq).block_dev, OBS2_LOOK_STEP));
    expect_seq_cause(seq + 1, CAUSE_NONE, CAUSE_NONE);
    expect_true(!obs2_window(seq + 1).block_step, "the window after the step has block_step");
  endtask

  // ---------------------------------------------------------------------------
  // A lasting step in the last window of a dwell
  // ---------------------------------------------------------------------------
  // The dwell ends with the verdict of its third window, and the switch halts
  // the window after it, so the look-ahead of the last closed window is taken
  // from pairs that no window keeps. A dwell can also end early on a pending
  // load, so the step is placed again, with the opposite sign, until it lands
  // in a window that was the last of its dwell.
  localparam int OBS2_DWELL_WINDOWS = 3;
  localparam int OBS2_DWELL_TRIES   = 6;

  task automatic test_obs2_dwell_end();
    framer_t state;
    longint  plant_at;
    longint  n = window_cycles();
    longint  stop;
    real     step = -3.0;
    bit      placed = 1'b0;
    int      seq;

    if (ELEMENTS != 4) begin
      fail("the test needs the four-element build");
      return;
    end
    cfg.dwell_windows = 8'(OBS2_DWELL_WINDOWS);
    cfg.block_tol = 8'(RESET_BLOCK_TOL);
    write_config();
    reg_write(REG_BLOCK_TOL, cfg.block_tol);
    obs2_clear();
    cfg.enable = '1;
    reg_write(REG_CTRL, ctrl_word());
    set_tx(1'b1);
    wait_verdicts(8, 16 * n + 40_000);

    for (int attempt = 0; attempt < OBS2_DWELL_TRIES && !placed; attempt++) begin
      stop = cycle + 20 * n;
      do begin
        wait_open_window(int'(n) - 320, int'(n) - 220, state, 4 * n);
      end while (obs2_dwell_verdicts != OBS2_DWELL_WINDOWS - 1 && cycle < stop);
      if (cycle >= stop) break;
      seq = state.seq;
      plant_at = plant_cycle() + longint'(int'(n) - 20 - state.count) - 3;
      void'(nsd_plant_fault("gain_step", 0, plant_at, -1, step));

      // The halt verdict of the next window can come ahead of this one's
      obs2_wait_verdict(seq + 1, 3 * n + 20_000);
      obs2_wait_verdict(seq, 3 * n + 20_000);
      obs2_report("dwell_end", seq);
      obs2_report("dwell_end", seq + 1);
      placed = !obs2_window(seq + 1).closed && obs2_window(seq + 1).cause == CAUSE_HALT;
      step = -step;
    end

    expect_true(placed, "no step landed in the last window of a dwell");
    if (placed) begin
      expect_seq_cause(seq, CAUSE_NONE, CAUSE_NONE);
      expect_true(obs2_window(seq).block_step, $sformatf(
                  "last window %0d of a dwell with a step in its last 20 pairs has no block_step",
                  seq));
      expect_true(obs2_window(seq).block_dev <= -OBS2_LOOK_STEP ||
                  obs2_window(seq).block_dev >= OBS2_LOOK_STEP, $sformatf(
                  "block_dev_max %0d, expected the look-ahead step of at least %0d units",
                  obs2_window(seq).block_dev, OBS2_LOOK_STEP));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Service ending a few pairs after a close
  // ---------------------------------------------------------------------------
  // The verdict of the closed window must still come, no later than its close
  // report or the end of its longest look-ahead. The window opened after it
  // aborts at the cut, and its verdict comes 8 cycles later, ahead of the
  // closed window's verdict when the cut falls before the close report.
  typedef enum {
    OBS2_BURST_END,
    OBS2_LOAD_BLANK,
    OBS2_FREEZE
  } obs2_cut_e;

  localparam int OBS2_ABORT_DELAY = 8;

  function automatic int obs2_verdicts_of(input int seq);
    int count = 0;
    foreach (obs2_order[index]) if (obs2_order[index] == (seq & 8'hFF)) count++;
    return count;
  endfunction

  // An aborted window's verdict in the cycle of the bound moves the closed
  // window's verdict one cycle later
  function automatic void obs2_expect_bound(input int seq, input string what);
    obs2_window_t w = obs2_window(seq);
    longint bound = longint'((OBS2_SCALE_PAIRS > OBS2_BLOCK ? OBS2_SCALE_PAIRS : OBS2_BLOCK) +
                             OBS2_LOOK_DELAY);
    if (obs2_abort_verdicts.exists(w.end_cycle + bound)) bound++;
    obs2_report(what, seq);
    expect_true(w.seen, $sformatf("%s: window %0d got no verdict", what, seq));
    expect_true(!w.seen || w.verdict_cycle - w.end_cycle <= bound, $sformatf(
                "%s: verdict of window %0d came %0d cycles after its last pair, bound %0d", what,
                seq, w.verdict_cycle - w.end_cycle, bound));
  endfunction

  function automatic void obs2_expect_abort(input int seq, input string what);
    obs2_window_t w = obs2_window(seq);
    obs2_report(what, seq);
    expect_true(w.seen && !w.closed && w.verdict_cycle - w.end_cycle == OBS2_ABORT_DELAY,
                $sformatf("%s: aborted window %0d has its verdict %0d cycles after its end, expected %0d",
                          what, seq, w.verdict_cycle - w.end_cycle, OBS2_ABORT_DELAY));
  endfunction

  // The register write takes effect at its last bit, so it is started that
  // many cycles ahead of the wanted pair.
  longint obs2_write_cycles;

  task automatic obs2_measure_write();
    longint start = cycle;
    cfg.freeze = 1'b1;
    fork
      reg_write(REG_CTRL, ctrl_word());
    join_none
    while (obs2_freeze !== 1'b1) @(posedge clk);
    obs2_write_cycles = cycle - start;
    wait fork;
    cfg.freeze = 1'b0;
    reg_write(REG_CTRL, ctrl_word());
  endtask

  task automatic obs2_cut(input obs2_cut_e cut, input int pairs_after);
    framer_t state;
    longint  n = window_cycles();
    int      lead = int'(cfg.tx_delay) + 3;
    int      seq;
    string   what = $sformatf("%s %0d pairs after a close", cut.name(), pairs_after);

    // A load needs a committed code waiting for its grant
    if (cut == OBS2_LOAD_BLANK) begin
      longint stop = cycle + 40 * n;
      while (nsd_loop_pkg::loop_load_pending == 0 && cycle < stop) @(posedge clk);
      if (nsd_loop_pkg::loop_load_pending == 0) begin
        fail("no load waiting for a grant");
        return;
      end
    end
    if (cut == OBS2_FREEZE) lead += int'(obs2_write_cycles);

    wait_open_window(int'(n) - lead - 200, int'(n) - lead - 100, state, 4 * n);
    seq = state.seq;
    repeat (int'(n) - state.count + pairs_after - lead) @(posedge clk);
    case (cut)
      OBS2_BURST_END: #1 tx_en = 1'b0;
      OBS2_LOAD_BLANK: begin
        #1 load_strobe = 1'b1;
        @(posedge clk);
        #1 load_strobe = 1'b0;
      end
      default: begin
        cfg.freeze = 1'b1;
        reg_write(REG_CTRL, ctrl_word());
      end
    endcase
    obs2_wait_verdict(seq + 1, 2 * n + 20_000);
    obs2_wait_verdict(seq, 2 * n + 20_000);
    obs2_expect_bound(seq, what);
    obs2_expect_abort(seq + 1, what);
    expect_true(obs2_verdicts_of(seq) == 1 && obs2_verdicts_of(seq + 1) == 1, $sformatf(
                "%s: windows %0d and %0d have %0d and %0d verdicts", what, seq, seq + 1,
                obs2_verdicts_of(seq), obs2_verdicts_of(seq + 1)));
    if (pairs_after < OBS2_GUARD_OFF)
      expect_seq_cause(seq, cut == OBS2_FREEZE ? CAUSE_HALT : CAUSE_TAIL, CAUSE_TAIL);
    else expect_seq_cause(seq, CAUSE_NONE, CAUSE_NONE);
    expect_seq_cause(seq + 1, cut == OBS2_FREEZE ? CAUSE_HALT : CAUSE_ABORT, CAUSE_ABORT);

    cfg.freeze = 1'b0;
    reg_write(REG_CTRL, ctrl_word());
    set_tx(1'b1);
    wait_verdicts(2, 4 * n + 20_000);
  endtask

  task automatic test_obs2_cut(input obs2_cut_e cut);
    int pairs[3] = '{8, 30, 50};

    cfg.guard_off = 8'(OBS2_GUARD_OFF);
    cfg.boundary_load_en = cut == OBS2_LOAD_BLANK;
    obs2_clear();
    obs2_start();
    if (cut == OBS2_FREEZE) obs2_measure_write();
    wait_verdicts(1, 3 * window_cycles() + 20_000);
    foreach (pairs[index]) obs2_cut(cut, pairs[index]);
  endtask

  // ---------------------------------------------------------------------------
  // Aborted window's verdict in the cycle of a closed window's verdict
  // ---------------------------------------------------------------------------
  // With guard_on = 0, tx_en low for one cycle takes exactly one slot out of
  // service. The window opened on the slot after the close of window n then
  // aborts at a chosen entry t + offset, where t is the cycle of n's last pair
  // on fe_bus, and the next window opens on the slot after the abort and
  // halts when the drain toward HOLD stops the framer. At offset D - 1 the
  // abort's verdict falls in n's due cycle t + D + 7, and n's verdict must
  // follow one cycle later. Around it the expected cycle of n's verdict is
  // formed from the window ends that the test sees, so a halt's verdict in
  // the due cycle slips it as well.
  localparam int OBS2_COLLIDE_AT    = OBS2_SCALE_PAIRS - 1;
  localparam int OBS2_COLLIDE_SPAN  = 200;
  localparam int OBS2_COLLIDE_TRIES = 4;

  // Window ends this close to the end of the span may have their verdict after it
  localparam int OBS2_COLLIDE_MARGIN = OBS2_SCALE_PAIRS + OBS2_LOOK_DELAY + 2;

  // A tx_en drop made just after an edge reaches fe_bus tx_delay + 6 cycles
  // later, one cycle to its sampling edge and five front-end stages
  localparam int OBS2_TX_TO_BUS = 6;

  tail_event_t obs2_tail;
  logic        obs2_qual_busy;

  if (ELEMENTS == 4) begin : g_obs2_collide_dpd4
    assign obs2_tail      = g_dpd4.u_dut.u_core.fe_tail;
    assign obs2_qual_busy = g_dpd4.u_dut.u_core.qual_seq_busy;
  end else begin : g_obs2_collide_dpd1
    assign obs2_tail      = g_dpd1.u_dut.u_core.fe_tail;
    assign obs2_qual_busy = g_dpd1.u_dut.u_core.qual_seq_busy;
  end

  function automatic longint obs2_max(input longint first, input longint second);
    return first > second ? first : second;
  endfunction

  task automatic obs2_collide(input int offset, output bit collided);
    longint      stop = cycle + 8 * window_cycles() + 20_000;
    string       what = $sformatf("collide t + %0d", offset);
    int          seq = -1;
    int          next = -1;
    int          log2n = 0;
    bit          ended = 1'b0;
    longint      last_at = -1;
    longint      next_first_at = -1;
    longint      tail_at = -1;
    longint      look_at = -1;
    int          look_pairs = 0;
    longint      drop_at = -1;
    longint      due;
    longint      expected;
    longint      busy_low_at = -1;
    longint      end_at[int];
    bit          end_closed[int];
    int          verdicts[int];
    longint      verdict_at[int];
    cause_e      verdict_cause[int];
    bit          abort_verdict_at[longint];
    verdict_t    closed_verdict;
    qual_stats_t closed_stats;
    longint      sum_x = 0;
    longint      sum_y = 0;
    int          peak_x = 0;
    int          clip_pair = 0;
    int          clip_rail[RAILS] = '{default: 0};

    collided = 1'b0;

    // A closed window n, followed at once by window n + 1
    for (int attempt = 0; attempt < OBS2_COLLIDE_TRIES && !ended; attempt++) begin
      seq = -1;
      while (cycle < stop && !ended) begin
        @(posedge clk);
        if (seq < 0) begin
          if (obs2_fe_bus.pair === 1'b1 && obs2_fe_bus.first === 1'b1) begin
            seq       = int'(obs2_fe_bus.tag.seq);
            log2n     = int'(obs2_fe_bus.tag.log2n);
            sum_x     = 0;
            sum_y     = 0;
            peak_x    = 0;
            clip_pair = 0;
            clip_rail = '{default: 0};
          end else continue;
        end
        if (int'(obs2_fe_bus.tag.seq) != seq) continue;
        if (obs2_fe_bus.abort === 1'b1) break;
        if (obs2_fe_bus.pair !== 1'b1) continue;

        // Statistics of window n as Qualifier Specification 4 defines them
        for (int rail = 0; rail < RAILS; rail++) clip_rail[rail] += int'(obs2_fe_bus.rail_hit[rail]);
        if (obs2_fe_bus.clip === 1'b1) clip_pair++;
        else begin
          sum_x += longint'(obs2_fe_bus.x_pow);
          sum_y += longint'(obs2_fe_bus.y_pow);
          if (int'(obs2_fe_bus.x_pow) > peak_x) peak_x = int'(obs2_fe_bus.x_pow);
        end
        if (obs2_fe_bus.last === 1'b1) begin
          last_at = cycle;
          ended   = 1'b1;
        end
      end
    end
    if (!ended) begin
      fail($sformatf("%s: no window closed in %0d tries", what, OBS2_COLLIDE_TRIES));
      return;
    end
    next = (seq + 1) & 8'hFF;
    drop_at = last_at + longint'(offset - int'(cfg.tx_delay) - OBS2_TX_TO_BUS);
    end_at[seq] = last_at;
    end_closed[seq] = 1'b1;

    // Cut, and every entry, tail event and verdict up to the end of the span
    while (cycle < last_at + OBS2_COLLIDE_SPAN) begin
      @(posedge clk);

      if (obs2_fe_bus.pair === 1'b1 && obs2_fe_bus.first === 1'b1 &&
          int'(obs2_fe_bus.tag.seq) == next)
        next_first_at = cycle;
      if (obs2_fe_bus.last === 1'b1 || obs2_fe_bus.abort === 1'b1) begin
        end_at[int'(obs2_fe_bus.tag.seq)]     = cycle;
        end_closed[int'(obs2_fe_bus.tag.seq)] = obs2_fe_bus.last;
      end

      // Look-ahead of window n (Qualifier Specification 8.2)
      if (look_at < 0) begin
        if (obs2_fe_bus.service !== 1'b1) look_at = cycle;
        else begin
          look_pairs++;
          if (look_pairs == OBS2_BLOCK || obs2_fe_bus.last === 1'b1 || obs2_fe_bus.abort === 1'b1)
            look_at = cycle;
        end
      end

      if (obs2_tail.valid === 1'b1 && int'(obs2_tail.tag.seq) == seq) tail_at = cycle;

      if (obs2_verdict.valid === 1'b1) begin
        automatic int verdict_seq = int'(obs2_verdict.tag.seq);
        verdicts[verdict_seq] = verdicts.exists(verdict_seq) ? verdicts[verdict_seq] + 1 : 1;
        verdict_at[verdict_seq] = cycle;
        verdict_cause[verdict_seq] = obs2_verdict.cause;
        if (verdict_seq == seq) begin
          closed_verdict = obs2_verdict;
          closed_stats   = obs2_stats;
        end else if (end_at.exists(verdict_seq) && !end_closed[verdict_seq]) begin
          abort_verdict_at[cycle] = 1'b1;
        end
      end

      // qual_seq_busy up to the cycle before n's verdict
      if (!verdicts.exists(seq) && obs2_qual_busy !== 1'b1 && busy_low_at < 0) busy_low_at = cycle;

      if (cycle == drop_at) #1 tx_en = 1'b0;
      else if (cycle == drop_at + 1) #1 tx_en = 1'b1;
    end

    // Cycles of both windows
    due = obs2_max(obs2_max(last_at + OBS2_ABORT_DELAY, tail_at + 1),
                   obs2_max(look_at + OBS2_LOOK_DELAY, last_at + OBS2_SCALE_PAIRS + OBS2_LOOK_DELAY));
    expected = due;
    while (abort_verdict_at.exists(expected)) expected++;
    collided = abort_verdict_at.exists(due);
    $display("%s: window %0d last pair at t = %0d, tail event t + %0d, look-ahead end t + %0d, due t + %0d, verdict t + %0d%s",
             what, seq, last_at, tail_at - last_at, look_at - last_at, due - last_at,
             verdicts.exists(seq) ? verdict_at[seq] - last_at : -1,
             collided ? ", after an aborted window's verdict in its due cycle" : "");
    foreach (end_at[index]) begin
      if (index == seq) continue;
      $display("%s: window %0d %s at t + %0d, %s, verdict t + %0d (%0d verdicts)%s", what,
               index, end_closed[index] ? "closed" : "aborted", end_at[index] - last_at,
               verdicts.exists(index) ? cause_name(int'(verdict_cause[index])) : "no cause",
               verdicts.exists(index) ? verdict_at[index] - last_at : -1,
               verdicts.exists(index) ? verdicts[index] : 0,
               verdicts.exists(index) && verdict_at[index] == due ? ", in n's due cycle" : "");
    end

    // Placement of the cut
    expect_true(next_first_at == last_at + 1, $sformatf(
                "%s: window %0d opened at t + %0d, expected t + 1", what, next,
                next_first_at - last_at));
    expect_true(end_at.exists(next) && !end_closed[next] && end_at[next] == last_at + offset,
                $sformatf("%s: window %0d ended at t + %0d, expected an abort at t + %0d", what,
                          next, end_at.exists(next) ? end_at[next] - last_at : -1, offset));
    if (offset == OBS2_COLLIDE_AT)
      expect_true(verdicts.exists(next) && verdict_at[next] == due, $sformatf(
                  "%s: the verdict of window %0d is not in the due cycle t + %0d of window %0d",
                  what, next, due - last_at, seq));

    // Verdict cycles and one verdict each
    expect_true(verdicts.exists(seq) && verdict_at[seq] == expected, $sformatf(
                "%s: closed window %0d has its verdict at t + %0d, expected t + %0d", what, seq,
                verdicts.exists(seq) ? verdict_at[seq] - last_at : -1, expected - last_at));
    foreach (end_at[index]) begin
      if (end_at[index] > last_at + OBS2_COLLIDE_SPAN - OBS2_COLLIDE_MARGIN) continue;
      expect_true(verdicts.exists(index) && verdicts[index] == 1, $sformatf(
                  "%s: window %0d has %0d verdicts", what, index,
                  verdicts.exists(index) ? verdicts[index] : 0));
      if (!end_closed[index])
        expect_true(verdicts.exists(index) &&
                    verdict_at[index] == end_at[index] + OBS2_ABORT_DELAY, $sformatf(
                    "%s: aborted window %0d has its verdict %0d cycles after its end, expected %0d",
                    what, index, verdicts.exists(index) ? verdict_at[index] - end_at[index] : -1,
                    OBS2_ABORT_DELAY));
    end
    expect_true(busy_low_at < 0, $sformatf(
                "%s: qual_seq_busy low at t + %0d, before the verdict of window %0d", what,
                busy_low_at - last_at, seq));

    // Outcome and statistics of window n
    if (verdicts.exists(seq)) begin
      $display("%s: window %0d %s, pwr_x %0d, pwr_y %0d, peak_x %0d, clip_pair %0d at its verdict",
               what, seq, cause_name(int'(closed_verdict.cause)), closed_stats.pwr_x,
               closed_stats.pwr_y, closed_stats.peak_x, closed_stats.clip_pair);
      expect_true(closed_verdict.accept && closed_verdict.cause == CAUSE_NONE &&
                  closed_verdict.cause_mask == '0, $sformatf(
                  "%s: closed window %0d ended with %s, mask 0x%05x", what, seq,
                  cause_name(int'(closed_verdict.cause)), closed_verdict.cause_mask));
      expect_true(int'(closed_stats.tag.seq) == seq &&
                  longint'(closed_stats.pwr_x) == sum_x >> log2n &&
                  longint'(closed_stats.pwr_y) == sum_y >> log2n &&
                  int'(closed_stats.peak_x) == peak_x &&
                  int'(closed_stats.clip_pair) == clip_pair, $sformatf(
                  "%s: statistics of window %0d at its verdict are tag %0d, pwr_x %0d, pwr_y %0d, peak_x %0d, clip_pair %0d, its pairs give %0d, %0d, %0d, %0d",
                  what, seq, closed_stats.tag.seq, closed_stats.pwr_x, closed_stats.pwr_y,
                  closed_stats.peak_x, closed_stats.clip_pair, sum_x >> log2n, sum_y >> log2n,
                  peak_x, clip_pair));
      for (int rail = 0; rail < RAILS; rail++)
        expect_true(int'(closed_stats.clip_rail[rail]) == clip_rail[rail], $sformatf(
                    "%s: clip_rail[%0d] of window %0d reads %0d, its pairs give %0d", what, rail,
                    seq, closed_stats.clip_rail[rail], clip_rail[rail]));
    end
  endtask

  task automatic test_obs2_collide();
    int collisions = 0;
    int cuts = 0;
    bit collided;

    cfg.guard_on = '0;
    obs2_clear();
    obs2_start();
    wait_verdicts(1, 3 * window_cycles() + 20_000);

    for (int offset = OBS2_COLLIDE_AT - 2; offset <= OBS2_COLLIDE_AT + 2; offset++) begin
      obs2_collide(offset, collided);
      cuts++;
      if (collided) collisions++;
    end
    $display("collide: %0d of %0d cuts put an aborted window's verdict in a closed window's due cycle",
             collisions, cuts);
  endtask

  // ---------------------------------------------------------------------------
  // Gap floor equal to a block's mean
  // ---------------------------------------------------------------------------
  // A quarter-rate tone over pairs 288 to 415 puts the same |x|^2 in every
  // pair of block 5. The DC estimates are frozen and the plant's reference
  // offsets set to them, with the reference noise off, so the corrected pairs
  // hold the tone exactly. The engine is disabled, so no load blank cuts a
  // window, and the block level test is off, because the tone block lies
  // 6 dB below the signal.
  localparam int OBS2_EDGE_AMPLITUDE = 64;
  localparam int OBS2_EDGE_FLOOR     = OBS2_EDGE_AMPLITUDE * OBS2_EDGE_AMPLITUDE;
  localparam int OBS2_EDGE_BLOCK     = 5;
  localparam int OBS2_EDGE_START     = OBS2_EDGE_BLOCK * OBS2_BLOCK - OBS2_BLOCK / 2;
  localparam int OBS2_EDGE_PAIRS     = 2 * OBS2_BLOCK;
  localparam int OBS2_EDGE_BLOCKS    = (1 << RESET_WIN_LOG2) / OBS2_BLOCK;
  localparam int OBS2_SEGMENT        = (1 << RESET_WIN_LOG2) / 8;
  localparam int OBS2_SEGMENT_BLOCKS = OBS2_SEGMENT / OBS2_BLOCK;

  // Unclipped x sum of every block, and the pairs of block 5 off the tone
  bit     obs2_edge_on;
  longint obs2_edge_sum  [256][OBS2_EDGE_BLOCKS];
  int     obs2_edge_off  [256];
  int     obs2_edge_index[256];

  always @(posedge clk) begin
    if (obs2_edge_on && core_rst_n_sync === 1'b1 && obs2_fe_bus.pair === 1'b1) begin
      automatic int seq = int'(obs2_fe_bus.tag.seq);
      automatic int block;
      if (obs2_fe_bus.first === 1'b1) begin
        obs2_edge_index[seq] = 0;
        obs2_edge_off[seq]   = 0;
        for (int k = 0; k < OBS2_EDGE_BLOCKS; k++) obs2_edge_sum[seq][k] = 0;
      end
      block = obs2_edge_index[seq] / OBS2_BLOCK;
      if (block < OBS2_EDGE_BLOCKS && obs2_fe_bus.clip !== 1'b1)
        obs2_edge_sum[seq][block] += longint'(obs2_fe_bus.x_pow);
      if (block == OBS2_EDGE_BLOCK &&
          (obs2_fe_bus.clip === 1'b1 || int'(obs2_fe_bus.x_pow) != OBS2_EDGE_FLOOR))
        obs2_edge_off[seq]++;
      obs2_edge_index[seq]++;
    end
  end

  // Verdict registers of the last verdict, read together under TLM_HOLD. mask
  // joins CAUSE_MASK and CAUSE_MASK_HI.
  task automatic obs2_read_verdict(output int unsigned verdict, output int unsigned verdict_seq,
                                   output int unsigned mask);
    int unsigned low;
    int unsigned high;
    cfg.tlm_hold = 1'b1;
    reg_write(REG_CTRL, ctrl_word());
    reg_read(REG_VERDICT, verdict);
    reg_read(REG_VERDICT_SEQ, verdict_seq);
    reg_read(REG_CAUSE_MASK, low);
    reg_read(REG_CAUSE_MASK_HI, high);
    cfg.tlm_hold = 1'b0;
    reg_write(REG_CTRL, ctrl_word());
    mask = low | (high << CAUSE_MASK_LOW_W);
  endtask

  // One window with the tone over block 5 at the floor now set. The window
  // must hold the case: block 5 on the tone in every pair, every other block
  // and every segment at or above the floor, so that only block 5 can fall
  // below it.
  task automatic obs2_edge_window(input string what, input int floor, output int seq,
                                  output int unsigned verdict, output int unsigned mask);
    framer_t     state;
    longint      plant_at;
    longint      n = window_cycles();
    longint      block_floor = longint'(floor) * OBS2_BLOCK;
    longint      segment_floor = longint'(floor) * OBS2_SEGMENT;
    longint      lowest_block = -1;
    longint      lowest_segment = -1;
    int unsigned verdict_seq;

    obs2_wait_pair(OBS2_EDGE_START, state, plant_at);
    seq = state.seq;
    void'(nsd_plant_fault("const_env", 0, plant_at, OBS2_EDGE_PAIRS,
                          real'(OBS2_EDGE_AMPLITUDE) / 512.0));
    obs2_wait_verdict(seq, 2 * n + 20_000);
    obs2_read_verdict(verdict, verdict_seq, mask);
    obs2_report(what, seq);

    for (int block = 0; block < OBS2_EDGE_BLOCKS; block++) begin
      if (block != OBS2_EDGE_BLOCK &&
          (lowest_block < 0 || obs2_edge_sum[seq][block] < lowest_block))
        lowest_block = obs2_edge_sum[seq][block];
    end
    for (int segment = 0; segment < OBS2_EDGE_BLOCKS / OBS2_SEGMENT_BLOCKS; segment++) begin
      longint sum = 0;
      for (int k = 0; k < OBS2_SEGMENT_BLOCKS; k++)
        sum += obs2_edge_sum[seq][segment * OBS2_SEGMENT_BLOCKS + k];
      if (lowest_segment < 0 || sum < lowest_segment) lowest_segment = sum;
    end
    $display("%s: window %0d, GAP_FLOOR %0d, block %0d x sum %0d (%0d pairs off the tone), lowest other block %0d, floor times B %0d, lowest segment %0d, floor times %0d %0d",
             what, seq, floor, OBS2_EDGE_BLOCK, obs2_edge_sum[seq][OBS2_EDGE_BLOCK],
             obs2_edge_off[seq], lowest_block, block_floor, lowest_segment, OBS2_SEGMENT,
             segment_floor);
    $display("%s: VERDICT 0x%04h, VERDICT_SEQ 0x%03h, CAUSE_MASK 0x%05h at the ports", what,
             verdict, verdict_seq, mask);
    expect_true(obs2_edge_index[seq] == int'(n) && obs2_edge_off[seq] == 0 &&
                obs2_edge_sum[seq][OBS2_EDGE_BLOCK] == longint'(OBS2_EDGE_FLOOR) * OBS2_BLOCK,
                $sformatf("%s: window %0d has %0d pairs and block %0d sums to %0d with %0d pairs off the tone, expected %0d pairs and %0d",
                          what, seq, obs2_edge_index[seq], OBS2_EDGE_BLOCK,
                          obs2_edge_sum[seq][OBS2_EDGE_BLOCK], obs2_edge_off[seq], n,
                          longint'(OBS2_EDGE_FLOOR) * OBS2_BLOCK));
    expect_true(lowest_block >= block_floor && lowest_segment >= segment_floor, $sformatf(
                "%s: window %0d has its lowest other block at %0d against %0d and its lowest segment at %0d against %0d",
                what, seq, lowest_block, block_floor, lowest_segment, segment_floor));
    expect_true((verdict_seq & 'hFF) == seq, $sformatf(
                "%s: VERDICT_SEQ reads window %0d under hold, expected %0d", what,
                verdict_seq & 'hFF, seq));
  endtask

  // GAP_FLOOR equal to the tone's |x|^2 leaves block 5 at the floor, and the
  // window is accepted. One above it skips the block, and the window fails
  // GAP first, with GAP_RUN from the 128 tone pairs below the floor.
  task automatic test_obs2_gap_floor_edge();
    longint      n = window_cycles();
    int unsigned estimate;
    int unsigned verdict;
    int unsigned mask;
    int          seq;
    int          cause;

    cfg.dc_en     = 1'b0;
    cfg.level_tol = '0;
    cfg.gap_floor = POW_W'(OBS2_EDGE_FLOOR);
    void'(nsd_plant_set("tone_step", 0.25));
    void'(nsd_plant_set("ref_snr_db", 300.0));
    obs2_clear();
    obs2_edge_on = 1'b1;
    write_config();
    reg_read(REG_DC_EST_REF_I, estimate);
    void'(nsd_plant_set("dc_ref_i", real'($signed(10'(estimate)))));
    reg_read(REG_DC_EST_REF_Q, estimate);
    void'(nsd_plant_set("dc_ref_q", real'($signed(10'(estimate)))));
    set_tx(1'b1);
    wait_verdicts(2, 4 * n + 20_000);

    obs2_edge_window("floor at the block mean", OBS2_EDGE_FLOOR, seq, verdict, mask);
    cause = verdict_cause(verdict);
    expect_true(verdict[VERDICT_ACCEPT_BIT] && cause == CAUSE_NONE && mask == 0, $sformatf(
                "window %0d with block %0d's mean equal to GAP_FLOOR reads %s, cause %s, mask 0x%05h at the ports, expected an accept",
                seq, OBS2_EDGE_BLOCK, verdict[VERDICT_ACCEPT_BIT] ? "accept" : "reject",
                cause_name(cause), mask));
    expect_true(obs2_window(seq).accept && obs2_window(seq).mask == '0, $sformatf(
                "window %0d with block %0d's mean equal to GAP_FLOOR has mask 0x%05h at its verdict",
                seq, OBS2_EDGE_BLOCK, obs2_window(seq).mask));

    cfg.gap_floor = POW_W'(OBS2_EDGE_FLOOR + 1);
    reg_write(REG_GAP_FLOOR, cfg.gap_floor);
    do @(posedge clk); while (!(obs2_fe_bus.pair === 1'b1 && obs2_fe_bus.first === 1'b1));
    obs2_edge_window("floor above the block mean", OBS2_EDGE_FLOOR + 1, seq, verdict, mask);
    cause = verdict_cause(verdict);
    expect_true(!verdict[VERDICT_ACCEPT_BIT] && cause == CAUSE_GAP && mask[CAUSE_GAP] &&
                mask[CAUSE_GAP_RUN], $sformatf(
                "window %0d with block %0d's mean one below GAP_FLOOR reads %s, cause %s, mask 0x%05h at the ports, expected GAP first with GAP and GAP_RUN",
                seq, OBS2_EDGE_BLOCK, verdict[VERDICT_ACCEPT_BIT] ? "accept" : "reject",
                cause_name(cause), mask));
    expect_true(!obs2_window(seq).accept && obs2_window(seq).cause == CAUSE_GAP &&
                obs2_window(seq).mask[CAUSE_GAP] && obs2_window(seq).mask[CAUSE_GAP_RUN],
                $sformatf("window %0d with block %0d's mean one below GAP_FLOOR ends with %s, mask 0x%05h at its verdict",
                          seq, OBS2_EDGE_BLOCK, cause_name(int'(obs2_window(seq).cause)),
                          obs2_window(seq).mask));
    obs2_edge_on = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  task automatic run_obs2_test(input string name, output bit known);
    known = 1'b1;
    nsd_random_seed(seed);
    case (name)
      "phi_scale_005":    test_obs2_phi_scale(0.05, 24);
      "phi_scale_010":    test_obs2_phi_scale(0.10, 24);
      "phi_scale_025":    test_obs2_phi_scale(0.25, 24);
      "phi_scale_035":    test_obs2_phi_scale(0.35, 24);
      "phi_scale_0032":   test_obs2_phi_scale(0.0316, 24);
      "phi_sat_reject":   test_obs2_phi_sat();
      "phi_low_reject":   test_obs2_phi_low();
      "phi_bursts":       test_obs2_phi_bursts(12, 24, 0, 3000, OBS2_STIM_RMS,
                                               OBS2_STIM_RMS * OBS2_QUIET_GAIN);
      "phi_bursts_1k":    test_obs2_phi_bursts(10, 40, 1374, 600, 0.25, 0.125);
      "phi_switch":       test_obs2_phi_switch();
      "gap_run_reject":   test_obs2_short(OBS2_SHORT_GAP_RUN);
      "dc_reject":        test_obs2_short(OBS2_SHORT_DC);
      "crest_reject":     test_obs2_short(OBS2_SHORT_CREST);
      "level_reject":     test_obs2_short(OBS2_SHORT_LEVEL);
`ifdef NSD_TB_OPERATING_TESTS
      // The reset occupancy limit refuses every window at -30 dBFS and
      // N = 4,096, so this run measures the accuracy there with it off
      "accuracy_4k_occ_off": begin
        cfg.occ_min = '0;
        test_operating_accuracy(12, ELEMENTS == 1 ? 24 : 40);
      end
`endif
      "block_step_1k":    test_obs2_block_step(10);
      "block_step_64k":   test_obs2_block_step(16);
      "step_last_pairs":  test_obs2_step_last_pairs();
      "step_dwell_end":   test_obs2_dwell_end();
      "look_burst_end":   test_obs2_cut(OBS2_BURST_END);
      "look_load_blank":  test_obs2_cut(OBS2_LOAD_BLANK);
      "look_freeze":      test_obs2_cut(OBS2_FREEZE);
      "verdict_collide":  test_obs2_collide();
      "gap_floor_edge":   test_obs2_gap_floor_edge();
      default:            known = 1'b0;
    endcase
  endtask
