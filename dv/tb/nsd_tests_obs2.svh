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

  // Verdicts of the observed element since obs_sel last moved, as the dwell
  // counts them
  int           obs2_dwell_verdicts;
  logic [ELEM_W-1:0] obs2_sel_before;

  function automatic void obs2_clear();
    foreach (obs2_windows[seq]) obs2_windows[seq] = '{cause: cause_e'(0), default: 0};
    obs2_order.delete();
  endfunction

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
      end
      if (obs_sel !== obs2_sel_before) obs2_dwell_verdicts = 0;
      else if (obs2_verdict.valid === 1'b1 && obs2_verdict.tag.elem == obs_sel)
        obs2_dwell_verdicts++;
      obs2_sel_before = obs_sel;
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Phi scale of a window whose element last closed a window with this peak
  function automatic int obs2_phi_shift(input int peak);
    int exponent = $clog2(peak + 1) - 1;
    int shift = (51 - 3 * exponent) >>> 1;
    if (peak == 0) return 0;
    return shift < 0 ? 0 : (shift > 7 ? 7 : shift);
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
  // Every window takes p from the peak of its element's last closed window,
  // and no clean window saturates phi.
  task automatic test_obs2_phi_scale(input real rms_fs, input int windows);
    int kept   [MAX_ELEMENTS] = '{default: -1};
    int scaled = 0;

    void'(nsd_plant_set("x_gain", rms_fs / OBS2_STIM_RMS));
    cfg.occ_min = '0;
    obs2_clear();
    obs2_start();
    wait_verdicts(windows, (windows + 2) * window_cycles() + 20_000);

    foreach (obs2_order[index]) begin
      obs2_window_t w = obs2_windows[obs2_order[index]];
      int peak = kept[w.tag.elem];
      int expected = peak < 0 ? 0 : obs2_phi_shift(peak);
      expect_true(int'(w.tag.phi_shift) == expected, $sformatf(
                  "window %0d has p %0d after a kept peak of %0d, expected %0d", w.tag.seq,
                  w.tag.phi_shift, peak, expected));
      if (w.closed) kept[w.tag.elem] = w.peak_x;
      if (w.tag.phi_shift != 0) scaled++;
      expect_true(!w.mask[CAUSE_PHI_SAT], $sformatf(
                  "clean window %0d at %0.2f FS rms saturated phi with p %0d", w.tag.seq, rms_fs,
                  w.tag.phi_shift));
      expect_true(!w.closed || w.accept, $sformatf(
                  "clean window %0d at %0.2f FS rms rejected with %s", w.tag.seq, rms_fs,
                  cause_name(int'(w.cause))));
      obs2_report("phi_scale", int'(w.tag.seq));
    end
    expect_true(obs2_order.size() >= windows, $sformatf(
                "p checked on only %0d windows", obs2_order.size()));
    if (rms_fs <= 0.1)
      expect_true(scaled >= windows - 2, $sformatf(
                  "only %0d windows scaled phi at %0.2f FS rms", scaled, rms_fs));
  endtask

  // ---------------------------------------------------------------------------
  // Saturated phi after a level jump
  // ---------------------------------------------------------------------------
  // At 0.05 FS rms p is about 6. A fivefold level from the start of the next
  // window saturates its phi, and the window after it scales down again.
  task automatic test_obs2_phi_sat();
    framer_t state;
    longint  plant_at;
    longint  n = window_cycles();
    int      seq;

    void'(nsd_plant_set("x_gain", 0.05 / OBS2_STIM_RMS));
    cfg.occ_min = '0;
    obs2_clear();
    obs2_start();
    wait_verdicts(2, 4 * n + 20_000);

    obs2_wait_pair(int'(n) + 16, state, plant_at);
    seq = state.seq + 1;
    void'(nsd_plant_fault("x_gain", 0, plant_at, -1, 5.0));
    wait_verdicts(3, 5 * n + 20_000);

    obs2_report("phi_sat", seq - 1);
    obs2_report("phi_sat", seq);
    obs2_report("phi_sat", seq + 1);
    expect_true(obs2_window(seq - 1).tag.phi_shift >= 4, "the weak window before the jump has p below 4");
    expect_seq_cause(seq, CAUSE_PHI_SAT, CAUSE_PHI_SAT);
    expect_seq_cause(seq + 1, CAUSE_NONE, CAUSE_NONE);
    expect_true(obs2_window(seq + 1).tag.phi_shift <= 1, "p not lowered after the saturated window");
    expect_primary(CAUSE_PHI_SAT, 1'b1);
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
      obs2_wait_verdict(seq + 1, 3 * n + 20_000);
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
  // The verdict of the closed window must still come, at most one block and
  // the look-ahead latency after its last pair.
  typedef enum {
    OBS2_BURST_END,
    OBS2_LOAD_BLANK,
    OBS2_FREEZE
  } obs2_cut_e;

  function automatic void obs2_expect_bound(input int seq, input string what);
    obs2_window_t w = obs2_window(seq);
    longint bound = longint'(OBS2_BLOCK + OBS2_LOOK_DELAY);
    obs2_report(what, seq);
    expect_true(w.seen, $sformatf("%s: window %0d got no verdict", what, seq));
    expect_true(!w.seen || w.verdict_cycle - w.end_cycle <= bound, $sformatf(
                "%s: verdict of window %0d came %0d cycles after its last pair, bound %0d", what,
                seq, w.verdict_cycle - w.end_cycle, bound));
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
    obs2_expect_bound(seq, what);
    obs2_report(what, seq + 1);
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
  // Dispatch
  // ---------------------------------------------------------------------------
  task automatic run_obs2_test(input string name, output bit known);
    known = 1'b1;
    void'($urandom(seed));
    case (name)
      "phi_scale_005":    test_obs2_phi_scale(0.05, 8);
      "phi_scale_010":    test_obs2_phi_scale(0.10, 8);
      "phi_scale_025":    test_obs2_phi_scale(0.25, 8);
      "phi_scale_035":    test_obs2_phi_scale(0.35, 8);
      "phi_sat_reject":   test_obs2_phi_sat();
      "gap_run_reject":   test_obs2_short(OBS2_SHORT_GAP_RUN);
      "dc_reject":        test_obs2_short(OBS2_SHORT_DC);
      "crest_reject":     test_obs2_short(OBS2_SHORT_CREST);
      "level_reject":     test_obs2_short(OBS2_SHORT_LEVEL);
      "block_step_1k":    test_obs2_block_step(10);
      "block_step_64k":   test_obs2_block_step(16);
      "step_last_pairs":  test_obs2_step_last_pairs();
      "step_dwell_end":   test_obs2_dwell_end();
      "look_burst_end":   test_obs2_cut(OBS2_BURST_END);
      "look_load_blank":  test_obs2_cut(OBS2_LOAD_BLANK);
      "look_freeze":      test_obs2_cut(OBS2_FREEZE);
      default:            known = 1'b0;
    endcase
  endtask
