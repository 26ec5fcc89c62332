// =============================================================================
// nsd_twin_checker.sv
// Accepted faulty windows against their fault-free twins
// =============================================================================

package nsd_twin_pkg;

  import "DPI-C" function int nsd_plant_fault_twin(
    input string  kind,
    input int     index,
    input longint start,
    input longint length,
    input real    value,
    input longint twin_length
  );
  // Per-cycle calls with their arguments in arrays, which the simulator passes
  // far faster than single arguments
  import "DPI-C" function void nsd_plant_twin_block(output int words[8]);
  import "DPI-C" function void nsd_obs_twin_block(input int inputs[17]);
  import "DPI-C" function void nsd_plant_cancel_from(input longint start);
  import "DPI-C" function int nsd_obs_twin_result(
    input  int     seq,
    output int     diverged,
    output int     accept,
    output int     block_step,
    output int     cause,
    output longint a,
    output longint b_re,
    output longint b_im,
    output longint c,
    output longint c1_re,
    output longint c1_im,
    output longint c2_re,
    output longint c2_im,
    output longint py,
    output longint faulty_a,
    output longint faulty_b_re,
    output longint faulty_b_im,
    output longint faulty_c,
    output longint faulty_c1_re,
    output longint faulty_c1_im,
    output longint faulty_c2_re,
    output longint faulty_c2_im,
    output longint faulty_py
  );
  import "DPI-C" function void nsd_obs_twin_reset();
  import "DPI-C" function int nsd_obs_twin_errors();
  import "DPI-C" function int nsd_loop_twin_expect(
    input int     elem,
    input int     seq,
    input longint a,
    input longint b_re,
    input longint b_im,
    input longint c,
    input longint c1_re,
    input longint c1_im,
    input longint c2_re,
    input longint c2_im,
    input longint py,
    input int     twin_accept,
    input int     twin_block_step,
    input longint twin_a,
    input longint twin_b_re,
    input longint twin_b_im,
    input longint twin_c,
    input longint twin_c1_re,
    input longint twin_c1_im,
    input longint twin_c2_re,
    input longint twin_c2_im,
    input longint twin_py
  );
  import "DPI-C" function int nsd_loop_twin_outcome(
    output int elem,
    output int seq,
    output int status,
    output int r3_re,
    output int r3_im,
    output int twin_status,
    output int twin_r3_re,
    output int twin_r3_im,
    output int code_before_i,
    output int code_before_q,
    output int code_i,
    output int code_q,
    output int twin_code_i,
    output int twin_code_q
  );
  import "DPI-C" function int nsd_loop_twin_drop(input int seq);
  import "DPI-C" function void nsd_loop_twin_reset();
  import "DPI-C" function int nsd_loop_twin_errors();

  // ---------------------------------------------------------------------------
  // Fault kinds and spans
  // ---------------------------------------------------------------------------
  typedef enum int {
    TWIN_NONE       = 0,
    TWIN_GAIN_CLOSE = 1,
    TWIN_GAIN_KEEP  = 2,
    TWIN_GAIN_MID   = 3,
    TWIN_CLIP_BOTH  = 4,
    TWIN_CLIP_ONE   = 5,
    TWIN_TX_GAP     = 6,
    TWIN_GAP        = 7,
    TWIN_IDLE       = 8,
    TWIN_CONST_ENV  = 9,
    TWIN_DC_JUMP    = 10,
    TWIN_BURST_END  = 11,
    TWIN_GAIN_PULSE = 12,
    TWIN_X_RAISE    = 13,
    TWIN_TONE       = 14,
    TWIN_DC_OFFSET  = 15
  } twin_kind_e;

  localparam int    TWIN_KINDS = 16;
  localparam string TWIN_NAMES[TWIN_KINDS] = '{
      "none", "gain_close", "gain_keep", "gain_mid", "clip_both", "clip_one", "tx_gap",
      "gap", "idle", "const_env", "dc_jump", "burst_end", "gain_pulse", "x_raise", "tone",
      "dc_offset"
  };

  // A span marks every window that holds one of its plant samples, first to
  // last. A step span marks only the windows in which the step or its return
  // falls between two pairs, because a window held wholly at the stepped
  // level is clean. A window of a span that is not judged is counted and
  // reported against its twin, but a different code raises no error.
  typedef struct {
    longint first;
    longint last;
    int     kind;
    int     pairs;
    bit     step;
    bit     judged;
    string  note;
  } twin_span_t;

  twin_span_t twin_spans[$];

  // Kind, pairs, note and judgement of each window by sequence number, set at
  // the verdict, with the cause and outcome for the tests
  int    twin_seq_kind  [256];
  int    twin_seq_pairs [256];
  string twin_seq_note  [256];
  bit    twin_seq_judged[256];
  int    twin_seq_cause [256];
  int    twin_seq_mask  [256];
  int    twin_seq_status[256];
  int    twin_seq_differ[256];

  // A window that a test marks itself, such as a burst end
  int    twin_seq_marked[256];

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------
  bit          twin_on;
  int unsigned twin_errors;
  int unsigned twin_verdicts;
  int unsigned twin_faulty;
  int unsigned twin_rejected;
  int unsigned twin_unsolved;
  int unsigned twin_accepted;
  int unsigned twin_differs;
  int unsigned twin_reported;
  int unsigned twin_changed;
  int unsigned twin_not_taken;
  int unsigned twin_identical;
  int unsigned twin_kind_windows [TWIN_KINDS];
  int unsigned twin_kind_rejected[TWIN_KINDS];
  int unsigned twin_kind_accepted[TWIN_KINDS];
  int unsigned twin_kind_differs [TWIN_KINDS];
  int unsigned twin_kind_changed [TWIN_KINDS];

  // Noise of one window's r3, from clean windows solved at unchanged codes
  real         twin_noise_sum [4];
  int unsigned twin_noise_count[4];

  function automatic void twin_clear();
    twin_spans.delete();
    foreach (twin_seq_kind[seq]) begin
      twin_seq_kind[seq]   = TWIN_NONE;
      twin_seq_pairs[seq]  = 0;
      twin_seq_note[seq]   = "";
      twin_seq_marked[seq] = TWIN_NONE;
      twin_seq_judged[seq] = 1'b1;
      twin_seq_cause[seq]  = -1;
      twin_seq_mask[seq]   = 0;
      twin_seq_status[seq] = -1;
      twin_seq_differ[seq] = -1;
    end
    twin_errors    = 0;
    twin_verdicts  = 0;
    twin_faulty    = 0;
    twin_rejected  = 0;
    twin_unsolved  = 0;
    twin_accepted  = 0;
    twin_differs   = 0;
    twin_reported  = 0;
    twin_changed   = 0;
    twin_not_taken = 0;
    twin_identical = 0;
    foreach (twin_kind_windows[kind]) begin
      twin_kind_windows[kind]  = 0;
      twin_kind_rejected[kind] = 0;
      twin_kind_accepted[kind] = 0;
      twin_kind_differs[kind]  = 0;
      twin_kind_changed[kind]  = 0;
    end
    foreach (twin_noise_sum[e]) begin
      twin_noise_sum[e]   = 0.0;
      twin_noise_count[e] = 0;
    end
    nsd_obs_twin_reset();
    nsd_loop_twin_reset();
  endfunction

  function automatic void twin_add_span(input longint first, input longint last, input int kind,
                                        input int pairs, input bit step, input string note,
                                        input bit judged = 1'b1);
    twin_spans.push_back('{first: first, last: last, kind: kind, pairs: pairs, step: step,
                           judged: judged, note: note});
  endfunction

  // Span of a window whose pairs came from plant samples first to last
  function automatic int twin_span_of(input longint first, input longint last);
    foreach (twin_spans[index]) begin
      twin_span_t span = twin_spans[index];
      if (span.step) begin
        if ((span.first > first && span.first <= last) ||
            (span.last + 1 > first && span.last + 1 <= last))
          return index;
      end else if (span.first <= last && span.last >= first) begin
        return index;
      end
    end
    return -1;
  endfunction

  // Faults that had not started when their window ended early are dropped
  function automatic void twin_cut(input longint sample);
    twin_span_t kept[$];
    foreach (twin_spans[index])
      if (twin_spans[index].first < sample) kept.push_back(twin_spans[index]);
    twin_spans = kept;
    nsd_plant_cancel_from(sample);
  endfunction

  function automatic real twin_noise(input int elem);
    return twin_noise_count[elem] == 0 ? 0.0 :
        $sqrt(twin_noise_sum[elem] / (2.0 * twin_noise_count[elem]));
  endfunction

