// =============================================================================
// nsd_tests_reject2.svh
// Fault size limits, seeding windows and far skew starts
// =============================================================================

  // ---------------------------------------------------------------------------
  // Fault kinds
  // ---------------------------------------------------------------------------
  typedef enum int {
    REJECT2_CLIP_BOTH    = 0,
    REJECT2_CLIP_ONE     = 1,
    REJECT2_GAIN_MID     = 2,
    REJECT2_GAIN_LATE    = 3,
    REJECT2_GAIN_PERSIST = 4,
    REJECT2_TX_GAP       = 5,
    REJECT2_IDLE         = 6,
    REJECT2_CONST_ENV    = 7,
    REJECT2_DC_JUMP      = 8,
    REJECT2_BURST_END    = 9
  } reject2_kind_e;

  localparam int    REJECT2_KINDS        = 10;
  localparam string REJECT2_NAMES[REJECT2_KINDS] = '{
      "clip_both", "clip_one", "gain_mid", "gain_late", "gain_persist", "tx_gap", "idle",
      "const_env", "dc_jump", "burst_end"
  };

  // A span far past the end of any test
  localparam longint REJECT2_FOREVER     = 64'd1_000_000_000;
  localparam int     REJECT2_ATTEMPTS    = 64;
  localparam int     REJECT2_LEAD        = 48;
  localparam int     REJECT2_SETTLE      = 24;
  localparam int     REJECT2_ADAPTED     = 8;
  localparam real    REJECT2_RAIL_OFFSET = 1000.0;

  // ---------------------------------------------------------------------------
  // Fault placement
  // ---------------------------------------------------------------------------
  // first and length are pair offsets from the start of the window picked.
  // A whole fault starts with the following window and runs for three windows.
  typedef struct {
    string                         plant_kind;
    int                            defence_kind;
    nsd_defence_pkg::span_mode_e   span;
    bit                            on_x;
    bit                            whole;
    int                            rail;
    int                            rail2;
    longint                        first;
    longint                        length;
    real                           value;
    int                            cause;
    int                            status;
    string                         size;
  } reject2_fault_t;

  function automatic reject2_fault_t reject2_fault(input int kind, input int log2n,
                                                   input bit caught);
    reject2_fault_t fault;
    longint         n;
    longint         segment;
    longint         block;
    longint         clip_count;

    n          = longint'(1) << log2n;
    segment    = n / 8;
    block      = n >= 512 ? 64 : n / 8;
    clip_count = n / 256 + 1 < block ? n / 256 + 1 : block;
    if (!caught) clip_count--;

    fault.plant_kind   = "";
    fault.defence_kind = nsd_defence_pkg::FAULT_NONE;
    fault.span         = nsd_defence_pkg::SPAN_OVERLAP;
    fault.on_x         = 1'b0;
    fault.whole        = 1'b0;
    fault.rail         = 0;
    fault.rail2        = -1;
    fault.first        = 5 * segment;
    fault.length       = 0;
    fault.value        = 0.0;
    fault.cause        = int'(CAUSE_NONE);
    fault.status       = int'(RES_OK);

    case (kind)
      // Pairs with a raw word at the rail are clipped and freeze the DC estimate,
      // so the count of clipped pairs is exact. A run that fills a whole block
      // fails the gap test first, which is the smaller size from N = 16,384 up.
      REJECT2_CLIP_BOTH, REJECT2_CLIP_ONE: begin
        fault.plant_kind   = "dc_jump";
        fault.defence_kind = kind == REJECT2_CLIP_BOTH ? nsd_defence_pkg::FAULT_CLIP_BOTH :
                                                         nsd_defence_pkg::FAULT_CLIP_ONE;
        fault.rail         = RAIL_OBS_I;
        fault.rail2        = kind == REJECT2_CLIP_BOTH ? RAIL_REF_I : -1;
        fault.length       = clip_count;
        fault.value        = REJECT2_RAIL_OFFSET;
        fault.cause        = n / 256 + 1 < block ? int'(CAUSE_CLIP) : int'(CAUSE_GAP);
        fault.size         = $sformatf("%0d clipped pairs", clip_count);
      end

      // Receiver steps from a block boundary to the end of the window
      REJECT2_GAIN_MID: begin
        fault.plant_kind   = "gain_step";
        fault.defence_kind = nsd_defence_pkg::FAULT_GAIN_MID;
        fault.span         = nsd_defence_pkg::SPAN_STEP;
        fault.length       = n - fault.first;
        fault.value        = caught ? 0.6 : 0.2;
        fault.status       = int'(RES_BLOCK_STEP);
        fault.size         = $sformatf("%.1f dB from pair %0d", fault.value, fault.first);
      end
      REJECT2_GAIN_LATE, REJECT2_GAIN_PERSIST: begin
        fault.plant_kind   = "gain_step";
        fault.defence_kind = nsd_defence_pkg::FAULT_GAIN_LATE;
        fault.span         = nsd_defence_pkg::SPAN_STEP;
        fault.first        = n - 20;
        fault.length       = kind == REJECT2_GAIN_LATE ? 20 : REJECT2_FOREVER;
        if (kind == REJECT2_GAIN_LATE) fault.value = caught ? 1.8 : 0.6;
        else fault.value = caught ? 1.0 : 0.3;
        fault.status       = int'(RES_BLOCK_STEP);
        fault.size         = $sformatf("%.1f dB from pair %0d%s", fault.value, fault.first,
                                       kind == REJECT2_GAIN_LATE ? " to the close" : " on");
      end

      // x = 0 over a whole block, or over all of it but 8 pairs
      REJECT2_TX_GAP: begin
        fault.plant_kind   = "gap";
        fault.defence_kind = nsd_defence_pkg::FAULT_TX_GAP;
        fault.on_x         = 1'b1;
        fault.first        = 6 * segment + (caught ? 0 : 4);
        fault.length       = caught ? block : block - 8;
        fault.cause        = int'(CAUSE_GAP);
        fault.size         = $sformatf("%0d pairs of a %0d-pair block", fault.length, block);
      end

      // Whole windows scaled down; below the power limit, or just above the
      // power and occupancy limits
      REJECT2_IDLE: begin
        fault.plant_kind   = "idle";
        fault.defence_kind = nsd_defence_pkg::FAULT_IDLE;
        fault.span         = nsd_defence_pkg::SPAN_WHOLE;
        fault.on_x         = 1'b1;
        fault.whole        = 1'b1;
        fault.value        = caught ? 0.1 : (log2n <= 10 ? 0.22 : 0.15);
        fault.cause        = int'(CAUSE_POWER_LOW);
        fault.size         = $sformatf("x scaled by %.2f", fault.value);
      end

      // A tone over whole windows, or from pair 5N/8 to the close
      REJECT2_CONST_ENV: begin
        fault.plant_kind   = "const_env";
        fault.defence_kind = nsd_defence_pkg::FAULT_CONST_ENV;
        fault.on_x         = 1'b1;
        fault.value        = 0.25;
        fault.cause        = int'(CAUSE_PAPR_LOW);
        if (caught) begin
          fault.span  = nsd_defence_pkg::SPAN_WHOLE;
          fault.whole = 1'b1;
          fault.size  = "whole window";
        end else begin
          fault.length = n - fault.first;
          fault.size   = $sformatf("from pair %0d", fault.first);
        end
      end

      // Offset on the observation I rail for N/16 pairs
      REJECT2_DC_JUMP: begin
        fault.plant_kind   = "dc_jump";
        fault.defence_kind = nsd_defence_pkg::FAULT_DC_JUMP;
        fault.rail         = RAIL_OBS_I;
        fault.length       = n / 16;
        fault.value        = caught ? (log2n <= 10 ? 24.0 : 32.0) : 8.0;
        fault.status       = int'(RES_RESIDUAL);
        fault.size         = $sformatf("%.0f counts for %0d pairs", fault.value, fault.length);
      end

      // tx_en falls after pair N - 2, or once the tail guard is met
      default: begin
        fault.defence_kind = nsd_defence_pkg::FAULT_BURST_END;
        fault.first        = caught ? n - 2 : n - 1 + longint'(cfg.guard_off);
        fault.cause        = int'(CAUSE_ABORT);
        fault.size         = $sformatf("last pair in service %0d", fault.first);
      end
    endcase
    return fault;
  endfunction

  // ---------------------------------------------------------------------------
  // Window choice
  // ---------------------------------------------------------------------------
  // Plant cycle count minus the checker's sample count, after a plant restart
  longint reject2_offset;

  // Element, results out before its close and codes of the window that the
  // fault landed in
  int     reject2_target_elem;
  int     reject2_target_results;
  int     reject2_code_before[2];

  // End of the last whole fault, so that the next attempt starts clear of it
  longint reject2_span_end;

  function automatic bit reject2_usable(input int elem);
    return (nsd_loop_pkg::loop_mode[elem] == int'(MODE_ADAPT) ||
            nsd_loop_pkg::loop_mode[elem] == int'(MODE_TRACK)) &&
           nsd_loop_pkg::nsd_loop_ref_get(elem, "valid") != 0;
  endfunction

  function automatic bit reject2_settled(input int seq);
    int previous;
    previous = (seq + 255) % 256;
    return nsd_defence_pkg::defence_cause[previous] >= 0 &&
           (nsd_defence_pkg::defence_cause[previous] != int'(CAUSE_NONE) ||
            nsd_defence_pkg::defence_status[previous] >= 0);
  endfunction

  // A load blank aborts the open window. The fault goes in only when the
  // previous window has its outcome and no load is pending, some pairs
  // before the fault starts.
  task automatic reject2_clear_ahead(input int seq, input longint pair, output bit clear);
    clear = 1'b0;
    while (nsd_defence_pkg::defence_open && nsd_defence_pkg::defence_open_seq == seq &&
           nsd_defence_pkg::defence_open_count < pair - REJECT2_LEAD)
      @(posedge clk);
    if (!reject2_settled(seq)) return;
    cycles(REJECT2_SETTLE);
    #1;
    clear = nsd_defence_pkg::defence_open && nsd_defence_pkg::defence_open_seq == seq &&
            nsd_defence_pkg::defence_open_count <= pair - 12 &&
            nsd_loop_pkg::loop_load_pending == '0;
  endtask

  // ---------------------------------------------------------------------------
  // Injection
  // ---------------------------------------------------------------------------
  // Mode 0 goes through the defence helpers and marks the windows. Mode 1 puts
  // the fault straight into the plant, behind a restart as well, and marks no
  // window, because the window below the caught size is expected to be used.
  // Mode 2 injects nothing.
  function automatic void reject2_inject(input reject2_fault_t fault, input longint base,
                                         input int mode);
    longint first;
    longint last;
    longint start;

    first = base + fault.first;
    last  = first + fault.length - 1;
    if (mode == 2) return;
    if (mode == 0) begin
      if (fault.on_x) begin
        defence_fault_x(fault.plant_kind, first, last, fault.value, fault.defence_kind,
                        fault.span);
      end else begin
        defence_fault_y(fault.plant_kind, fault.rail, first, last, fault.value,
                        fault.defence_kind, fault.span);
        if (fault.rail2 >= 0)
          defence_fault_y(fault.plant_kind, fault.rail2, first, last, fault.value,
                          fault.defence_kind, fault.span);
      end
      return;
    end

    // Faults on x take effect one plant cycle after their start
    start = first - reject2_offset - (fault.on_x ? 1 : 0);
    void'(nsd_plant_fault(fault.plant_kind, fault.on_x ? 0 : fault.rail, start, fault.length,
                          fault.value));
    if (fault.rail2 >= 0)
      void'(nsd_plant_fault(fault.plant_kind, fault.rail2, start, fault.length, fault.value));
  endfunction

  // ---------------------------------------------------------------------------
  // One faulty window
  // ---------------------------------------------------------------------------
  // Picks a window of an element in ADAPT or TRACK with a seeded reference,
  // places the fault and waits for the outcome of the window it lands in.
  task automatic reject2_attempt(input int kind, input int log2n, input bit caught,
                                 input int mode, output int target, output bit ok);
    reject2_fault_t fault;
    longint         n;
    int             last_seq;

    fault    = reject2_fault(kind, log2n, caught);
    n        = longint'(1) << log2n;
    last_seq = nsd_defence_pkg::defence_open ? nsd_defence_pkg::defence_open_seq : -1;
    target   = -1;
    ok       = 1'b0;

    for (int attempt = 0; attempt < REJECT2_ATTEMPTS * ELEMENTS && !ok; attempt++) begin
      bit     found;
      bit     clear;
      int     seq;
      longint base;

      defence_next_window(last_seq, 2, 4 * n, found);
      if (!found) break;
      seq      = nsd_defence_pkg::defence_open_seq;
      last_seq = seq;
      base     = nsd_defence_pkg::defence_open_first;
      if (!reject2_usable(nsd_defence_pkg::defence_open_elem)) continue;

      // The first ADAPT updates are held at step_max, which would hide a
      // changed r3, so the size below waits for the step schedule to run.
      // Four elements share the windows and wait for a quarter of the updates.
      if (!caught && nsd_loop_pkg::loop_mode[nsd_defence_pkg::defence_open_elem] == int'(MODE_ADAPT)
          && nsd_loop_pkg::nsd_loop_ctrl_get(nsd_defence_pkg::defence_open_elem, "adapt_count") <
          REJECT2_ADAPTED / ELEMENTS)
        continue;
      reject2_target_elem = nsd_defence_pkg::defence_open_elem;

      // Whole faults: the first complete window inside the span
      if (fault.whole) begin
        longint span_first;
        longint span_last;

        span_first   = base + n;
        span_last    = base + 4 * n - 1;
        fault.first      = n;
        fault.length     = 3 * n;
        reject2_span_end = span_last;
        reject2_inject(fault, base, mode);
        for (int window = 0; window < 4 && target < 0; window++) begin
          int inner;
          defence_next_window(last_seq, 2, 4 * n, found);
          if (!found) break;
          inner               = nsd_defence_pkg::defence_open_seq;
          last_seq            = inner;
          reject2_target_elem = nsd_defence_pkg::defence_open_elem;
          reject2_code_before = nsd_loop_pkg::loop_code[reject2_target_elem];
          while (nsd_defence_pkg::defence_open && nsd_defence_pkg::defence_open_seq == inner)
            @(posedge clk);
          #1;
          reject2_target_results = nsd_loop_pkg::loop_results.size();
          if (nsd_defence_pkg::defence_pairs[inner] == int'(n) &&
              nsd_defence_pkg::defence_first[inner] >= span_first &&
              nsd_defence_pkg::defence_first[inner] + n - 1 <= span_last)
            target = inner;
        end
        if (target < 0) begin
          fail($sformatf("%s: no complete window inside the fault", test_name));
          return;
        end
        defence_wait_outcome(target, 3 * n);
        ok = 1'b1;
        break;
      end

      // Faults inside the window picked
      reject2_clear_ahead(seq, fault.first, clear);
      if (!clear) continue;
      reject2_code_before = nsd_loop_pkg::loop_code[reject2_target_elem];
      if (kind == REJECT2_BURST_END && fault.first >= n) begin
        longint drop;

        // The burst ends once the tail guard has passed, beyond the reach of
        // defence_burst_end
        drop = base + fault.first + 2 - longint'(cfg.tx_delay);
        if (mode != 2) begin
          while (cycle < drop - 1) @(posedge clk);
          #1 tx_en = 1'b0;
        end
      end else if (kind == REJECT2_BURST_END) begin
        bit done;
        if (mode != 2) begin
          nsd_defence_pkg::defence_seq_kind[seq] =
              mode == 0 ? nsd_defence_pkg::FAULT_BURST_END : nsd_defence_pkg::FAULT_NONE;
          defence_burst_end(int'(fault.first), 600, done);
          if (!done) begin
            nsd_defence_pkg::defence_seq_kind[seq] = nsd_defence_pkg::FAULT_NONE;
            continue;
          end
        end
      end else begin
        reject2_inject(fault, base, mode);
      end
      while (nsd_defence_pkg::defence_open && nsd_defence_pkg::defence_open_seq == seq)
        @(posedge clk);
      #1;
      reject2_target_results = nsd_loop_pkg::loop_results.size();
      if (kind == REJECT2_BURST_END && fault.first >= n && mode != 2) begin
        cycles(int'(fault.first - n) + 600);
        set_tx(1'b1);
      end
      if ((kind != REJECT2_BURST_END || mode == 2) &&
          nsd_defence_pkg::defence_pairs[seq] != int'(n)) begin
        $display("%s: window %0d ended after %0d pairs, tried again", test_name, seq,
                 nsd_defence_pkg::defence_pairs[seq]);
        nsd_plant_clear_faults();
        if (mode == 0)
          nsd_defence_pkg::defence_cut_spans(longint'(nsd_plant_get(0, "cycle")));
        continue;
      end
      target = seq;
      defence_wait_outcome(target, 3 * n);
      ok = 1'b1;
    end
    if (!ok && target < 0) fail($sformatf("no usable window for the %s fault", REJECT2_NAMES[kind]));
  endtask

  // ---------------------------------------------------------------------------
  // Twin runs
  // ---------------------------------------------------------------------------
  // The first run starts from reset as every test does. The second restarts the
  // plant and the design in the same way and repeats it with the smaller fault
  // left out, so both see the same pairs up to that window. The SPI phase is
  // fixed in both for the same reason.
  typedef struct {
    bit     ok;
    int     target;
    int     elem;
    longint first;
    int     cause;
    int     status;
    string  outcome;
    int     code[2];
    int     code_before[2];
    longint res[2];
    real    r3[2];
    nsd_loop_pkg::loop_result_t results[$];
  } reject2_twin_t;

  string stim_file;

  task automatic reject2_restart();
    defence_strobe_on = 1'b0;
    set_tx(1'b0);
    cycles(DRAIN_CYCLES);
    nsd_plant_clear_faults();
    if (!$value$plusargs("stim=%s", stim_file)) stim_file = "stim_x.bin";
    @(posedge clk);
    #1;
    if (nsd_plant_init(stim_file, ELEMENTS, seed) != 0) fail("cannot restart the plant");
    reject2_offset = cycle - longint'(nsd_plant_get(0, "cycle"));
    adc_valid      = 1'b0;
    rst_n          = 1'b0;
    cycles(8);
    #1;
    rst_n = 1'b1;
    cycles(RESET_SYNC_CYCLES + 2);
    adc_valid <= 1'b1;
    scoreboard_clear();
    nsd_defence_pkg::defence_clear();
    nsd_loop_pkg::loop_clear();
    cfg_defaults();
  endtask

  task automatic reject2_twin_window(input int kind, input int log2n, input int mode,
                                     output reject2_twin_t run);
    int target;
    bit ok;

    reject2_attempt(kind, log2n, 1'b0, mode, target, ok);
    run.ok = ok;
    if (!ok) return;
    run.target  = target;
    run.first   = nsd_defence_pkg::defence_first[target] - reject2_offset;
    run.cause   = nsd_defence_pkg::defence_cause[target];
    run.status  = nsd_defence_pkg::defence_status[target];
    run.outcome = defence_outcome(target);
    run.elem    = reject2_target_elem;
    run.code_before = reject2_code_before;
    for (int index = 0; index < reject2_target_results; index++)
      run.results.push_back(nsd_loop_pkg::loop_results[index]);
    run.r3 = '{0.0, 0.0};
    for (int index = reject2_target_results; index < nsd_loop_pkg::loop_results.size(); index++)
      if (nsd_loop_pkg::loop_results[index].seq == target)
        run.r3 = '{nsd_loop_pkg::loop_results[index].r3_exact_re / DEFENCE_A3_LSB,
                   nsd_loop_pkg::loop_results[index].r3_exact_im / DEFENCE_A3_LSB};
    for (int axis = 0; axis < 2; axis++) run.code[axis] = nsd_loop_pkg::loop_code[run.elem][axis];
    run.res[0] = nsd_loop_pkg::nsd_loop_ctrl_get(run.elem, "res_i");
    run.res[1] = nsd_loop_pkg::nsd_loop_ctrl_get(run.elem, "res_q");
  endtask

  function automatic bit reject2_same_history(input reject2_twin_t faulty,
                                              input reject2_twin_t clean);
    if (faulty.results.size() != clean.results.size()) return 1'b0;
    foreach (faulty.results[index]) begin
      if (faulty.results[index].seq != clean.results[index].seq ||
          faulty.results[index].status != clean.results[index].status ||
          faulty.results[index].r3_re != clean.results[index].r3_re ||
          faulty.results[index].r3_im != clean.results[index].r3_im ||
          faulty.results[index].resid != clean.results[index].resid) begin
        $display("%s: result %0d differs: window %0d status %0d r3 %0d %0d resid %0d, twin window %0d status %0d r3 %0d %0d resid %0d",
                 test_name, index, faulty.results[index].seq, faulty.results[index].status,
                 faulty.results[index].r3_re, faulty.results[index].r3_im,
                 faulty.results[index].resid, clean.results[index].seq,
                 clean.results[index].status, clean.results[index].r3_re,
                 clean.results[index].r3_im, clean.results[index].resid);
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Smallest caught size, then the size just below against its twin
  // ---------------------------------------------------------------------------
  // Identification of four elements in turn takes four times as long as one
  task automatic reject2_start(input int log2n);
    void'(nsd_plant_set("snr_db", 35.0));
    defence_cfg(log2n);
    defence_strobe_on = 1'b1;
    start_engine();
    defence_wait_mode(0, MODE_ADAPT, 160 * ELEMENTS * window_cycles());
  endtask

  task automatic test_reject2_size(input int kind, input int log2n);
    reject2_fault_t caught;
    reject2_fault_t below;
    reject2_twin_t  faulty;
    reject2_twin_t  clean;
    int             target;
    bit             ok;
    string          seen;

    caught            = reject2_fault(kind, log2n, 1'b1);
    below             = reject2_fault(kind, log2n, 1'b0);
    reject2_offset    = 0;
    reject2_span_end  = 0;
    u_spi.fixed_phase = 1'b1;

    // Caught size, through the defence helpers
    reject2_start(log2n);
    reject2_attempt(kind, log2n, 1'b1, 0, target, ok);
    if (ok) begin
      seen = defence_outcome(target);
      $display("%s: caught size (%s) in window %0d of element %0d: %s", test_name, caught.size,
               target, reject2_target_elem, seen);
      if (caught.cause != int'(CAUSE_NONE))
        expect_true(nsd_defence_pkg::defence_cause[target] == caught.cause, $sformatf(
                    "%s (%s): expected %s, seen %s", REJECT2_NAMES[kind], caught.size,
                    cause_name(caught.cause), seen));
      // An offset also moves the block ratios, and a failed block test takes
      // precedence over the poor fit in the solver status
      else if (kind == REJECT2_DC_JUMP)
        expect_true(nsd_defence_pkg::defence_cause[target] == int'(CAUSE_NONE) &&
                    nsd_defence_pkg::defence_status[target] inside
                    {int'(RES_RESIDUAL), int'(RES_BLOCK_STEP)}, $sformatf(
                    "%s (%s): expected accepted with status RES_RESIDUAL or RES_BLOCK_STEP, seen %s",
                    REJECT2_NAMES[kind], caught.size, seen));
      else
        expect_true(nsd_defence_pkg::defence_cause[target] == int'(CAUSE_NONE) &&
                    nsd_defence_pkg::defence_status[target] == caught.status, $sformatf(
                    "%s (%s): expected accepted with status %0d, seen %s", REJECT2_NAMES[kind],
                    caught.size, caught.status, seen));
      expect_true(defence_rejected(target), $sformatf(
                  "%s (%s): window %0d not rejected", REJECT2_NAMES[kind], caught.size, target));
    end
    while (cycle < reject2_span_end + 16) @(posedge clk);
    reject2_twin_window(kind, log2n, 1, faulty);
    defence_summary();

    // Twin: the same caught fault, and no fault in the window of the smaller one
    reject2_restart();
    reject2_start(log2n);
    reject2_attempt(kind, log2n, 1'b1, 1, target, ok);
    while (cycle < reject2_span_end + 16) @(posedge clk);
    reject2_twin_window(kind, log2n, 2, clean);
    defence_summary();
    $display("%s: %0d cycles", test_name, cycle);
    if (!faulty.ok || !clean.ok) return;

    $display("%s: size below (%s) in window %0d of element %0d: %s, r3 %.2f %.2f LSB, codes %0d %0d res %0d %0d",
             test_name, below.size, faulty.target, faulty.elem, faulty.outcome, faulty.r3[0],
             faulty.r3[1], faulty.code[0], faulty.code[1], faulty.res[0], faulty.res[1]);
    $display("%s: fault-free twin window %0d of element %0d: %s, r3 %.2f %.2f LSB, codes %0d %0d res %0d %0d",
             test_name, clean.target, clean.elem, clean.outcome, clean.r3[0], clean.r3[1],
             clean.code[0], clean.code[1], clean.res[0], clean.res[1]);
    if (faulty.target != clean.target || faulty.first != clean.first ||
        faulty.elem != clean.elem || !reject2_same_history(faulty, clean)) begin
      fail($sformatf("twin runs differ before the window (%0d results against %0d)",
                     faulty.results.size(), clean.results.size()));
      return;
    end
    // A window rejected below the caught size must leave the codes alone
    if (faulty.cause != int'(CAUSE_NONE) || faulty.status != int'(RES_OK)) begin
      $display("%s: %s below the caught size (%s) was rejected: %s", test_name,
               REJECT2_NAMES[kind], below.size, faulty.outcome);
      expect_true(faulty.code[0] == faulty.code_before[0] &&
                  faulty.code[1] == faulty.code_before[1], $sformatf(
                  "%s below the caught size (%s), rejected, moved the codes from %0d %0d to %0d %0d",
                  REJECT2_NAMES[kind], below.size, faulty.code_before[0],
                  faulty.code_before[1], faulty.code[0], faulty.code[1]));
      return;
    end
    expect_true(faulty.code[0] == clean.code[0] && faulty.code[1] == clean.code[1], $sformatf(
                "%s below the caught size (%s): codes %0d %0d, fault-free twin %0d %0d",
                REJECT2_NAMES[kind], below.size, faulty.code[0], faulty.code[1], clean.code[0],
                clean.code[1]));
  endtask

  // ---------------------------------------------------------------------------
  // Faults in the seeding windows
  // ---------------------------------------------------------------------------
  int reject2_seeding_results[4];
  int reject2_seeding_moves[4];
  int reject2_seeding_faulty;

  // A code that moves within 24 cycles of a seeding result in ADAPT or TRACK,
  // with no mode change or rollback between, came from that result.
  task automatic reject2_seeding_watch();
    int next;

    next = 0;
    forever begin
      @(posedge clk);
      #1;
      while (next < nsd_loop_pkg::loop_results.size()) begin
        nsd_loop_pkg::loop_result_t result;
        result = nsd_loop_pkg::loop_results[next];
        next++;
        if (!result.seeding) continue;
        if (nsd_defence_pkg::defence_kind[result.seq] != nsd_defence_pkg::FAULT_NONE)
          reject2_seeding_faulty++;
        if (result.mode != int'(MODE_ADAPT) && result.mode != int'(MODE_TRACK)) continue;
        reject2_seeding_results[result.elem]++;
        fork
          reject2_seeding_check(result.elem, result.seq);
        join_none
      end
    end
  endtask

  task automatic reject2_seeding_check(input int elem, input int seq);
    int          code[2];
    int          mode;
    int unsigned rollbacks;

    code      = '{nsd_loop_pkg::loop_code[elem][0], nsd_loop_pkg::loop_code[elem][1]};
    mode      = nsd_loop_pkg::loop_mode[elem];
    rollbacks = nsd_loop_pkg::loop_rollbacks[elem];
    repeat (REJECT2_SETTLE) begin
      @(posedge clk);
      #1;
      if (nsd_loop_pkg::loop_mode[elem] != mode || nsd_loop_pkg::loop_rollbacks[elem] != rollbacks)
        return;
    end
    if (nsd_loop_pkg::loop_code[elem][0] != code[0] || nsd_loop_pkg::loop_code[elem][1] != code[1])
    begin
      reject2_seeding_moves[elem]++;
      fail($sformatf("element %0d moved from %0d %0d to %0d %0d after seeding window %0d", elem,
                     code[0], code[1], nsd_loop_pkg::loop_code[elem][0],
                     nsd_loop_pkg::loop_code[elem][1], seq));
    end
  endtask

  function automatic bit reject2_all_seeded();
    for (int elem = 0; elem < ELEMENTS; elem++)
      if (nsd_loop_pkg::nsd_loop_ref_get(elem, "valid") == 0) return 1'b0;
    return 1'b1;
  endfunction

  // A 10-pair -6 dB receiver dip in every other window of an element whose
  // reference is collecting, until the reference is seeded or the limit ends
  task automatic reject2_seeding_dips(input string phase, input int elem_only,
                                      input int windows, output int placed);
    longint n;
    int     last_seq;
    bit     skip;

    n        = window_cycles();
    last_seq = nsd_defence_pkg::defence_open ? nsd_defence_pkg::defence_open_seq : -1;
    placed   = 0;
    skip     = 1'b0;
    for (int window = 0; window < windows; window++) begin
      bit found;
      int elem;

      defence_next_window(last_seq, 2, 4 * n, found);
      if (!found) break;
      last_seq = nsd_defence_pkg::defence_open_seq;
      elem     = nsd_defence_pkg::defence_open_elem;
      if (elem_only >= 0 && elem != elem_only) continue;
      if (nsd_loop_pkg::nsd_loop_ref_get(elem, "valid") != 0) begin
        if (elem_only >= 0 || reject2_all_seeded()) break;
        continue;
      end
      skip = !skip;
      if (skip) continue;
      defence_fault_y("gain_step", 0, defence_sample(int'(n / 2)), defence_sample(int'(n / 2) + 9),
                      -6.0, nsd_defence_pkg::FAULT_GAIN_MID);
      nsd_defence_pkg::defence_note[last_seq] = $sformatf("%s dip", phase);
      placed++;
    end
    $display("%s: %s, %0d dips in seeding windows, %0d cycles", test_name, phase, placed, cycle);
  endtask

  task automatic test_reject2_seeding();
    longint      n;
    longint      stop;
    int          placed;
    int unsigned reseeds;

    void'(nsd_plant_set("snr_db", 35.0));
    defence_cfg(10);
    n                 = window_cycles();
    defence_strobe_on = 1'b1;
    fork
      reject2_seeding_watch();
    join_none

    // Identification: the reference seeds from these windows
    start_engine();
    reject2_seeding_dips("identification", -1, 40 * ELEMENTS, placed);
    expect_true(placed != 0, "no dip placed during identification");
    defence_wait_mode(0, MODE_ADAPT, 80 * ELEMENTS * n);

    // Rollback: right after the first ADAPT update, which sets the watchdog
    // reference, the optimum of element 0 moves about 92 codes away
    stop = cycle + 8 * ELEMENTS * n;
    while (nsd_loop_pkg::nsd_loop_ctrl_get(0, "adapt_count") == 0 && cycle < stop) @(posedge clk);
    cycles(REJECT2_SETTLE);
    $display("%s: PA step in mode %0d at codes %0d %0d, optimum %.1f %.1f", test_name,
             nsd_loop_pkg::loop_mode[0], nsd_loop_pkg::loop_code[0][0],
             nsd_loop_pkg::loop_code[0][1], nsd_plant_get(0, "opt_i"), nsd_plant_get(0, "opt_q"));
    void'(nsd_plant_set_elem(0, "b3_re", nsd_plant_get(0, "b3_re") - 0.18));
    stop = cycle + 120 * ELEMENTS * n;
    while (nsd_loop_pkg::loop_rollbacks[0] + nsd_loop_pkg::loop_parks[0] == 0 && cycle < stop)
      @(posedge clk);
    $display("%s: %0d rollbacks, mode %0d at codes %0d %0d, %0d cycles", test_name,
             nsd_loop_pkg::loop_rollbacks[0], nsd_loop_pkg::loop_mode[0],
             nsd_loop_pkg::loop_code[0][0], nsd_loop_pkg::loop_code[0][1], cycle);
    expect_true(nsd_loop_pkg::loop_rollbacks[0] != 0, "no rollback after the PA step");
    reject2_seeding_dips("after the rollback", 0, 40 * ELEMENTS, placed);
    expect_true(placed != 0, "no dip placed after the rollback");
    defence_wait_mode(0, MODE_ADAPT, 80 * ELEMENTS * n);
    wait_verdicts(8 * ELEMENTS, 8 * ELEMENTS * (n + 3000));

    // Reseed: a clean residual between the reference limit and resid_max
    reseeds = nsd_loop_pkg::loop_reseeds[0];
    void'(nsd_plant_set("snr_db", 28.0));
    stop = cycle + 80 * ELEMENTS * n;
    while (nsd_loop_pkg::loop_reseeds[0] == reseeds && cycle < stop) @(posedge clk);
    expect_true(nsd_loop_pkg::loop_reseeds[0] != reseeds, "no reseed at 28 dB SNR");
    reject2_seeding_dips("after the reseed", 0, 40 * ELEMENTS, placed);
    expect_true(placed != 0, "no dip placed after the reseed");
    void'(nsd_plant_set("snr_db", 35.0));
    wait_verdicts(8 * ELEMENTS, 8 * ELEMENTS * (n + 3000));

    for (int elem = 0; elem < ELEMENTS; elem++)
      $display("%s: element %0d %0d seeding results in ADAPT or TRACK, %0d code moves after them, %0d reseeds, %0d rollbacks, %0d reference clears",
               test_name, elem, reject2_seeding_results[elem], reject2_seeding_moves[elem],
               nsd_loop_pkg::loop_reseeds[elem], nsd_loop_pkg::loop_rollbacks[elem],
               nsd_loop_pkg::loop_ref_clears[elem]);
    $display("%s: %0d faulty seeding windows, %0d cycles", test_name, reject2_seeding_faulty,
             cycle);
    expect_true(reject2_seeding_results[0] != 0, "no seeding result of element 0 in ADAPT or TRACK");
    defence_summary();
  endtask

  // ---------------------------------------------------------------------------
  // Skew search from 10 codes off at the reset block tolerance
  // ---------------------------------------------------------------------------
  task automatic test_reject2_skew_far(input int log2n);
    int     starts[4] = '{22, 42, 22, 42};
    int     blocks;
    int     poor;
    longint n;
    bit     done;

    cfg.win_log2 = LOG2N_W'(log2n);
    cfg.skew_en  = 1'b1;
    for (int elem = 0; elem < ELEMENTS; elem++) cfg.skew_start[elem] = SKEW_W'(starts[elem]);
    n = window_cycles();
    for (int elem = 0; elem < ELEMENTS; elem++) begin
      elem_done[elem] = 1'b0;
      fork
        automatic int watched = elem;
        skew_watch(watched, 150 * ELEMENTS * n);
      join_none
    end
    start_engine();
    done = 1'b0;
    while (!done) begin
      @(posedge clk);
      done = 1'b1;
      for (int elem = 0; elem < ELEMENTS; elem++) done &= elem_done[elem];
    end
    blocks = 0;
    poor   = 0;
    foreach (nsd_loop_pkg::loop_results[index]) begin
      if (nsd_loop_pkg::loop_results[index].mode != int'(MODE_SKEW)) continue;
      if (nsd_loop_pkg::loop_results[index].status == int'(RES_BLOCK_STEP)) blocks++;
      if (nsd_loop_pkg::loop_results[index].status == int'(RES_RESIDUAL)) poor++;
    end
    for (int elem = 0; elem < ELEMENTS; elem++) begin
      skew_read(elem);
      skew_judge(elem, starts[elem]);
    end
    $display("%s: %0d block-step and %0d poor-fit results during the searches, %0d cycles",
             test_name, blocks, poor, cycle);
    elem_report(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // Tests by name
  // ---------------------------------------------------------------------------
  task automatic run_reject2_test(input string name, output bit known);
    known = 1'b1;
    nsd_defence_pkg::defence_clear();
    nsd_loop_pkg::loop_clear();
    for (int kind = 0; kind < REJECT2_KINDS; kind++) begin
      if (name == {"reject2_", REJECT2_NAMES[kind], "_1k"}) begin
        test_reject2_size(kind, 10);
        return;
      end
      if (name == {"reject2_", REJECT2_NAMES[kind], "_64k"}) begin
        test_reject2_size(kind, 16);
        return;
      end
    end
    case (name)
      "reject2_seeding":      test_reject2_seeding();
      "reject2_skew_far_1k":  test_reject2_skew_far(10);
      "reject2_skew_far_16k": test_reject2_skew_far(14);
      default:                known = 1'b0;
    endcase
  endtask
