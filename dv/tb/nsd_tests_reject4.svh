// =============================================================================
// nsd_tests_reject4.svh
// Fault sizes and rejection target of the short-fault tests
// =============================================================================

  // ---------------------------------------------------------------------------
  // Fault variants and their sizes at N = 1,024
  // ---------------------------------------------------------------------------
  // stated is the smallest refused size of the Qualifier Specification, set by
  // the rule that a fault of that size moves one window's r3 by half of its
  // noise (dv/tests/cases/fault_sizes.tsv). below is the size one step under
  // it, and top the largest size that the target draws.
  typedef enum int {
    REJECT4_STEP_LAST1,
    REJECT4_STEP_LAST20,
    REJECT4_STEP_LAST100,
    REJECT4_STEP_LAST1000,
    REJECT4_STEP_MID,
    REJECT4_PULSE10,
    REJECT4_PULSE64,
    REJECT4_PULSE256,
    REJECT4_CLIP_BOTH_X3,
    REJECT4_CLIP_ONE_RX,
    REJECT4_GAP,
    REJECT4_IDLE_RUN,
    REJECT4_CONST_ENV,
    REJECT4_TONE,
    REJECT4_RAISE16,
    REJECT4_RAISE64,
    REJECT4_DC_JUMP64,
    REJECT4_DC_JUMP256,
    REJECT4_DC_OFFSET
  } reject4_variant_e;

  localparam int REJECT4_VARIANTS = 19;

  typedef struct {
    string name;
    int    kind;
    string unit;
    real   stated;
    real   below;
    real   top;
    int    pairs;
  } reject4_size_t;

  localparam reject4_size_t REJECT4_SIZES[REJECT4_VARIANTS] = '{
      '{"receiver step, last pair",          nsd_twin_pkg::TWIN_GAIN_CLOSE, "dB",     3.0,  2.0, 6.0,   1},
      '{"receiver step, last 20 pairs",      nsd_twin_pkg::TWIN_GAIN_CLOSE, "dB",     0.5,  0.3, 6.0,   20},
      '{"receiver step, last 100 pairs",     nsd_twin_pkg::TWIN_GAIN_CLOSE, "dB",     0.2,  0.1, 6.0,   100},
      '{"receiver step, last 1,000 pairs",   nsd_twin_pkg::TWIN_GAIN_CLOSE, "dB",     0.2,  0.1, 6.0,   1000},
      '{"receiver step from mid-window",     nsd_twin_pkg::TWIN_GAIN_MID,   "dB",     0.1,  0.05, 6.0,  512},
      '{"receiver pulse, 10 pairs",          nsd_twin_pkg::TWIN_GAIN_PULSE, "dB",     0.5,  0.3, 6.0,   10},
      '{"receiver pulse, 64 pairs",          nsd_twin_pkg::TWIN_GAIN_PULSE, "dB",     0.2,  0.1, 6.0,   64},
      '{"receiver pulse, 256 pairs",         nsd_twin_pkg::TWIN_GAIN_PULSE, "dB",     0.1,  0.05, 6.0,  256},
      '{"x raised 3 times, both ADCs clip",  nsd_twin_pkg::TWIN_CLIP_BOTH,  "pairs",  1.0,  0.0, 32.0,  0},
      '{"receiver gain +12 dB, one ADC clips", nsd_twin_pkg::TWIN_CLIP_ONE, "pairs",  1.0,  0.0, 32.0,  0},
      '{"x gap",                             nsd_twin_pkg::TWIN_GAP,        "pairs",  128.0, 64.0, 300.0, 0},
      '{"x at 0.1",                          nsd_twin_pkg::TWIN_IDLE,       "pairs",  128.0, 64.0, 300.0, 0},
      '{"tone of 0.25, last pairs",          nsd_twin_pkg::TWIN_CONST_ENV,  "pairs",  256.0, 128.0, 999.0, 0},
      '{"tone of 0.088, last pairs",         nsd_twin_pkg::TWIN_TONE,       "pairs",  256.0, 128.0, 999.0, 0},
      '{"x raised over 16 pairs",            nsd_twin_pkg::TWIN_X_RAISE,    "dB",     4.0,  3.0, 9.54,  16},
      '{"x raised over 64 pairs",            nsd_twin_pkg::TWIN_X_RAISE,    "dB",     2.0,  1.0, 9.54,  64},
      '{"offset step for 64 pairs",          nsd_twin_pkg::TWIN_DC_JUMP,    "counts", 4.0,  2.0, 100.0, 64},
      '{"offset step for 256 pairs",         nsd_twin_pkg::TWIN_DC_JUMP,    "counts", 2.0,  1.0, 100.0, 256},
      '{"lasting offset",                    nsd_twin_pkg::TWIN_DC_OFFSET,  "counts", 1.0,  0.5, 32.0,  0}
  };

  localparam real REJECT4_TONE_WEAK = 0.088;
  localparam real REJECT4_TONE_RMS  = 0.25;
  localparam real REJECT4_IDLE      = 0.1;
  localparam real REJECT4_CLIP_X    = 3.0;
  localparam real REJECT4_CLIP_RX   = 12.0;

  // Lasting offsets per rail, walked back by the next lasting offset on it
  real reject4_dc_kept[RAILS];

  // ---------------------------------------------------------------------------
  // Draws
  // ---------------------------------------------------------------------------
  function automatic real reject4_uniform();
    return real'(nsd_random_range(1_000_000, 0)) / 1_000_000.0;
  endfunction

  // Size from stated up to top, even in the logarithm
  function automatic real reject4_draw_size(input int variant);
    real low;
    real high;
    low  = REJECT4_SIZES[variant].stated;
    high = REJECT4_SIZES[variant].top;
    return low * $pow(high / low, reject4_uniform());
  endfunction

  function automatic real reject4_sign(input real value);
    return nsd_random_range(1, 0) != 0 ? -value : value;
  endfunction

  // ---------------------------------------------------------------------------
  // One fault of a variant and size in the open window
  // ---------------------------------------------------------------------------
  // judged clear marks a size below the stated one, whose window is reported
  // against its twin without failing the test.
  task automatic reject4_inject(input int variant, input real size, input bit judged,
                                output longint first);
    reject4_size_t entry;
    longint        n;
    int            now;
    int            pairs;
    int            pair;
    int            rail;
    real           value;
    string         note;

    entry = REJECT4_SIZES[variant];
    n     = window_cycles();
    now   = nsd_defence_pkg::defence_open_count + 24;
    first = REJECT3_FOREVER;
    note  = $sformatf("%s, %.3g %s", entry.name, size, entry.unit);

    case (variant)
      REJECT4_STEP_LAST1, REJECT4_STEP_LAST20, REJECT4_STEP_LAST100, REJECT4_STEP_LAST1000: begin
        value = reject4_sign(size);
        first = defence_sample(int'(n) - entry.pairs);
        void'(nsd_plant_fault("gain_step", 0, first, longint'(entry.pairs), value));
        nsd_twin_pkg::twin_add_span(first, defence_sample(int'(n) - 1), entry.kind, entry.pairs,
                                    1'b1, note, judged);
      end

      REJECT4_STEP_MID: begin
        pair  = nsd_random_range(3 * int'(n) / 4, int'(n) / 4);
        value = reject4_sign(size);
        reject3_fault_y("gain_step", 0, pair, int'(n) - pair, value, entry.kind,
                        $sformatf("%s from pair %0d", note, pair), first);
        nsd_twin_pkg::twin_spans[$].judged = judged;
      end

      REJECT4_PULSE10, REJECT4_PULSE64, REJECT4_PULSE256: begin
        pair  = nsd_random_range(int'(n) - entry.pairs - 8, now);
        value = reject4_sign(size);
        reject3_fault_y("gain_step", 0, pair, entry.pairs, value, entry.kind,
                        $sformatf("%s from pair %0d", note, pair), first);
        nsd_twin_pkg::twin_spans[$].judged = judged;
      end

      REJECT4_CLIP_BOTH_X3, REJECT4_CLIP_ONE_RX, REJECT4_GAP, REJECT4_IDLE_RUN: begin
        pairs = int'(size);
        if (pairs < 1) return;
        pair = nsd_random_range(int'(n) - pairs - 8, now);
        case (variant)
          REJECT4_CLIP_BOTH_X3:
            reject3_fault_x("x_gain", pair, pairs, REJECT4_CLIP_X, entry.kind,
                            $sformatf("%s from pair %0d", note, pair), first);
          REJECT4_CLIP_ONE_RX:
            reject3_fault_y("gain_step", 0, pair, pairs, REJECT4_CLIP_RX, entry.kind,
                            $sformatf("%s from pair %0d", note, pair), first);
          REJECT4_GAP:
            reject3_fault_x("gap", pair, pairs, 0.0, entry.kind,
                            $sformatf("%s from pair %0d", note, pair), first);
          default:
            reject3_fault_x("idle", pair, pairs, REJECT4_IDLE, entry.kind,
                            $sformatf("%s from pair %0d", note, pair), first);
        endcase
        nsd_twin_pkg::twin_spans[$].judged = judged;
      end

      // A tone replaces x over the last pairs
      REJECT4_CONST_ENV, REJECT4_TONE: begin
        pairs = int'(size);
        if (pairs > int'(n) - now) pairs = int'(n) - now;
        pair = int'(n) - pairs;
        reject3_fault_x("const_env", pair, pairs,
                        variant == REJECT4_TONE ? REJECT4_TONE_WEAK : REJECT4_TONE_RMS,
                        entry.kind, $sformatf("%s from pair %0d", note, pair), first);
        nsd_twin_pkg::twin_spans[$].judged = judged;
      end

      REJECT4_RAISE16, REJECT4_RAISE64: begin
        pair = nsd_random_range(int'(n) - entry.pairs - 8, now);
        reject3_fault_x("x_gain", pair, entry.pairs, $pow(10.0, size / 20.0), entry.kind,
                        $sformatf("%s from pair %0d", note, pair), first);
        nsd_twin_pkg::twin_spans[$].judged = judged;
      end

      REJECT4_DC_JUMP64, REJECT4_DC_JUMP256: begin
        pair  = nsd_random_range(int'(n) - entry.pairs - 8, now);
        rail  = nsd_random_range(RAILS - 1, 0);
        value = reject4_sign(size);
        reject3_fault_y("dc_jump", rail, pair, entry.pairs, value, entry.kind,
                        $sformatf("%s on rail %0d from pair %0d", note, rail, pair), first);
        nsd_twin_pkg::twin_spans[$].judged = judged;
      end

      // A lasting offset joins the twin once the window and its look-ahead
      // have closed, as a lasting receiver step does. The next lasting offset
      // on the same rail takes the rail back to zero.
      default: begin
        rail  = nsd_random_range(RAILS - 1, 0);
        pair  = nsd_random_range(int'(n) - 64, now);
        value = reject4_dc_kept[rail] != 0.0 ? -reject4_dc_kept[rail] : reject4_sign(size);
        first = defence_sample(pair);
        void'(nsd_twin_pkg::nsd_plant_fault_twin("dc_jump", rail, first, -1, value,
                                                 int'(n) - pair + REJECT3_KEEP_MARGIN));
        nsd_twin_pkg::twin_add_span(first, REJECT3_FOREVER, entry.kind, int'(n) - pair, 1'b1,
                                    $sformatf("%s, %.3g counts on rail %0d from pair %0d",
                                              entry.name, value, rail, pair), judged);
        reject4_dc_kept[rail] += value;
      end
    endcase
  endtask

  // Places one fault and waits for the close of its window. A fault whose
  // window ended before it started is dropped.
  task automatic reject4_faulty_window(input int variant, input real size, input bit judged,
                                       output bit cut, output int seq);
    longint first;

    seq = nsd_defence_pkg::defence_open_seq;
    reject4_inject(variant, size, judged, first);
    while (nsd_defence_pkg::defence_open && nsd_defence_pkg::defence_open_seq == seq)
      @(posedge clk);
    #1;
    cut = nsd_defence_pkg::defence_pairs[seq] < int'(window_cycles());
    if (cut) nsd_twin_pkg::twin_cut(longint'(nsd_plant_get(0, "cycle")));
  endtask

  // A solved window waits for the controller's outcome against its twin,
  // which can follow a pending load by some windows
  task automatic reject4_wait_twin(input int seq);
    longint stop;

    stop = cycle + 8 * window_cycles();
    if (nsd_defence_pkg::defence_cause[seq] != int'(CAUSE_NONE) ||
        nsd_defence_pkg::defence_status[seq] != int'(RES_OK))
      return;
    while (cycle < stop && nsd_twin_pkg::twin_seq_differ[seq] < 0) @(posedge clk);
  endtask

  function automatic void reject4_clear();
    foreach (reject4_dc_kept[rail]) reject4_dc_kept[rail] = 0.0;
  endfunction

  // ---------------------------------------------------------------------------
  // Rejection target over every kind, sizes from the stated ones up
  // ---------------------------------------------------------------------------
  // The kinds of the earlier target keep their own draws, and the variants of
  // this file take every other turn, so that every kind and every variant get
  // their share of the faulty windows.
  task automatic test_reject4_target(input int log2n, input int windows);
    int     last_seq;
    int     skip;
    int     planned;
    int     cut_count;
    int     turn;
    int     variant;
    bit     found;
    longint start;
    longint limit;

    reject4_clear();
    reject3_start(log2n);
    start     = cycle;
    limit     = longint'(windows) * (window_cycles() + 512) * 2;
    last_seq  = -1;
    skip      = 0;
    planned   = 0;
    cut_count = 0;
    turn      = 0;
    variant   = 0;
    while ((nsd_twin_pkg::twin_verdicts < windows ||
            4 * nsd_twin_pkg::twin_faulty < nsd_twin_pkg::twin_verdicts) && cycle - start < limit) begin
      bit cut;
      int seq;

      defence_next_window(last_seq, 2, 4 * window_cycles(), found);
      if (!found) break;
      last_seq = nsd_defence_pkg::defence_open_seq;
      if (skip > 0) begin
        skip--;
        continue;
      end
      if (4 * nsd_twin_pkg::twin_faulty >= nsd_twin_pkg::twin_verdicts) continue;
      planned++;
      if (turn % 2 == 0) begin
        reject3_faulty_window(reject3_kind(), cut);
      end else begin
        reject4_faulty_window(variant, reject4_draw_size(variant), 1'b1, cut, seq);
        variant = (variant + 1) % REJECT4_VARIANTS;
      end
      turn++;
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
    reject3_counts(nsd_twin_pkg::TWIN_KINDS);
    reject3_final_error(1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Each variant at its stated size, then one size below
  // ---------------------------------------------------------------------------
  // A window at the stated size must be refused, by the qualifier or by the
  // solver. The window one size below is reported against its twin. Clean
  // windows lie between them, so that no twin holds the fault before it.
  task automatic test_reject4_sizes(input int log2n);
    int     last_seq;
    int     refused;
    int     attempts;
    bit     found;
    string  outcome;

    reject4_clear();
    reject3_start(log2n);
    for (int e = 0; e < ELEMENTS; e++)
      defence_wait_mode(e, MODE_ADAPT, 200 * ELEMENTS * window_cycles());
    last_seq = -1;
    refused  = 0;
    attempts = 0;
    for (int index = 0; index < 2 * REJECT4_VARIANTS; index++) begin
      int  variant;
      bit  below;
      bit  cut;
      int  seq;
      real size;

      variant = index / 2;
      below   = index % 2;
      size    = below ? REJECT4_SIZES[variant].below : REJECT4_SIZES[variant].stated;
      for (int clean = 0; clean <= REJECT3_CLEAN_AFTER; clean++) begin
        defence_next_window(last_seq, 2, 4 * window_cycles(), found);
        if (!found) break;
        last_seq = nsd_defence_pkg::defence_open_seq;
      end
      if (!found) begin
        fail("no window opened");
        break;
      end

      // A size of zero pairs has no fault below it
      if (below && size <= 0.0) continue;
      reject4_faulty_window(variant, size, !below, cut, seq);
      if (cut) begin
        attempts++;
        if (attempts > 16) fail("faults cut short 16 times");
        else index--;
        continue;
      end
      defence_wait_outcome(seq, 3 * window_cycles());
      reject4_wait_twin(seq);
      outcome = defence_outcome(seq);
      if (below) begin
        $display("%s: %s at %.3g %s (one size below): %s, %s", test_name,
                 REJECT4_SIZES[variant].name, size, REJECT4_SIZES[variant].unit, outcome,
                 nsd_twin_pkg::twin_seq_differ[seq] < 0 ? "no code against the twin" :
                 nsd_twin_pkg::twin_seq_differ[seq] != 0 ? "code differs from the twin's" :
                 "twin's code");
      end else begin
        $display("%s: %s at %.3g %s (stated size): %s", test_name, REJECT4_SIZES[variant].name,
                 size, REJECT4_SIZES[variant].unit, outcome);
        if (defence_rejected(seq)) refused++;
        else fail($sformatf("%s at its stated size %.3g %s was not refused (%s)",
                            REJECT4_SIZES[variant].name, size, REJECT4_SIZES[variant].unit,
                            outcome));
      end
    end
    loop_strobe_on = 1'b0;
    cycles(4000);
    $display("%s: %0d of %0d variants refused at their stated size, %0d below-size windows lead to another code than their twins",
             test_name, refused, REJECT4_VARIANTS, nsd_twin_pkg::twin_reported);
    reject3_counts(nsd_twin_pkg::TWIN_KINDS);
    reject3_final_error(1'b0);
  endtask

  task automatic run_reject4_test(input string name, output bit known);
    known = 1'b1;
    case (name)
      "reject4_target_1k": test_reject4_target(10, 2000);
      "reject4_sizes_1k":  test_reject4_sizes(10);
      default:             known = 1'b0;
    endcase
  endtask