endpackage

module nsd_twin_checker
  import nsd_pkg::*;
  import nsd_twin_pkg::*;
#(
    parameter int NUM_ELEMENTS = 1
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           adc_valid,
    input sample_t                        ref_i,
    input sample_t                        ref_q,
    input sample_t                        obs_i,
    input sample_t                        obs_q,
    input logic                           tx_en,
    input logic        [NUM_ELEMENTS-1:0] dac_load,
    input logic                           seq_fe_win_en,
    input logic        [      ELEM_W-1:0] seq_fe_elem,
    input logic                           seq_fe_blank_start,
    input logic                           seq_fe_look_en,
    input logic                           solver_corr_release,
    input verdict_t                       qual_verdict,
    input result_t                        solver_result
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  // At the falling edge the core's ports still carry the words of the plant
  // step before the last one, because the testbench drives them one edge
  // after the step.
  localparam int PORT_DELAY     = 1;
  localparam int HISTORY        = 4;
  localparam int RESULT_WAIT    = 64;
  localparam int OUTCOME_WAIT   = 256;
  localparam int REPORT_LIMIT   = 5;
  localparam real R3_PER_LSB    = real'(1 << R3_FRAC) / 512.0;

  function automatic void error(input string message);
    twin_errors++;
    if (twin_errors <= REPORT_LIMIT) $error("twin checker: %s", message);
  endfunction

  // ---------------------------------------------------------------------------
  // Inputs of the observation model, as the observation checker sends them
  // ---------------------------------------------------------------------------
  typedef struct {
    int rst_n;
    int adc_valid;
    int words[4];
    int tx_en;
    int win_en;
    int elem;
    int blank_start;
    int dac_load;
    int snap_release;
    int look;
  } inputs_t;

  inputs_t inputs;
  bit      inputs_seen;
  int      plant_words[HISTORY][4];
  int      plant_twin [HISTORY][4];
  bit      twin_was_on;

  always @(posedge clk) begin
    inputs.rst_n       = int'(rst_n === 1'b1);
    inputs.adc_valid   = int'(adc_valid === 1'b1);
    inputs.words       = '{int'(ref_i), int'(ref_q), int'(obs_i), int'(obs_q)};
    inputs.tx_en       = int'(tx_en === 1'b1);
    inputs.win_en      = int'(seq_fe_win_en === 1'b1);
    inputs.elem        = int'(seq_fe_elem);
    inputs.blank_start = int'(seq_fe_blank_start === 1'b1);
    inputs.dac_load    = int'(|dac_load);
    inputs.snap_release = int'(solver_corr_release === 1'b1);
    inputs.look        = int'(seq_fe_look_en === 1'b1);
    inputs_seen        = 1'b1;
  end

  // The observation checker steps its model at the rising edge, so the twins
  // follow at the falling edge, once the plant has stepped as well.
  always @(negedge clk) begin
    int both[8];

    for (int age = HISTORY - 1; age > 0; age--) begin
      plant_words[age] = plant_words[age-1];
      plant_twin[age]  = plant_twin[age-1];
    end
    nsd_plant_twin_block(both);
    plant_words[0] = '{both[0], both[1], both[2], both[3]};
    plant_twin[0]  = '{both[4], both[5], both[6], both[7]};

    if (twin_on && !twin_was_on) nsd_obs_twin_reset();
    twin_was_on = twin_on;
    if (twin_on && inputs_seen) begin
      if (inputs.rst_n != 0 && inputs.adc_valid != 0)
        for (int rail = 0; rail < 4; rail++)
          if (10'(plant_words[PORT_DELAY][rail]) != 10'(inputs.words[rail]))
            error($sformatf("port word %0d is %0d, the plant gave %0d", rail,
                            inputs.words[rail], plant_words[PORT_DELAY][rail]));
      nsd_obs_twin_block('{inputs.rst_n, inputs.adc_valid, inputs.words[0], inputs.words[1],
                           inputs.words[2], inputs.words[3], inputs.tx_en, inputs.win_en,
                           inputs.elem, inputs.blank_start, inputs.dac_load,
                           inputs.snap_release, inputs.look, plant_twin[PORT_DELAY][0],
                           plant_twin[PORT_DELAY][1], plant_twin[PORT_DELAY][2],
                           plant_twin[PORT_DELAY][3]});
    end
  end

  // ---------------------------------------------------------------------------
  // Faulty windows from verdict to controller
  // ---------------------------------------------------------------------------
  typedef struct {
    int     seq;
    int     elem;
    longint due;
    int     tries;
  } waiting_t;

  waiting_t expects[$];
  waiting_t outcomes[$];
  longint   edge_count;

  // Last clean solved r3 of each element and the codes it was measured at
  int  clean_r3[4][2];
  int  clean_code[4][2];
  bit  clean_valid[4];

  function automatic void register_twin(input waiting_t item);
    int     state;
    int     diverged;
    int     accept;
    int     block_step;
    int     cause;
    longint twin[9];
    longint faulty[9];

    state = nsd_obs_twin_result(item.seq, diverged, accept, block_step, cause, twin[0], twin[1],
                                twin[2], twin[3], twin[4], twin[5], twin[6], twin[7], twin[8],
                                faulty[0], faulty[1], faulty[2], faulty[3], faulty[4],
                                faulty[5], faulty[6], faulty[7], faulty[8]);
    if (state <= 0) begin
      error($sformatf("window %0d has no twin %s", item.seq,
                      state == 0 ? "within its wait" : "in the observation model"));
      return;
    end
    if (diverged == 0) twin_identical++;
    if (nsd_loop_twin_expect(item.elem, item.seq, faulty[0], faulty[1], faulty[2], faulty[3],
                             faulty[4], faulty[5], faulty[6], faulty[7], faulty[8], accept,
                             block_step, twin[0], twin[1], twin[2], twin[3], twin[4], twin[5],
                             twin[6], twin[7], twin[8]) != 0)
      error($sformatf("window %0d: no room for its twin in the loop model", item.seq));
  endfunction

  function automatic void judge(input int elem, input int seq, input int status, input int r3[2],
                                input int twin_status, input int twin_r3[2],
                                input int earlier[2], input int code[2], input int twin_code[2]);
    int  kind;
    real effect;
    real noise;

    kind = twin_seq_kind[seq];
    twin_seq_status[seq] = status;
    if (status != int'(RES_OK)) return;
    twin_seq_differ[seq] = int'(code != twin_code);
    twin_accepted++;
    twin_kind_accepted[kind]++;
    if (code != earlier) begin
      twin_changed++;
      twin_kind_changed[kind]++;
    end
    if (code == twin_code) return;

    if (twin_seq_judged[seq]) begin
      twin_differs++;
      twin_kind_differs[kind]++;
    end else begin
      twin_reported++;
    end
    noise  = twin_noise(elem);
    effect = twin_status == int'(RES_OK) ?
        $sqrt(real'(r3[0] - twin_r3[0]) ** 2 + real'(r3[1] - twin_r3[1]) ** 2) / R3_PER_LSB :
        -1.0;
    $display("twin checker: window %0d element %0d, %s over %0d pairs (%s): code %0d %0d, twin %0d %0d, before %0d %0d; r3 moved %.2f LSB against %.2f LSB of one window's noise (%.1f times), twin status %0d",
             seq, elem, TWIN_NAMES[kind], twin_seq_pairs[seq], twin_seq_note[seq], code[0],
             code[1], twin_code[0], twin_code[1], earlier[0], earlier[1], effect, noise,
             noise > 0.0 ? effect / noise : 0.0, twin_status);
    if (twin_seq_judged[seq])
      error($sformatf("accepted faulty window %0d (%s) leads to code %0d %0d, its twin to %0d %0d",
                      seq, TWIN_NAMES[kind], code[0], code[1], twin_code[0], twin_code[1]));
  endfunction

  always @(posedge clk) begin
    edge_count <= edge_count + 1;
  end

  initial edge_count = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expects.delete();
      outcomes.delete();
      clean_valid = '{default: 1'b0};
    end else if (twin_on) begin
      int elem;
      int seq;
      int status;
      int r3[2];
      int twin_status;
      int twin_r3[2];
      int earlier[2];
      int code[2];
      int twin_code[2];

      // Verdict: the window's kind from its plant samples
      if (qual_verdict.valid) begin
        longint first;
        longint last;
        int     span;
        int     kind;

        seq   = int'(qual_verdict.tag.seq);
        elem  = int'(qual_verdict.tag.elem);
        first = nsd_defence_pkg::defence_first[seq];
        last  = first + nsd_defence_pkg::defence_pairs[seq] - 1;
        span  = twin_span_of(first, last);
        kind  = twin_seq_marked[seq];
        twin_seq_marked[seq] = TWIN_NONE;
        twin_seq_pairs[seq]  = 0;
        twin_seq_note[seq]   = "";
        twin_seq_judged[seq] = 1'b1;
        twin_seq_cause[seq]  = int'(qual_verdict.cause);
        twin_seq_mask[seq]   = int'(qual_verdict.cause_mask);
        twin_seq_status[seq] = -1;
        twin_seq_differ[seq] = -1;
        if (span >= 0 && kind == TWIN_NONE) begin
          kind                 = twin_spans[span].kind;
          twin_seq_pairs[seq]  = twin_spans[span].pairs;
          twin_seq_note[seq]   = twin_spans[span].note;
          twin_seq_judged[seq] = twin_spans[span].judged;
        end
        twin_seq_kind[seq] = kind;
        twin_verdicts++;
        if ((kind == TWIN_TX_GAP || kind == TWIN_BURST_END) && qual_verdict.accept)
          error($sformatf("window %0d accepted with tx_en low in it or in its tail", seq));
        if (kind != TWIN_NONE) begin
          twin_faulty++;
          twin_kind_windows[kind]++;
          if (!qual_verdict.accept) begin
            twin_rejected++;
            twin_kind_rejected[kind]++;
          end else begin
            expects.push_back('{seq: seq, elem: elem, due: edge_count + 2, tries: 0});
          end
        end
      end

      // Twin sums and verdict into the loop model ahead of the solver result
      while (expects.size() != 0 && expects[0].due <= edge_count) begin
        waiting_t item;
        int       diverged;
        int       accept;
        int       block_step;
        int       cause;
        longint   sums[18];

        item = expects.pop_front();
        if (nsd_obs_twin_result(item.seq, diverged, accept, block_step, cause, sums[0], sums[1],
                                sums[2], sums[3], sums[4], sums[5], sums[6], sums[7], sums[8],
                                sums[9], sums[10], sums[11], sums[12], sums[13], sums[14],
                                sums[15], sums[16], sums[17]) == 0 &&
            item.tries < RESULT_WAIT) begin
          item.tries++;
          item.due = edge_count + 1;
          expects.push_back(item);
          break;
        end
        register_twin(item);
      end

      // Solver result of a faulty window
      if (solver_result.valid && !solver_result.jacobian) begin
        seq  = int'(solver_result.tag.seq);
        elem = int'(solver_result.tag.elem);
        foreach (expects[index])
          if (expects[index].seq == seq)
            error($sformatf("result of window %0d came before its twin", seq));
        if (twin_seq_kind[seq] != TWIN_NONE) begin
          twin_seq_status[seq] = int'(solver_result.status);
          if (solver_result.status != RES_OK) begin
            twin_unsolved++;
            twin_kind_rejected[twin_seq_kind[seq]]++;
          end
          outcomes.push_back('{seq: seq, elem: elem, due: edge_count + OUTCOME_WAIT, tries: 0});
        end else if (solver_result.status == RES_OK && elem < 4) begin
          int now[2];
          now = '{int'(nsd_loop_pkg::loop_code[elem][0]), int'(nsd_loop_pkg::loop_code[elem][1])};
          if (clean_valid[elem] && clean_code[elem] == now) begin
            twin_noise_sum[elem] += real'(int'(solver_result.r3_re) - clean_r3[elem][0]) ** 2 / R3_PER_LSB ** 2 +
                                    real'(int'(solver_result.r3_im) - clean_r3[elem][1]) ** 2 / R3_PER_LSB ** 2;
            twin_noise_count[elem] += 2;
          end
          clean_r3[elem]    = '{int'(solver_result.r3_re), int'(solver_result.r3_im)};
          clean_code[elem]  = now;
          clean_valid[elem] = 1'b1;
        end
      end

      // Codes that the faulty result and its twin lead to
      while (nsd_loop_twin_outcome(elem, seq, status, r3[0], r3[1], twin_status, twin_r3[0],
                                   twin_r3[1], earlier[0], earlier[1], code[0], code[1],
                                   twin_code[0], twin_code[1]) != 0) begin
        foreach (outcomes[index])
          if (outcomes[index].seq == seq) begin
            outcomes.delete(index);
            break;
          end
        judge(elem, seq, status, r3, twin_status, twin_r3, earlier, code, twin_code);
      end

      // A result dropped before the controller changes no code
      while (outcomes.size() != 0 && outcomes[0].due <= edge_count) begin
        waiting_t item;
        item = outcomes.pop_front();
        case (nsd_loop_twin_drop(item.seq))
          1:       twin_not_taken++;
          2:       error($sformatf("window %0d: no solve in the loop model matched its sums",
                                   item.seq));
          default: ;
        endcase
      end
    end
  end

  final begin
    if (twin_on && (nsd_obs_twin_errors() != 0 || nsd_loop_twin_errors() != 0))
      $error("twin checker: %0d twin errors in the observation model, %0d in the loop model",
             nsd_obs_twin_errors(), nsd_loop_twin_errors());
  end

endmodule

bind nsd_core nsd_twin_checker #(
    .NUM_ELEMENTS(NUM_ELEMENTS)
) u_twin_checker (
    .clk                (clk),
    .rst_n              (rst_n_sync),
    .adc_valid          (adc_valid),
    .ref_i              (ref_i),
    .ref_q              (ref_q),
    .obs_i              (obs_i),
    .obs_q              (obs_q),
    .tx_en              (tx_en),
    .dac_load           (dac_load),
    .seq_fe_win_en      (seq_fe_win_en),
    .seq_fe_elem        (seq_fe_elem),
    .seq_fe_blank_start (seq_fe_blank_start),
    .seq_fe_look_en     (seq_fe_look_en),
    .solver_corr_release(solver_corr_release),
    .qual_verdict       (qual_verdict),
    .solver_result      (solver_result)
);
