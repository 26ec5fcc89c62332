// =============================================================================
// nsd_defence_checker.sv
// Window outcomes, counters and faulty-window effects
// =============================================================================

package nsd_defence_pkg;

  // ---------------------------------------------------------------------------
  // Faults injected by the tests
  // ---------------------------------------------------------------------------
  // A span covers plant samples first to last. An overlap span marks every
  // window that holds one of its samples. A step span marks only the windows
  // in which the step or its return falls between two pairs, because a window
  // held wholly at the stepped level is clean. A whole span marks only the
  // windows that lie entirely inside it.
  typedef enum int {
    SPAN_OVERLAP = 0,
    SPAN_STEP    = 1,
    SPAN_WHOLE   = 2
  } span_mode_e;

  typedef struct {
    longint     first;
    longint     last;
    int         kind;
    span_mode_e mode;
  } fault_span_t;

  typedef enum int {
    FAULT_NONE       = 0,
    FAULT_CLIP_BOTH  = 1,
    FAULT_CLIP_ONE   = 2,
    FAULT_GAIN_MID   = 3,
    FAULT_GAIN_LATE  = 4,
    FAULT_TX_GAP     = 5,
    FAULT_IDLE       = 6,
    FAULT_CONST_ENV  = 7,
    FAULT_DC_JUMP    = 8,
    FAULT_BURST_END  = 9,
    FAULT_ONE_RAIL   = 10
  } fault_kind_e;

  localparam int FAULT_KINDS = 11;
  localparam int NO_OUTCOME  = -1;

  fault_span_t defence_spans[$];
  int          defence_seq_kind[256];

  // ---------------------------------------------------------------------------
  // Window records by sequence number, cleared at open
  // ---------------------------------------------------------------------------
  int     defence_kind[256];
  int     defence_pairs[256];
  longint defence_first[256];
  int     defence_cause[256];
  int     defence_status[256];
  int     defence_resid[256];
  bit     defence_changed[256];
  string  defence_note[256];

  // ---------------------------------------------------------------------------
  // Live window on fe_bus
  // ---------------------------------------------------------------------------
  bit     defence_open;
  int     defence_open_seq;
  int     defence_open_elem;
  int     defence_open_count;
  longint defence_open_first;

  // ---------------------------------------------------------------------------
  // Tallies
  // ---------------------------------------------------------------------------
  int unsigned defence_errors;
  int unsigned defence_verdicts;
  int unsigned defence_faulty;
  int unsigned defence_faulty_rejected;
  int unsigned defence_faulty_unsolved;
  int unsigned defence_faulty_solved;
  int unsigned defence_updates;
  int unsigned defence_compares;
  int unsigned defence_compare_skips;
  int unsigned defence_kind_windows[FAULT_KINDS];
  int unsigned defence_kind_caught[FAULT_KINDS];
  int unsigned defence_status_count[8];

  function automatic void defence_clear();
    defence_spans.delete();
    foreach (defence_seq_kind[seq]) begin
      defence_seq_kind[seq] = FAULT_NONE;
      defence_kind[seq]     = FAULT_NONE;
      defence_pairs[seq]    = 0;
      defence_cause[seq]    = NO_OUTCOME;
      defence_status[seq]   = NO_OUTCOME;
      defence_resid[seq]    = 0;
      defence_changed[seq]  = 1'b0;
    end
    defence_errors          = 0;
    defence_verdicts        = 0;
    defence_faulty          = 0;
    defence_faulty_rejected = 0;
    defence_faulty_unsolved = 0;
    defence_faulty_solved   = 0;
    defence_updates         = 0;
    defence_compares        = 0;
    defence_compare_skips   = 0;
    foreach (defence_kind_windows[kind]) begin
      defence_kind_windows[kind] = 0;
      defence_kind_caught[kind]  = 0;
    end
    foreach (defence_status_count[status]) defence_status_count[status] = 0;
  endfunction

  // Faults cut short when their window ends early, so that they reach no
  // later window. A fault that had not started is dropped.
  function automatic void defence_cut_spans(input longint sample);
    fault_span_t kept[$];
    foreach (defence_spans[index]) begin
      if (defence_spans[index].first >= sample) continue;
      if (defence_spans[index].last >= sample) defence_spans[index].last = sample - 1;
      kept.push_back(defence_spans[index]);
    end
    defence_spans = kept;
  endfunction

  function automatic void defence_add_span(input longint first, input longint last,
                                           input int kind, input span_mode_e mode);
    defence_spans.push_back('{first: first, last: last, kind: kind, mode: mode});
  endfunction

  // Kind of a window whose pairs came from plant samples first to last
  function automatic int defence_span_kind(input longint first, input longint last);
    foreach (defence_spans[index]) begin
      fault_span_t span = defence_spans[index];
      case (span.mode)
        SPAN_STEP:
          if ((span.first > first && span.first <= last) ||
              (span.last + 1 > first && span.last + 1 <= last))
            return span.kind;
        SPAN_WHOLE:
          if (span.first <= first && span.last >= last) return span.kind;
        default:
          if (span.first <= last && span.last >= first) return span.kind;
      endcase
    end
    return FAULT_NONE;
  endfunction

endpackage

module nsd_defence_checker
  import nsd_pkg::*;
  import nsd_reg_pkg::*;
  import nsd_defence_pkg::*;
#(
    parameter int NUM_ELEMENTS = 1
) (
    input logic clk,
    input logic rst_n,

    input sample_bus_t fe_bus,
    input verdict_t    qual_verdict,
    input result_t     solver_result,
    input ctrl_event_t ctrl_event,

    input mode_e [NUM_ELEMENTS-1:0] seq_ctrl_mode,
    input logic  [NUM_ELEMENTS-1:0] seq_ctrl_enable,
    input logic  [NUM_ELEMENTS-1:0] seq_ctrl_ident_start,
    input logic  [NUM_ELEMENTS-1:0] seq_ctrl_abandon,
    input logic  [NUM_ELEMENTS-1:0] ctrl_seq_rollback,
    input logic  [NUM_ELEMENTS-1:0] ctrl_seq_park,

    input bank_status_t [NUM_ELEMENTS-1:0] ctrl_bank_status,

    input logic [ EVENT_COUNTERS-1:0][EVENT_CNT_W-1:0] event_count,
    input logic [         CAUSES-1:1][EVENT_CNT_W-1:0] cause_count,
    input logic [STATUS_COUNTERS-1:0][EVENT_CNT_W-1:0] status_count
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  // A pair on fe_bus at clock edge k carries the plant sample of cycle
  // k - PLANT_DELAY: one edge in the testbench, one at the port, five in the
  // front end.
  localparam int PLANT_DELAY     = 7;
  localparam int UPDATE_LATENCY  = 22;
  localparam int ABORT_VERDICT   = 8;
  localparam int CLOSE_VERDICT   = 8;
  localparam int TAIL_VERDICT    = 8 + 255 + 16;
  localparam int COMPARE_DELAY   = UPDATE_LATENCY + 2;
  localparam int COUNT_LAG       = 4;
  localparam int CNT_WINDOWS     = 0;
  localparam int CNT_OUTCOMES    = 1;
  localparam int CNT_RESEEDS     = int'(REG_CNT_RESEEDS - REG_CNT_WINDOWS) / 2;

  // Tallies: causes, solver statuses, outcomes, windows, reseeds
  localparam int TALLY_STATUS    = CAUSES;
  localparam int TALLY_OUTCOMES  = CAUSES + STATUS_COUNTERS;
  localparam int TALLY_WINDOWS   = TALLY_OUTCOMES + 1;
  localparam int TALLY_RESEEDS   = TALLY_WINDOWS + 1;
  localparam int TALLIES         = TALLY_RESEEDS + 1;

  longint edge_count;

  function automatic void error(input string message);
    defence_errors++;
    $error("defence checker: %s", message);
  endfunction

  // ---------------------------------------------------------------------------
  // Windows from open to verdict
  // ---------------------------------------------------------------------------
  // Windows wait here from open to verdict, oldest first. An aborted window's
  // verdict may pass one closed window that waits at the qualifier's join, so
  // it can match the second entry while the first has closed.
  typedef enum int {
    END_OPEN    = 0,
    END_CLOSED  = 1,
    END_ABORTED = 2
  } window_end_e;

  int          open_seqs[$];
  window_end_e seq_end[256];
  longint      sample_last;

  always @(posedge clk) begin
    edge_count <= edge_count + 1;
  end

  initial edge_count = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_seqs.delete();
      defence_open = 1'b0;
    end else begin
      longint sample;
      int     seq;

      sample = edge_count + 1 - PLANT_DELAY;
      seq    = int'(fe_bus.tag.seq);

      if (fe_bus.pair && fe_bus.first) begin
        open_seqs.push_back(seq);
        seq_end[seq]       = END_OPEN;
        defence_open       = 1'b1;
        defence_open_seq   = seq;
        defence_open_elem  = int'(fe_bus.tag.elem);
        defence_open_count = 0;
        defence_open_first = sample;
        defence_seq_kind[seq] = FAULT_NONE;
        defence_kind[seq]     = FAULT_NONE;
        defence_first[seq]    = sample;
        defence_note[seq]     = "";
        defence_pairs[seq]    = 0;
        defence_cause[seq]    = NO_OUTCOME;
        defence_status[seq]   = NO_OUTCOME;
        defence_changed[seq]  = 1'b0;
      end
      if (fe_bus.pair) begin
        defence_open_count++;
        sample_last = sample;
      end
      if ((fe_bus.pair && fe_bus.last) || fe_bus.abort) begin
        int kind;
        kind = defence_seq_kind[seq];
        if (kind == FAULT_NONE) kind = defence_span_kind(defence_open_first, sample_last);
        defence_kind[seq]  = kind;
        defence_pairs[seq] = defence_open_count;
        defence_open       = 1'b0;
        seq_end[seq]       = fe_bus.pair ? END_CLOSED : END_ABORTED;
      end

      // Spans long past
      while (defence_spans.size() != 0 && defence_spans[0].last < sample - 200_000)
        void'(defence_spans.pop_front());

      if (qual_verdict.valid) begin
        int kind;
        seq = int'(qual_verdict.tag.seq);
        defence_verdicts++;
        if (open_seqs.size() == 0)
          error($sformatf("verdict for window %0d, which never opened", seq));
        else if (open_seqs[0] == seq)
          void'(open_seqs.pop_front());
        else if (open_seqs.size() > 1 && open_seqs[1] == seq &&
                 seq_end[open_seqs[0]] == END_CLOSED && seq_end[seq] == END_ABORTED)
          open_seqs.delete(1);
        else
          error($sformatf("verdict for window %0d, oldest open window is %0d", seq, open_seqs[0]));
        defence_cause[seq] = int'(qual_verdict.cause);
        kind = defence_kind[seq];
        if (kind != FAULT_NONE) begin
          defence_faulty++;
          defence_kind_windows[kind]++;
          if (!qual_verdict.accept) begin
            defence_faulty_rejected++;
            defence_kind_caught[kind]++;
          end
        end
      end

      if (solver_result.valid && !solver_result.jacobian) begin
        int kind;
        seq = int'(solver_result.tag.seq);
        kind = defence_kind[seq];
        defence_status[seq] = int'(solver_result.status);
        defence_resid[seq]  = int'(solver_result.resid);
        defence_status_count[int'(solver_result.status)]++;
        if (kind != FAULT_NONE) begin
          if (solver_result.status == RES_OK) begin
            defence_faulty_solved++;
            $display("defence checker: faulty window %0d (kind %0d, %s) solved, %0d pairs from sample %0d, resid %0d",
                     seq, kind, defence_note[seq], defence_pairs[seq], defence_first[seq],
                     solver_result.resid);

            // An identification sum takes the result without an update
            if (int'(solver_result.tag.elem) < NUM_ELEMENTS &&
                seq_ctrl_mode[solver_result.tag.elem] == MODE_IDENTIFY)
              error($sformatf("faulty window %0d (kind %0d) solved during identification",
                              seq, kind));
          end else begin
            defence_faulty_unsolved++;
            defence_kind_caught[kind]++;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Updates against the windows they came from
  // ---------------------------------------------------------------------------
  result_t result_delay[UPDATE_LATENCY];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (result_delay[index]) result_delay[index] <= '0;
    end else begin
      result_t origin;
      origin = result_delay[UPDATE_LATENCY-1];
      if (ctrl_event.update) begin
        defence_updates++;
        if (origin.valid && !origin.jacobian && defence_kind[int'(origin.tag.seq)] != FAULT_NONE)
          error($sformatf("update from window %0d, injected with fault kind %0d (%s)",
                          origin.tag.seq, defence_kind[int'(origin.tag.seq)],
                          defence_note[int'(origin.tag.seq)]));
      end
      for (int index = UPDATE_LATENCY - 1; index > 0; index--)
        result_delay[index] <= result_delay[index-1];
      result_delay[0] <= solver_result;
    end
  end

  // ---------------------------------------------------------------------------
  // Codes and residuals across the outcome of every faulty window
  // ---------------------------------------------------------------------------
  typedef struct {
    int            seq;
    int            elem;
    longint        due;
    bank_status_t  bank;
    bit            disturbed;
  } compare_t;

  compare_t compares[$];

  function automatic bit bank_moved(input bank_status_t earlier, input bank_status_t later);
    return earlier.code_i != later.code_i || earlier.code_q != later.code_q ||
           earlier.res_i != later.res_i || earlier.res_q != later.res_q;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compares.delete();
    end else begin
      int outcome_seq;
      int outcome_elem;
      bit outcome;

      // Events that move a bank for another reason
      foreach (compares[index]) begin
        int elem;
        elem = compares[index].elem;
        if (solver_result.valid && int'(solver_result.tag.elem) == elem)
          compares[index].disturbed = 1'b1;
        if (seq_ctrl_enable[elem] || seq_ctrl_ident_start[elem] || seq_ctrl_abandon[elem] ||
            ctrl_seq_rollback[elem] || ctrl_seq_park[elem])
          compares[index].disturbed = 1'b1;
      end

      while (compares.size() != 0 && compares[0].due <= edge_count) begin
        compare_t item;
        item = compares.pop_front();
        if (item.disturbed) begin
          defence_compare_skips++;
        end else begin
          defence_compares++;
          if (bank_moved(item.bank, ctrl_bank_status[item.elem])) begin
            defence_changed[item.seq] = 1'b1;
            error($sformatf("faulty window %0d (kind %0d) moved element %0d from %0d %0d res %0d %0d to %0d %0d res %0d %0d",
                            item.seq, defence_kind[item.seq], item.elem, item.bank.code_i,
                            item.bank.code_q, item.bank.res_i, item.bank.res_q,
                            ctrl_bank_status[item.elem].code_i,
                            ctrl_bank_status[item.elem].code_q,
                            ctrl_bank_status[item.elem].res_i,
                            ctrl_bank_status[item.elem].res_q));
          end
        end
      end

      // A rejecting verdict or a solver result ends a window
      outcome = 1'b0;
      if (qual_verdict.valid && !qual_verdict.accept) begin
        outcome      = 1'b1;
        outcome_seq  = int'(qual_verdict.tag.seq);
        outcome_elem = int'(qual_verdict.tag.elem);
      end
      if (solver_result.valid && !solver_result.jacobian) begin
        outcome      = 1'b1;
        outcome_seq  = int'(solver_result.tag.seq);
        outcome_elem = int'(solver_result.tag.elem);
      end
      if (outcome && defence_kind[outcome_seq] != FAULT_NONE && outcome_elem < NUM_ELEMENTS) begin
        compare_t item;
        item.seq       = outcome_seq;
        item.elem      = outcome_elem;
        item.due       = edge_count + COMPARE_DELAY;
        item.bank    = ctrl_bank_status[outcome_elem];
        item.disturbed = 1'b0;

        // An update in flight from an earlier result lands inside the interval
        for (int index = 0; index < UPDATE_LATENCY; index++)
          if (result_delay[index].valid && int'(result_delay[index].tag.elem) == outcome_elem)
            item.disturbed = 1'b1;
        compares.push_back(item);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Event counters against outcomes
  // ---------------------------------------------------------------------------
  int  tally_pending[TALLIES];
  int  tally_age    [TALLIES];
  bit  tally_excess [TALLIES];
  bit  tally_late   [TALLIES];
  logic [EVENT_CNT_W-1:0] tally_last[TALLIES];

  function automatic logic [EVENT_CNT_W-1:0] tally_value(input int tally);
    if (tally < TALLY_STATUS) return cause_count[tally];
    if (tally < TALLY_OUTCOMES) return status_count[tally-TALLY_STATUS];
    if (tally == TALLY_OUTCOMES) return event_count[CNT_OUTCOMES];
    if (tally == TALLY_RESEEDS) return event_count[CNT_RESEEDS];
    return event_count[CNT_WINDOWS];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (tally_pending[tally]) begin
        tally_pending[tally] = 0;
        tally_age[tally]     = 0;
        tally_excess[tally]  = 1'b0;
        tally_late[tally]    = 1'b0;
        tally_last[tally]    = '0;
      end
    end else begin
      bit cleared;

      // A counter that went down was cleared, and nothing in flight is owed
      cleared = 1'b0;
      for (int tally = 1; tally < TALLIES; tally++)
        if (tally_value(tally) < tally_last[tally]) cleared = 1'b1;

      for (int tally = 1; tally < TALLIES; tally++) begin
        int step;
        step = int'(tally_value(tally) - tally_last[tally]);
        tally_last[tally] = tally_value(tally);
        if (cleared) begin
          tally_pending[tally] = 0;
          step = 0;
        end
        tally_excess[tally] = step > tally_pending[tally];
        tally_pending[tally] -= step;
        if (tally_pending[tally] < 0) tally_pending[tally] = 0;
      end

      if (qual_verdict.valid) begin
        tally_pending[TALLY_OUTCOMES]++;
        if (!qual_verdict.accept) tally_pending[int'(qual_verdict.cause)]++;
      end
      if (solver_result.valid) begin
        if (int'(solver_result.status) < STATUS_COUNTERS)
          tally_pending[TALLY_STATUS+int'(solver_result.status)]++;
        else
          error($sformatf("solver status %0d has no counter", solver_result.status));
      end
      if (fe_bus.pair && fe_bus.first) tally_pending[TALLY_WINDOWS]++;
      if (solver_result.valid && !solver_result.jacobian && solver_result.reseed)
        tally_pending[TALLY_RESEEDS]++;

      for (int tally = 1; tally < TALLIES; tally++) begin
        tally_age[tally] = tally_pending[tally] == 0 ? 0 : tally_age[tally] + 1;
        tally_late[tally] = tally_age[tally] > COUNT_LAG;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // result_delay holds the solver result of 22 cycles before
  update_from_solved_window :
  assert property (ctrl_event.update |->
                   result_delay[UPDATE_LATENCY-1].valid &&
                   !result_delay[UPDATE_LATENCY-1].jacobian &&
                   result_delay[UPDATE_LATENCY-1].status == RES_OK &&
                   !result_delay[UPDATE_LATENCY-1].seeding)
  else error("controller update without a RES_OK window result out of seeding 16 cycles before");

  abort_has_verdict :
  assert property (fe_bus.abort |-> ##ABORT_VERDICT
                   (qual_verdict.valid && qual_verdict.tag.seq == $past(fe_bus.tag.seq, ABORT_VERDICT)))
  else error("aborted window without its verdict 8 cycles later");

  close_has_verdict :
  assert property (fe_bus.pair && fe_bus.last |-> ##[CLOSE_VERDICT:TAIL_VERDICT] qual_verdict.valid)
  else error("closed window without a verdict");

  accept_has_one_result :
  assert property (qual_verdict.valid && qual_verdict.accept |-> ##[1:1024] solver_result.valid &&
                   !solver_result.jacobian)
  else error("accepted window without a solver result");

  for (genvar tally = 1; tally < TALLIES; tally++) begin : g_tally
    counted_once :
    assert property (!tally_excess[tally])
    else error($sformatf("counter %0d rose without an outcome of its own", tally));

    counted_in_time :
    assert property (!tally_late[tally])
    else error($sformatf("outcome not counted in counter %0d within %0d cycles", tally, COUNT_LAG));
  end

  // ---------------------------------------------------------------------------
  // End of run
  // ---------------------------------------------------------------------------
  final begin
    if (open_seqs.size() > 1)
      $display("defence checker: %0d windows open or waiting at the end", open_seqs.size());
  end

endmodule

bind nsd_core nsd_defence_checker #(
    .NUM_ELEMENTS(NUM_ELEMENTS)
) u_defence_checker (
    .clk                 (clk),
    .rst_n               (rst_n_sync),
    .fe_bus              (fe_bus),
    .qual_verdict        (qual_verdict),
    .solver_result       (solver_result),
    .ctrl_event          (ctrl_event),
    .seq_ctrl_mode       (seq_ctrl_mode),
    .seq_ctrl_enable     (seq_ctrl_enable),
    .seq_ctrl_ident_start(seq_ctrl_ident_start),
    .seq_ctrl_abandon    (seq_ctrl_abandon),
    .ctrl_seq_rollback   (ctrl_seq_rollback),
    .ctrl_seq_park       (ctrl_seq_park),
    .ctrl_bank_status    (ctrl_bank_status),
    .event_count         (u_regs.u_events.event_count_q),
    .cause_count         (u_regs.u_events.cause_count_q),
    .status_count        (u_regs.u_events.status_count_q)
);
