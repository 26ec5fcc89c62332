// =============================================================================
// nsd_tests_reject4.svh
// Fault sizes and rejection target of the short-fault tests
// =============================================================================

  // ---------------------------------------------------------------------------
  // Fault variants and their sizes at N = 1,024
  // ---------------------------------------------------------------------------
  // rule is the size at which the fault moves one window's r3 by half of its
  // noise (Verification Plan, section 19, and dv/tests/cases/fault_sizes.tsv),
  // below the size one step under it, and top the largest size that the
  // target draws.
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
    real   rule;
    real   below;
    real   top;
    int    pairs;
  } reject4_size_t;

  function automatic reject4_size_t reject4_size(input int index);
    case (index)
      0: return '{"receiver step, last pair",          nsd_twin_pkg::TWIN_GAIN_CLOSE, "dB",     3.0,  2.0, 6.0,   1};
      1: return '{"receiver step, last 20 pairs",      nsd_twin_pkg::TWIN_GAIN_CLOSE, "dB",     0.5,  0.3, 6.0,   20};
      2: return '{"receiver step, last 100 pairs",     nsd_twin_pkg::TWIN_GAIN_CLOSE, "dB",     0.2,  0.1, 6.0,   100};
      3: return '{"receiver step, last 1,000 pairs",   nsd_twin_pkg::TWIN_GAIN_CLOSE, "dB",     0.2,  0.1, 6.0,   1000};
      4: return '{"receiver step from mid-window",     nsd_twin_pkg::TWIN_GAIN_MID,   "dB",     0.1,  0.05, 6.0,  512};
      5: return '{"receiver pulse, 10 pairs",          nsd_twin_pkg::TWIN_GAIN_PULSE, "dB",     0.5,  0.3, 6.0,   10};
      6: return '{"receiver pulse, 64 pairs",          nsd_twin_pkg::TWIN_GAIN_PULSE, "dB",     0.2,  0.1, 6.0,   64};
      7: return '{"receiver pulse, 256 pairs",         nsd_twin_pkg::TWIN_GAIN_PULSE, "dB",     0.1,  0.05, 6.0,  256};
      8: return '{"x raised 3 times, both ADCs clip",  nsd_twin_pkg::TWIN_CLIP_BOTH,  "pairs",  1.0,  0.0, 32.0,  0};
      9: return '{"receiver gain +12 dB, one ADC clips", nsd_twin_pkg::TWIN_CLIP_ONE, "pairs",  1.0,  0.0, 32.0,  0};
      10: return '{"x gap",                             nsd_twin_pkg::TWIN_GAP,        "pairs",  128.0, 64.0, 300.0, 0};
      11: return '{"x at 0.1",                          nsd_twin_pkg::TWIN_IDLE,       "pairs",  128.0, 64.0, 300.0, 0};
      12: return '{"tone of 0.25, last pairs",          nsd_twin_pkg::TWIN_CONST_ENV,  "pairs",  256.0, 128.0, 999.0, 0};
      13: return '{"tone of 0.088, last pairs",         nsd_twin_pkg::TWIN_TONE,       "pairs",  256.0, 128.0, 999.0, 0};
      14: return '{"x raised over 16 pairs",            nsd_twin_pkg::TWIN_X_RAISE,    "dB",     4.0,  3.0, 9.54,  16};
      15: return '{"x raised over 64 pairs",            nsd_twin_pkg::TWIN_X_RAISE,    "dB",     2.0,  1.0, 9.54,  64};
      16: return '{"offset step for 64 pairs",          nsd_twin_pkg::TWIN_DC_JUMP,    "counts", 4.0,  2.0, 100.0, 64};
      17: return '{"offset step for 256 pairs",         nsd_twin_pkg::TWIN_DC_JUMP,    "counts", 2.0,  1.0, 100.0, 256};
      default: return '{"lasting offset",                    nsd_twin_pkg::TWIN_DC_OFFSET,  "counts", 1.0,  0.5, 32.0,  0};
    endcase
  endfunction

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

  // Size from the rule's size up to top, even in the logarithm
  function automatic real reject4_draw_size(input int variant);
    real low;
    real high;
    low  = reject4_size(variant).rule;
    high = reject4_size(variant).top;
    return low * $pow(high / low, reject4_uniform());
  endfunction

  function automatic real reject4_sign(input real value);
    return nsd_random_range(1, 0) != 0 ? -value : value;
  endfunction

  // ---------------------------------------------------------------------------
  // One fault of a variant and size in the open window
  // ---------------------------------------------------------------------------
  // judged clear marks a window that is reported against its twin without
  // failing the test.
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

    entry = reject4_size(variant);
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
  // Rejection target over every kind, sizes from the rule's sizes up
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
  // Smallest refused sizes of the short-fault tests
  // ---------------------------------------------------------------------------
  // The sizes refused at the reset values (Qualifier Specification, fault
  // sizes at N = 1,024), each with the test that refuses it and a size one
  // step below. A cause of CAUSE_NONE stands for the solver's block step.
  typedef enum int {
    STATED_GAP,
    STATED_IDLE,
    STATED_TONE,
    STATED_TONE_SEGMENT,
    STATED_RAISE_BLOCK,
    STATED_RAISE16,
    STATED_DC_SEGMENT,
    STATED_DC_LASTING,
    STATED_DIP10
  } reject4_stated_e;

  localparam int REJECT4_STATED_COUNT = 9;

  typedef struct {
    string  name;
    int     kind;
    string  unit;
    real    stated;
    real    below;
    cause_e cause;
  } reject4_stated_t;

  function automatic reject4_stated_t reject4_stated(input int index);
    case (index)
      0: return '{"x gap anywhere",                        nsd_twin_pkg::TWIN_GAP,        "pairs",  16.0,  15.0, CAUSE_GAP_RUN};
      1: return '{"x at 0.1 anywhere",                     nsd_twin_pkg::TWIN_IDLE,       "pairs",  127.0, 63.0, CAUSE_BLOCK_LEVEL};
      2: return '{"tone of 0.25 anywhere",                 nsd_twin_pkg::TWIN_CONST_ENV,  "pairs",  255.0, 127.0, CAUSE_CREST};
      3: return '{"tone of 0.25 over a whole segment",     nsd_twin_pkg::TWIN_CONST_ENV,  "pairs",  128.0, 64.0, CAUSE_CREST};
      4: return '{"x raised over a whole block",           nsd_twin_pkg::TWIN_X_RAISE,    "dB",     3.8,   2.0, CAUSE_BLOCK_LEVEL};
      5: return '{"x raised over 16 pairs inside a block", nsd_twin_pkg::TWIN_X_RAISE,    "dB",     8.1,   4.0, CAUSE_BLOCK_LEVEL};
      6: return '{"offset over a whole segment",           nsd_twin_pkg::TWIN_DC_JUMP,    "counts", 45.0,  22.0, CAUSE_DC};
      7: return '{"lasting offset from pair 1",            nsd_twin_pkg::TWIN_DC_OFFSET,  "counts", 16.0,  8.0, CAUSE_DC};
      default: return '{"receiver dip of 10 pairs after the first block", nsd_twin_pkg::TWIN_GAIN_PULSE, "dB", 1.5, 1.0, CAUSE_NONE};
    endcase
  endfunction

  localparam int REJECT4_BLOCK   = 64;
  localparam int REJECT4_SEGMENT = 128;

  // One fault at a stated size in the open window, or, for the lasting
  // offset, from pair 1 of the window after it, which sets next.
  task automatic reject4_inject_stated(input int entry, input real size, input bit judged,
                                       output bit next);
    reject4_stated_t stated;
    longint          n;
    longint          first;
    int              now;
    int              pairs;
    int              pair;
    int              rail;
    string           note;

    stated = reject4_stated(entry);
    n      = window_cycles();
    now    = nsd_defence_pkg::defence_open_count + 24;
    next   = 1'b0;
    note   = $sformatf("%s, %.3g %s", stated.name, size, stated.unit);
    case (entry)
      STATED_GAP, STATED_IDLE, STATED_TONE: begin
        pairs = int'(size);
        pair  = nsd_random_range(int'(n) - pairs - 8, now);
        reject3_fault_x(entry == STATED_GAP ? "gap" : (entry == STATED_IDLE ? "idle" : "const_env"),
                        pair, pairs, entry == STATED_GAP ? 0.0 :
                        (entry == STATED_IDLE ? REJECT4_IDLE : REJECT4_TONE_RMS), stated.kind,
                        $sformatf("%s from pair %0d", note, pair), first);
      end

      // Aligned with a segment or a block after the first
      STATED_TONE_SEGMENT: begin
        pairs = int'(size);
        pair  = REJECT4_SEGMENT * int'(nsd_random_range(7, 1));
        reject3_fault_x("const_env", pair, pairs, REJECT4_TONE_RMS, stated.kind,
                        $sformatf("%s from pair %0d", note, pair), first);
      end
      STATED_RAISE_BLOCK: begin
        pair = REJECT4_BLOCK * int'(nsd_random_range(int'(n) / REJECT4_BLOCK - 1, 1));
        reject3_fault_x("x_gain", pair, REJECT4_BLOCK, $pow(10.0, size / 20.0), stated.kind,
                        $sformatf("%s from pair %0d", note, pair), first);
      end
      STATED_RAISE16: begin
        pair = REJECT4_BLOCK * int'(nsd_random_range(int'(n) / REJECT4_BLOCK - 1, 1)) +
               int'(nsd_random_range(REJECT4_BLOCK - 16, 0));
        reject3_fault_x("x_gain", pair, 16, $pow(10.0, size / 20.0), stated.kind,
                        $sformatf("%s from pair %0d", note, pair), first);
      end
      STATED_DC_SEGMENT: begin
        pair = REJECT4_SEGMENT * int'(nsd_random_range(7, 1));
        rail = nsd_random_range(RAILS - 1, 0);
        reject3_fault_y("dc_jump", rail, pair, REJECT4_SEGMENT, reject4_sign(size), stated.kind,
                        $sformatf("%s on rail %0d from pair %0d", note, rail, pair), first);
      end

      // The offset starts at pair 1 of the next window, so that its window
      // holds it from its start, and lasts past that window's look-ahead
      STATED_DC_LASTING: begin
        real value;
        rail  = nsd_random_range(RAILS - 1, 0);
        value = reject4_sign(size);
        first = defence_sample(int'(n) + 1);
        void'(nsd_plant_fault("dc_jump", rail, first, n + REJECT3_KEEP_MARGIN, value));
        nsd_twin_pkg::twin_add_span(first, REJECT3_FOREVER, stated.kind, int'(n) - 1, 1'b1,
                                    $sformatf("%s, %.3g counts on rail %0d", stated.name, value,
                                              rail), judged);
        next = 1'b1;
      end

      default: begin
        pair = nsd_random_range(int'(n) - 18, REJECT4_BLOCK + 8);
        reject3_fault_y("gain_step", 0, pair, 10, -size, stated.kind,
                        $sformatf("%s from pair %0d", note, pair), first);
      end
    endcase
    if (!next) nsd_twin_pkg::twin_spans[$].judged = judged;
  endtask

  // ---------------------------------------------------------------------------
  // Each short-fault test at its stated size, then one size below
  // ---------------------------------------------------------------------------
  // A window at the stated size must be refused with the cause of its test in
  // the cause mask, or, for the dip, solved as a block step. The window one
  // size below is reported against its twin. Clean windows lie between the
  // faults, so that no twin holds the fault before it.
  task automatic test_reject4_sizes(input int log2n);
    int    last_seq;
    int    refused;
    int    attempts;
    bit    found;
    string outcome;

    reject4_clear();
    reject3_start(log2n);
    for (int e = 0; e < ELEMENTS; e++)
      defence_wait_mode(e, MODE_ADAPT, 200 * ELEMENTS * window_cycles());
    last_seq = -1;
    refused  = 0;
    attempts = 0;
    for (int index = 0; index < 2 * REJECT4_STATED_COUNT; index++) begin
      reject4_stated_t stated;
      bit              below;
      bit              next;
      bit              hit;
      int              seq;
      real             size;

      stated = reject4_stated(index / 2);
      below  = index % 2;
      size   = below ? stated.below : stated.stated;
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
      reject4_inject_stated(index / 2, size, !below, next);
      if (next) begin
        while (nsd_defence_pkg::defence_open && nsd_defence_pkg::defence_open_seq == seq)
          @(posedge clk);
        defence_next_window(seq, 2, 4 * window_cycles(), found);
        seq = nsd_defence_pkg::defence_open_seq;
        last_seq = seq;
      end
      while (nsd_defence_pkg::defence_open && nsd_defence_pkg::defence_open_seq == seq)
        @(posedge clk);
      #1;
      if (nsd_defence_pkg::defence_pairs[seq] < int'(window_cycles()) ||
          nsd_twin_pkg::twin_span_of(nsd_defence_pkg::defence_first[seq],
                                     nsd_defence_pkg::defence_first[seq] + window_cycles() - 1) < 0) begin
        nsd_twin_pkg::twin_cut(longint'(nsd_plant_get(0, "cycle")));
        attempts++;
        if (attempts > 16) fail("faults cut short 16 times");
        else index--;
        continue;
      end
      defence_wait_outcome(seq, 3 * window_cycles());
      reject4_wait_twin(seq);
      outcome = defence_outcome(seq);
      if (below) begin
        $display("%s: %s at %.3g %s (one size below): %s, %s", test_name, stated.name, size,
                 stated.unit, outcome,
                 nsd_twin_pkg::twin_seq_differ[seq] < 0 ? "no code against the twin" :
                 nsd_twin_pkg::twin_seq_differ[seq] != 0 ? "code differs from the twin's" :
                 "twin's code");
        continue;
      end
      if (stated.cause == CAUSE_NONE)
        hit = nsd_defence_pkg::defence_cause[seq] == int'(CAUSE_NONE) &&
              nsd_defence_pkg::defence_status[seq] == int'(RES_BLOCK_STEP);
      else
        hit = nsd_twin_pkg::twin_seq_mask[seq][int'(stated.cause)];
      $display("%s: %s at %.3g %s (stated size): %s, cause mask 0x%05x", test_name, stated.name,
               size, stated.unit, outcome, nsd_twin_pkg::twin_seq_mask[seq]);
      if (hit) refused++;
      else fail($sformatf("%s at its stated size %.3g %s not refused by %s (%s)", stated.name,
                          size, stated.unit,
                          stated.cause == CAUSE_NONE ? "a block step" : stated.cause.name(),
                          outcome));
    end
    loop_strobe_on = 1'b0;
    cycles(4000);
    $display("%s: %0d of %0d faults refused by their test at the stated size, %0d windows below it lead to another code than their twins",
             test_name, refused, REJECT4_STATED_COUNT, nsd_twin_pkg::twin_reported);
    reject3_counts(nsd_twin_pkg::TWIN_KINDS);
    reject3_final_error(1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // Clean windows: refusals by each short-fault test
  // ---------------------------------------------------------------------------
  // The stimulus level comes from the list. Every closed window is clean, and
  // each of the four tests may refuse at most one in 200 of them. A test is
  // counted by its bit in the cause mask, whatever the primary cause.
  task automatic test_reject4_clean(input int log2n, input int windows);
    cause_e      fault_causes[4];
    int unsigned seen;
    int          closed;
    int          refused[4];
    int          any_new;
    longint      stop;

    fault_causes = '{CAUSE_GAP_RUN, CAUSE_DC, CAUSE_CREST, CAUSE_BLOCK_LEVEL};
    void'(nsd_plant_set("snr_db", 35.0));
    loop_cfg(log2n);
    loop_strobe_on = 1'b1;
    start_engine();
    seen    = obs_verdicts;
    closed  = 0;
    any_new = 0;
    refused = '{default: 0};
    stop    = cycle + longint'(windows) * (window_cycles() + 512) * 2;
    while (closed < windows && cycle < stop) begin
      @(posedge clk);
      #1;
      if (obs_verdicts == seen) continue;
      if (obs_verdicts != seen + 1) fail("verdicts missed by the count");
      seen = obs_verdicts;
      if (obs_last_cause == int'(CAUSE_ABORT) || obs_last_cause == int'(CAUSE_HALT)) continue;
      closed++;
      foreach (fault_causes[test])
        if (obs_last_mask[int'(fault_causes[test])]) refused[test]++;
      if ((obs_last_mask & 32'h0007_8000) != 0) any_new++;
    end
    loop_strobe_on = 1'b0;
    if (closed < windows) fail($sformatf("only %0d of %0d windows closed", closed, windows));
    foreach (fault_causes[test]) begin
      $display("%s: N = %0d, %s refused %0d of %0d clean windows (%.2f%%, limit %.2f%%)", test_name,
               1 << log2n, fault_causes[test].name(), refused[test], closed,
               100.0 * refused[test] / closed, 0.5);
      if (200 * refused[test] > closed)
        fail($sformatf("%s refused %0d of %0d clean windows", fault_causes[test].name(),
                       refused[test], closed));
    end
    $display("%s: N = %0d, %0d of %0d clean windows refused by a short-fault test, %0d accepted",
             test_name, 1 << log2n, any_new, closed, obs_accepts);
  endtask

  // ---------------------------------------------------------------------------
  // Directed sizes per fault kind
  // ---------------------------------------------------------------------------
  // Each kind of the fault size table of the Qualifier Specification at the
  // size by the half-noise rule and at the size refused at the reset values,
  // placed as the table places it, and one size below. A second form, where
  // the table gives one, takes every other window at the size. A cause of
  // CAUSE_NONE stands for the solver's block step.
  typedef enum int {
    PLACE_ANY,
    PLACE_BLOCK,
    PLACE_IN_BLOCK,
    PLACE_SEGMENT,
    PLACE_AFTER_FIRST,
    PLACE_LASTING
  } reject4_place_e;

  typedef struct {
    real            size;
    int             pairs;
    reject4_place_e place;
  } reject4_form_t;

  typedef struct {
    string         name;
    string         unit;
    cause_e        cause;
    reject4_form_t form;
    reject4_form_t second;
    reject4_form_t below;
  } reject4_directed_t;

  localparam int REJECT4_AT_SIZE = 4;
  localparam int REJECT4_BELOW   = 2;
  localparam int REJECT4_DIP     = 10;

  // pairs = 0 takes the size as the pair count. second.size = 0 has no second
  // form.
  function automatic reject4_directed_t reject4_directed(input string kind, input bit at_reset);
    reject4_directed_t rule;
    reject4_directed_t reset;

    case (kind)
      "gap": begin
        rule  = '{"x gap", "pairs", CAUSE_GAP_RUN, '{128.0, 0, PLACE_ANY}, '{0.0, 0, PLACE_ANY},
                  '{64.0, 0, PLACE_ANY}};
        reset = '{"x gap", "pairs", CAUSE_GAP_RUN, '{16.0, 0, PLACE_ANY}, '{0.0, 0, PLACE_ANY},
                  '{15.0, 0, PLACE_ANY}};
      end
      "idle": begin
        rule  = '{"x at 0.1", "pairs", CAUSE_BLOCK_LEVEL, '{128.0, 0, PLACE_ANY},
                  '{0.0, 0, PLACE_ANY}, '{64.0, 0, PLACE_ANY}};
        reset = '{"x at 0.1", "pairs", CAUSE_BLOCK_LEVEL, '{127.0, 0, PLACE_ANY},
                  '{64.0, 0, PLACE_BLOCK}, '{63.0, 0, PLACE_ANY}};
      end
      "tone": begin
        rule  = '{"tone", "pairs", CAUSE_CREST, '{256.0, 0, PLACE_ANY}, '{0.0, 0, PLACE_ANY},
                  '{128.0, 0, PLACE_ANY}};
        reset = '{"tone", "pairs", CAUSE_CREST, '{255.0, 0, PLACE_ANY},
                  '{128.0, 0, PLACE_SEGMENT}, '{127.0, 0, PLACE_ANY}};
      end
      "raise64": begin
        rule  = '{"x raised over 64 pairs", "dB", CAUSE_BLOCK_LEVEL, '{2.0, 64, PLACE_ANY},
                  '{0.0, 0, PLACE_ANY}, '{1.0, 64, PLACE_ANY}};
        reset = '{"x raised over a whole block", "dB", CAUSE_BLOCK_LEVEL,
                  '{6.0, 64, PLACE_BLOCK}, '{0.0, 0, PLACE_ANY}, '{4.0, 64, PLACE_BLOCK}};
      end
      "raise16": begin
        rule  = '{"x raised over 16 pairs", "dB", CAUSE_BLOCK_LEVEL, '{4.0, 16, PLACE_ANY},
                  '{0.0, 0, PLACE_ANY}, '{3.0, 16, PLACE_ANY}};
        reset = '{"x raised over 16 pairs inside a block", "dB", CAUSE_BLOCK_LEVEL,
                  '{11.0, 16, PLACE_IN_BLOCK}, '{0.0, 0, PLACE_ANY},
                  '{9.54, 16, PLACE_IN_BLOCK}};
      end
      "dc_step": begin
        rule  = '{"offset step on one rail", "counts", CAUSE_DC, '{8.0, 64, PLACE_ANY},
                  '{4.0, 256, PLACE_ANY}, '{4.0, 64, PLACE_ANY}};
        reset = '{"offset step on one rail", "counts", CAUSE_DC, '{50.0, 128, PLACE_SEGMENT},
                  '{0.0, 0, PLACE_ANY}, '{32.0, 128, PLACE_SEGMENT}};
      end
      "dc_lasting": begin
        rule  = '{"lasting offset on one rail", "counts", CAUSE_DC, '{1.0, 0, PLACE_LASTING},
                  '{0.0, 0, PLACE_ANY}, '{0.5, 0, PLACE_LASTING}};
        reset = '{"lasting offset on one rail", "counts", CAUSE_DC, '{18.0, 0, PLACE_LASTING},
                  '{0.0, 0, PLACE_ANY}, '{16.0, 0, PLACE_LASTING}};
      end
      default: begin
        rule  = '{"receiver dip of 10 pairs", "dB", CAUSE_NONE,
                  '{1.0, REJECT4_DIP, PLACE_AFTER_FIRST}, '{0.0, 0, PLACE_ANY},
                  '{0.5, REJECT4_DIP, PLACE_AFTER_FIRST}};
        reset = '{"receiver dip of 10 pairs", "dB", CAUSE_NONE,
                  '{4.0, REJECT4_DIP, PLACE_AFTER_FIRST}, '{0.0, 0, PLACE_ANY},
                  '{3.0, REJECT4_DIP, PLACE_AFTER_FIRST}};
      end
    endcase
    return at_reset ? reset : rule;
  endfunction

  // First pair of a fault of the given length in the open window
  function automatic int reject4_place(input reject4_place_e place, input int pairs);
    int n;
    int now;

    n   = int'(window_cycles());
    now = nsd_defence_pkg::defence_open_count + 24;
    case (place)
      PLACE_BLOCK:
        return REJECT4_BLOCK * nsd_random_range(n / REJECT4_BLOCK - 1,
                                                (now + REJECT4_BLOCK - 1) / REJECT4_BLOCK);
      PLACE_IN_BLOCK:
        return REJECT4_BLOCK * nsd_random_range(n / REJECT4_BLOCK - 1,
                                                (now + REJECT4_BLOCK - 1) / REJECT4_BLOCK) +
               nsd_random_range(REJECT4_BLOCK - pairs, 0);
      PLACE_SEGMENT:
        return REJECT4_SEGMENT * nsd_random_range(n / REJECT4_SEGMENT - 1,
                                                  (now + REJECT4_SEGMENT - 1) / REJECT4_SEGMENT);
      PLACE_AFTER_FIRST:
        return nsd_random_range(n - pairs - 8, now > REJECT4_BLOCK + 8 ? now : REJECT4_BLOCK + 8);
      default:
        return nsd_random_range(n - pairs - 8, now);
    endcase
  endfunction

  // One fault of a kind and form in the open window, or, for a lasting
  // offset, from pair 1 of the window after it, which sets next. The third
  // and fourth tones at the size are the weak ones.
  task automatic reject4_inject_directed(input string kind, input reject4_directed_t entry,
                                         input reject4_form_t form, input int index,
                                         input bit judged, output bit next);
    longint n;
    longint first;
    int     pairs;
    int     pair;
    int     rail;
    real    value;
    string  note;

    n     = window_cycles();
    next  = 1'b0;
    pairs = form.pairs != 0 ? form.pairs : int'(form.size);
    note  = $sformatf("%s, %.3g %s", entry.name, form.size, entry.unit);
    if (form.place == PLACE_LASTING) begin
      rail  = nsd_random_range(RAILS - 1, 0);
      value = reject4_sign(form.size);
      first = defence_sample(int'(n) + 1);
      void'(nsd_plant_fault("dc_jump", rail, first, n + REJECT3_KEEP_MARGIN, value));
      nsd_twin_pkg::twin_add_span(first, REJECT3_FOREVER, nsd_twin_pkg::TWIN_DC_OFFSET,
                                  int'(n) - 1, 1'b1,
                                  $sformatf("%s, %.3g counts on rail %0d", entry.name, value,
                                            rail), judged);
      next = 1'b1;
      return;
    end

    pair = reject4_place(form.place, pairs);
    note = $sformatf("%s from pair %0d", note, pair);
    case (kind)
      "gap":
        reject3_fault_x("gap", pair, pairs, 0.0, nsd_twin_pkg::TWIN_GAP, note, first);
      "idle":
        reject3_fault_x("idle", pair, pairs, REJECT4_IDLE, nsd_twin_pkg::TWIN_IDLE, note, first);
      "tone":
        if ((index / 2) % 2 == 0)
          reject3_fault_x("const_env", pair, pairs, REJECT4_TONE_RMS,
                          nsd_twin_pkg::TWIN_CONST_ENV, note, first);
        else
          reject3_fault_x("const_env", pair, pairs, REJECT4_TONE_WEAK, nsd_twin_pkg::TWIN_TONE,
                          {note, ", weak"}, first);
      "raise64", "raise16":
        reject3_fault_x("x_gain", pair, pairs, $pow(10.0, form.size / 20.0),
                        nsd_twin_pkg::TWIN_X_RAISE, note, first);
      "dc_step": begin
        rail = nsd_random_range(RAILS - 1, 0);
        reject3_fault_y("dc_jump", rail, pair, pairs, reject4_sign(form.size),
                        nsd_twin_pkg::TWIN_DC_JUMP, $sformatf("%s on rail %0d", note, rail),
                        first);
      end
      default:
        reject3_fault_y("gain_step", 0, pair, pairs, -form.size, nsd_twin_pkg::TWIN_GAIN_PULSE,
                        note, first);
    endcase
    nsd_twin_pkg::twin_spans[$].judged = judged;
  endtask

  // Windows at the size must be refused with the cause of their test in the
  // cause mask, or, for the dip, solved as a block step. Windows one size
  // below are reported against their twins. Clean windows lie between the
  // faults, so that no twin holds the fault before it.
  task automatic test_reject4_directed(input string kind, input bit at_reset);
    reject4_directed_t entry;
    int                last_seq;
    int                refused;
    int                placed;
    int                attempts;
    int                below_differ;
    int                below_accepted;
    bit                found;
    string             outcome;

    entry = reject4_directed(kind, at_reset);
    reject4_clear();
    reject3_start(10);
    for (int e = 0; e < ELEMENTS; e++)
      defence_wait_mode(e, MODE_ADAPT, 200 * ELEMENTS * window_cycles());
    last_seq       = -1;
    refused        = 0;
    placed         = 0;
    attempts       = 0;
    below_differ   = 0;
    below_accepted = 0;
    for (int index = 0; index < REJECT4_AT_SIZE + REJECT4_BELOW; index++) begin
      reject4_form_t form;
      bit            below;
      bit            next;
      bit            hit;
      int            seq;
      int            spans;

      below = index >= REJECT4_AT_SIZE;
      form  = below ? entry.below :
              (entry.second.size != 0.0 && index % 2 == 1) ? entry.second : entry.form;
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
      reject4_inject_directed(kind, entry, form, index, !below, next);
      if (next) begin
        while (nsd_defence_pkg::defence_open && nsd_defence_pkg::defence_open_seq == seq)
          @(posedge clk);
        defence_next_window(seq, 2, 4 * window_cycles(), found);
        seq      = nsd_defence_pkg::defence_open_seq;
        last_seq = seq;
      end
      while (nsd_defence_pkg::defence_open && nsd_defence_pkg::defence_open_seq == seq)
        @(posedge clk);
      #1;
      if (nsd_defence_pkg::defence_pairs[seq] < int'(window_cycles()) ||
          nsd_twin_pkg::twin_span_of(nsd_defence_pkg::defence_first[seq],
                                     nsd_defence_pkg::defence_first[seq] + window_cycles() - 1) < 0) begin
        // A fault that had started runs on into the next window, which then
        // holds only part of it and is reported without being judged
        spans = nsd_twin_pkg::twin_spans.size();
        nsd_twin_pkg::twin_cut(longint'(nsd_plant_get(0, "cycle")));
        if (nsd_twin_pkg::twin_spans.size() == spans && spans > 0)
          nsd_twin_pkg::twin_spans[$].judged = 1'b0;
        attempts++;
        if (attempts > 16) begin
          fail("faults cut short 16 times");
          break;
        end
        index--;
        continue;
      end
      defence_wait_outcome(seq, 3 * window_cycles());
      reject4_wait_twin(seq);
      outcome = defence_outcome(seq);
      if (below) begin
        if (nsd_defence_pkg::defence_cause[seq] == int'(CAUSE_NONE) &&
            nsd_defence_pkg::defence_status[seq] == int'(RES_OK)) below_accepted++;
        if (nsd_twin_pkg::twin_seq_differ[seq] > 0) below_differ++;
        $display("%s: %s at %.3g %s (one size below): %s, cause mask 0x%05x, %s", test_name,
                 entry.name, form.size, entry.unit, outcome, nsd_twin_pkg::twin_seq_mask[seq],
                 nsd_twin_pkg::twin_seq_differ[seq] < 0 ? "no code against the twin" :
                 nsd_twin_pkg::twin_seq_differ[seq] != 0 ? "code differs from the twin's" :
                 "twin's code");
        continue;
      end
      placed++;
      if (entry.cause == CAUSE_NONE)
        hit = nsd_defence_pkg::defence_cause[seq] == int'(CAUSE_NONE) &&
              nsd_defence_pkg::defence_status[seq] == int'(RES_BLOCK_STEP);
      else
        hit = nsd_twin_pkg::twin_seq_mask[seq][int'(entry.cause)];
      $display("%s: %s at %.3g %s (%s): %s, cause mask 0x%05x", test_name, entry.name,
               form.size, entry.unit, at_reset ? "refused at reset" : "rule", outcome,
               nsd_twin_pkg::twin_seq_mask[seq]);
      if (hit) refused++;
      else fail($sformatf("%s at %.3g %s not refused by %s (%s)", entry.name, form.size,
                          entry.unit, entry.cause == CAUSE_NONE ? "a block step" :
                          entry.cause.name(), outcome));
    end
    loop_strobe_on = 1'b0;
    cycles(4000);
    $display("%s: %s, %s size: %0d of %0d windows refused by %s; one size below: %0d of %0d accepted, %0d lead to another code than their twins",
             test_name, entry.name, at_reset ? "reset" : "rule", refused, placed,
             entry.cause == CAUSE_NONE ? "a block step" : entry.cause.name(), below_accepted,
             REJECT4_BELOW, below_differ);
    if (placed < REJECT4_AT_SIZE)
      fail($sformatf("only %0d of %0d faulty windows placed", placed, REJECT4_AT_SIZE));
    reject3_counts(nsd_twin_pkg::TWIN_KINDS);
    reject3_final_error(1'b0);
  endtask

  task automatic run_reject4_test(input string name, output bit known);
    known = 1'b1;
    case (name)
      "reject4_target_1k": test_reject4_target(10, 2000);
      "reject4_sizes_1k":  test_reject4_sizes(10);
      "reject4_rule_gap_1k", "reject4_rule_idle_1k", "reject4_rule_tone_1k",
      "reject4_rule_raise64_1k", "reject4_rule_raise16_1k", "reject4_rule_dc_step_1k",
      "reject4_rule_dc_lasting_1k", "reject4_rule_dip10_1k":
        test_reject4_directed(name.substr(13, name.len() - 4), 1'b0);
      "reject4_reset_gap_1k", "reject4_reset_idle_1k", "reject4_reset_tone_1k",
      "reject4_reset_raise64_1k", "reject4_reset_raise16_1k", "reject4_reset_dc_step_1k",
      "reject4_reset_dc_lasting_1k", "reject4_reset_dip10_1k":
        test_reject4_directed(name.substr(14, name.len() - 4), 1'b1);
      // The level of the clean runs is set by the list's stimulus
      "reject4_clean_1k_m15", "reject4_clean_1k_m12", "reject4_clean_1k_m9":
        test_reject4_clean(10, 2000);
      "reject4_clean_16k_m15", "reject4_clean_16k_m12", "reject4_clean_16k_m9":
        test_reject4_clean(14, 400);
      "reject4_clean_64k_m15", "reject4_clean_64k_m12", "reject4_clean_64k_m9":
        test_reject4_clean(16, 400);
      default:             known = 1'b0;
    endcase
  endtask
