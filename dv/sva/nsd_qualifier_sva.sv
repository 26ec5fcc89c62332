// =============================================================================
// nsd_qualifier_sva.sv
// Bound assertions of the window qualifier
// =============================================================================

module nsd_qualifier_sva
  import nsd_pkg::*;
#(
    parameter int LOG2N_LOW = LOG2N_MIN
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    input sample_bus_t fe_bus,
    input tail_event_t fe_tail,
    input corr_close_t corr_close,

    input verdict_t    qual_verdict,
    input qual_stats_t qual_stats,
    input logic        qual_seq_busy,

    input logic                                  end_join_valid,
    input logic                                  end_join_closed,
    input win_tag_t                              end_join_tag,
    input logic                                  pending_valid,
    input win_tag_t                              pending_tag,
    input logic                                  tail_held_valid,
    input logic                                  tail_next_valid,
    input logic                                  inputs_take,
    input logic                                  seg_win_valid,
    input logic     [HIST_BINS-1:0][COUNT_W-1:0] closed_count,

    input logic look_in_valid,
    input logic look_held_valid,
    input logic look_start,
    input logic look_active,
    input logic look_end,
    input logic look_job_log,
    input logic look_job_valid,
    input logic block_job_valid,
    input logic block_job_new,
    input logic span_fail_now,
    input logic span_log_valid,
    input logic block_log_valid
);

  // The correlation engine holds every pair for one scale block ahead of its
  // stages, so a close is reported CORR_LINE + 6 cycles after the last pair.
  localparam int CORR_LINE         = 1 << phi_block_log2(LOG2N_LOW);
  localparam int VERDICT_DELAY     = 8;
  localparam int CLOSE_DELAY       = CORR_LINE + 6;
  localparam int LOOK_BLOCK_MAX    = 64;
  localparam int LOOK_RESULT_DELAY = 5;
  localparam int ABORT_SLIP        = 1;
  localparam int PENDING_MAX       = 255 + LOOK_BLOCK_MAX + VERDICT_DELAY + ABORT_SLIP;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------
  logic     [      31:0] ends_open;
  logic     [CAUSES-1:0] lowest_bit;
  logic                  bus_close;

  assign bus_close = fe_bus.pair && fe_bus.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ends_open <= '0;
    end else begin
      ends_open <= ends_open + 32'(bus_close || fe_bus.abort) - 32'(qual_verdict.valid);
    end
  end

  assign lowest_bit = qual_verdict.cause_mask & (~qual_verdict.cause_mask + CAUSES'(1'b1));

  // ---------------------------------------------------------------------------
  // Verdict contents
  // ---------------------------------------------------------------------------
  assert property (qual_verdict.valid |-> qual_verdict.cause_mask[CAUSE_NONE] == 1'b0);

  assert property (qual_verdict.valid |-> qual_verdict.accept == (qual_verdict.cause_mask == '0));

  assert property (qual_verdict.valid && qual_verdict.accept |-> qual_verdict.cause == CAUSE_NONE);

  assert property (qual_verdict.valid && !qual_verdict.accept
                   |-> lowest_bit == (CAUSES'(1'b1) << qual_verdict.cause));

  // ---------------------------------------------------------------------------
  // One verdict per window end
  // ---------------------------------------------------------------------------
  assert property (qual_verdict.valid |-> ends_open != '0);

  assert property (!qual_seq_busy |-> ends_open == 32'(qual_verdict.valid));

  assert property (qual_verdict.valid |-> $past(qual_seq_busy));

  property abort_verdict_p;
    win_tag_t tag
    ;
    cause_e cause;
    (fe_bus.abort,
    tag = fe_bus.tag
    ,
    cause = fe_bus.abort_cause
    ) |-> ##VERDICT_DELAY qual_verdict.valid && qual_verdict.tag == tag &&
        qual_verdict.cause == cause && qual_verdict.cause_mask == (CAUSES'(1'b1) << cause);
  endproperty

  assert property (abort_verdict_p);

  // While a closed window waits at the join, only the end of an aborted
  // window can reach it.
  assert property (end_join_valid && end_join_closed |-> !pending_valid);

  cover property (end_join_valid && !end_join_closed && pending_valid);

  assert property (end_join_valid && end_join_closed |-> seg_win_valid);

  assert property (seg_win_valid |-> end_join_valid && end_join_closed);

  // ---------------------------------------------------------------------------
  // Tail events
  // ---------------------------------------------------------------------------
  // Every tail event is queued here in arrival order until a verdict takes
  // it. The qualifier must hold exactly as many, never more than two, and
  // give each closed window the tag and flags of the event at the head.
  localparam int TAIL_SLOTS = 4;
  localparam int TAIL_HELD_MAX = 2;

  tail_event_t       tail_slots [TAIL_SLOTS];
  logic        [1:0] tail_read;
  logic        [1:0] tail_write;
  logic        [2:0] tails_held;
  logic              tail_store;
  logic              tail_pop;
  tail_event_t       tail_due;
  win_tag_t          join_tag;

  assign tail_pop   = inputs_take && (tails_held != '0);
  assign tail_store = fe_tail.valid && !(inputs_take && (tails_held == '0));
  assign tail_due   = (tails_held != '0) ? tail_slots[tail_read] : fe_tail;
  assign join_tag   = pending_valid ? pending_tag : end_join_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_read  <= '0;
      tail_write <= '0;
      tails_held <= '0;
    end else begin
      if (tail_store) tail_write <= tail_write + 1'b1;
      if (tail_pop) tail_read <= tail_read + 1'b1;
      tails_held <= tails_held + 3'(tail_store) - 3'(tail_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (tail_store) tail_slots[tail_write] <= fe_tail;
  end

  assert property (tails_held <= 3'(TAIL_HELD_MAX));

  assert property (tails_held == 3'(tail_held_valid) + 3'(tail_next_valid));

  assert property (tail_next_valid |-> tail_held_valid);

  // A tail event that finds the queue full is never written over it.
  assert property (fe_tail.valid && tail_next_valid |-> inputs_take);

  assert property (inputs_take |-> tail_due.valid && tail_due.tag == join_tag);

  // ---------------------------------------------------------------------------
  // Look-ahead and block test
  // ---------------------------------------------------------------------------
  logic [7:0] look_cycles;
  logic [9:0] pending_cycles;
  logic [3:0] looks_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_cycles    <= '0;
      pending_cycles <= '0;
      looks_open     <= '0;
    end else begin
      if (look_start) look_cycles <= '0;
      else if (look_active) look_cycles <= look_cycles + 1'b1;

      if (pending_valid) pending_cycles <= pending_cycles + 1'b1;
      else pending_cycles <= '0;

      looks_open <= looks_open + 4'(look_start) - 4'(look_in_valid);
    end
  end

  // Every look-ahead ends within one block, whatever follows the close.
  assert property (look_active |-> look_cycles < 8'(LOOK_BLOCK_MAX));

  assert property (look_end |-> ##LOOK_RESULT_DELAY look_in_valid);

  assert property (look_in_valid |-> looks_open != '0 && !look_held_valid);

  assert property (looks_open <= 4'd2);

  // A look-ahead result meets its own window at the join.
  assert property (look_in_valid |-> pending_valid || (end_join_valid && end_join_closed));

  assert property (block_job_valid && look_job_valid && look_job_log |-> !block_job_new);

  assert property (pending_cycles < 10'(PENDING_MAX));

  assert property (qual_verdict.valid && qual_verdict.block_step |-> qual_verdict.accept);

  assert property (qual_verdict.valid && !qual_verdict.accept |-> !qual_verdict.block_step);

  // ---------------------------------------------------------------------------
  // Short-fault tests
  // ---------------------------------------------------------------------------
  // Per sequence number: the window closed, the limits that were on at its
  // first pair, its own gap-run result and its phi scale flag.
  localparam int SEQS = 1 << SEQ_W;
  localparam int RUN_W = 14;
  localparam int LEVEL_W = POW_W + LOG2N_MAX;

  // Expected peak-to-mean ratio of |x|^2 by L, 1/16 octave
  localparam int PEAK_TO_MEAN[LOG2N_MAX+1] = '{0, 0, 0, 0, 28, 33, 36, 40, 42, 45, 47, 49, 51, 53,
                                               54, 56, 57};

  // The scale of the window's mean level reaches p + 2
  function automatic bit own_level_low(input longint unsigned sum, input int log2n, input int shift);
    longint unsigned mean;
    int              exponent;
    int              z;
    int              q;

    mean = sum >> log2n;
    exponent = 0;
    while ((mean >> (exponent + 1)) != 0) exponent++;
    z = (mean == 0) ? 0 : 16 * exponent + int'((mean << 4) >> exponent) - 16;
    z += PEAK_TO_MEAN[log2n];
    q = (832 - 3 * z >= 0) ? (832 - 3 * z) / 32 : -((3 * z - 832 + 31) / 32);
    return shift <= 13 && q >= shift + 2;
  endfunction

  logic [   SEQS-1:0] seq_closed;
  logic [   SEQS-1:0] seq_gap_run_on;
  logic [   SEQS-1:0] seq_dc_on;
  logic [   SEQS-1:0] seq_crest_on;
  logic [   SEQS-1:0] seq_level_on;
  logic [   SEQS-1:0] seq_gap_run;
  logic [   SEQS-1:0] seq_phi_low;
  logic [   SEQS-1:0] seq_own_low;
  logic [  LEVEL_W-1:0] level_sum;
  logic [  LEVEL_W-1:0] level_sum_next;
  logic [  RUN_W-1:0] run_limit;
  logic [  RUN_W-1:0] run_length;
  logic               run_hit;
  logic [  RUN_W-1:0] run_next;
  logic               run_hit_next;
  logic [  SEQ_W-1:0] verdict_seq;
  logic [LOG2N_W-1:0] widen_now;
  logic [  POW_W-1:0] gap_floor_held;
  logic [  POW_W-1:0] gap_floor_now;
  logic [  RUN_W-1:0] run_limit_now;

  assign widen_now = (fe_bus.tag.log2n > LOG2N_W'(LOG2N_MIN))
                   ? fe_bus.tag.log2n - LOG2N_W'(LOG2N_MIN) : '0;

  assign gap_floor_now = fe_bus.first ? cfg.gap_floor : gap_floor_held;
  assign run_limit_now = fe_bus.first ? RUN_W'(cfg.gap_run) << (widen_now >> 1) : run_limit;

  assign level_sum_next = (fe_bus.first ? '0 : level_sum) + (fe_bus.clip ? '0 : LEVEL_W'(fe_bus.x_pow));

  // Gap run of the open window, counted from the bus
  always_comb begin
    if (fe_bus.clip || (fe_bus.x_pow >= gap_floor_now)) begin
      run_next = '0;
    end else if (fe_bus.first) begin
      run_next = RUN_W'(1);
    end else begin
      run_next = (run_length == '1) ? run_length : run_length + 1'b1;
    end
    run_hit_next = (!fe_bus.first && run_hit) || ((run_limit_now != '0) && (run_next >= run_limit_now));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_closed     <= '0;
      seq_gap_run_on <= '0;
      seq_dc_on      <= '0;
      seq_crest_on   <= '0;
      seq_level_on   <= '0;
      seq_gap_run    <= '0;
      seq_phi_low    <= '0;
      seq_own_low    <= '0;
      level_sum      <= '0;
      run_limit      <= '0;
      run_length     <= '0;
      run_hit        <= 1'b0;
      gap_floor_held <= '0;
    end else begin
      if (fe_bus.pair) begin
        level_sum  <= level_sum_next;
        run_length <= run_next;
        run_hit    <= run_hit_next;
      end
      if (fe_bus.pair && fe_bus.first) begin
        run_limit <= run_limit_now;
        gap_floor_held <= cfg.gap_floor;
        seq_gap_run_on[fe_bus.tag.seq] <= cfg.gap_run != '0;
        seq_dc_on[fe_bus.tag.seq] <= cfg.dc_limit != '0;
        seq_crest_on[fe_bus.tag.seq]   <= (cfg.crest_min != '0)
                                          && (fe_bus.tag.log2n >= LOG2N_W'(LOG2N_MIN));
        seq_level_on[fe_bus.tag.seq] <= cfg.level_tol != '0;
      end
      if (bus_close) begin
        seq_closed[fe_bus.tag.seq]  <= 1'b1;
        seq_gap_run[fe_bus.tag.seq] <= run_hit_next;
        seq_own_low[fe_bus.tag.seq] <= own_level_low(64'(level_sum_next), int'(fe_bus.tag.log2n),
                                                     int'(fe_bus.tag.phi_shift));
      end else if (fe_bus.abort) begin
        seq_closed[fe_bus.tag.seq] <= 1'b0;
      end
      if (corr_close.valid) begin
        seq_phi_low[corr_close.tag.seq] <= corr_close.phi_low;
      end
    end
  end

  assign verdict_seq = qual_verdict.tag.seq;

  // A test whose limit was 0 when its window opened never fails.
  assert property (qual_verdict.valid && !seq_gap_run_on[verdict_seq]
                   |-> !qual_verdict.cause_mask[CAUSE_GAP_RUN]);
  assert property (qual_verdict.valid && !seq_dc_on[verdict_seq]
                   |-> !qual_verdict.cause_mask[CAUSE_DC]);
  assert property (qual_verdict.valid && !seq_crest_on[verdict_seq]
                   |-> !qual_verdict.cause_mask[CAUSE_CREST]);
  assert property (qual_verdict.valid && !seq_level_on[verdict_seq]
                   |-> !qual_verdict.cause_mask[CAUSE_BLOCK_LEVEL]);

  // The gap run of a closed window matches the run counted on the bus.
  assert property (qual_verdict.valid && seq_closed[verdict_seq]
                   |-> qual_verdict.cause_mask[CAUSE_GAP_RUN] == seq_gap_run[verdict_seq]);

  // The phi scale cause is the close report's flag or the own-level test.
  assert property (qual_verdict.valid && seq_closed[verdict_seq]
                   |-> qual_verdict.cause_mask[CAUSE_PHI_SCALE]
                       == (seq_phi_low[verdict_seq] || seq_own_low[verdict_seq]));
  cover property (qual_verdict.valid && seq_closed[verdict_seq] && seq_own_low[verdict_seq]
                  && !seq_phi_low[verdict_seq]);

  // ---------------------------------------------------------------------------
  // Verdict order
  // ---------------------------------------------------------------------------
  // Verdicts follow the sequence numbers of the windows, except that the
  // verdicts of aborted windows pass the one closed window waiting at the
  // join. The model holds the highest number issued and the one number
  // skipped, and starts from the first window end after reset.
  logic             order_started;
  logic [SEQ_W-1:0] seq_issued;
  logic             skip_valid;
  logic [SEQ_W-1:0] skip_seq;
  logic             order_next;
  logic             order_skip;
  logic             order_fill;

  assign order_next = verdict_seq == seq_issued + SEQ_W'(1'b1);
  assign order_skip = !skip_valid && (verdict_seq == seq_issued + SEQ_W'(2'd2));
  assign order_fill = skip_valid && (verdict_seq == skip_seq);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_started <= 1'b0;
      seq_issued    <= '0;
      skip_valid    <= 1'b0;
      skip_seq      <= '0;
    end else begin
      if (!order_started && (bus_close || fe_bus.abort)) begin
        order_started <= 1'b1;
        seq_issued    <= fe_bus.tag.seq - SEQ_W'(1'b1);
      end

      if (qual_verdict.valid) begin
        if (order_next) begin
          seq_issued <= verdict_seq;
        end else if (order_skip) begin
          seq_issued <= verdict_seq;
          skip_valid <= 1'b1;
          skip_seq   <= seq_issued + SEQ_W'(1'b1);
        end else if (order_fill) begin
          skip_valid <= 1'b0;
        end
      end
    end
  end

  assert property (qual_verdict.valid |-> order_started && (order_next || order_skip || order_fill));

  // Only aborted windows overtake, and only a closed window is passed.
  assert property (qual_verdict.valid && (order_skip || (order_next && skip_valid))
                   |-> !seq_closed[verdict_seq]);

  assert property (qual_verdict.valid && order_fill |-> seq_closed[verdict_seq]);

  cover property (qual_verdict.valid && order_skip);
  cover property (qual_verdict.valid && order_fill);

  // A closed window's verdict comes after its close report.
  logic [SEQS-1:0] seq_reported;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_reported <= '0;
    end else begin
      if (bus_close || fe_bus.abort) seq_reported[fe_bus.tag.seq] <= 1'b0;
      if (corr_close.valid) seq_reported[corr_close.tag.seq] <= 1'b1;
    end
  end

  assert property (qual_verdict.valid && seq_closed[verdict_seq] |-> seq_reported[verdict_seq]);

  // A closed window's verdict follows the cycle that takes its inputs. An
  // aborted window's verdict that holds the output delays that cycle instead.
  logic     due_valid;
  win_tag_t due_tag;
  logic     due_ok;
  logic     due_halt;
  logic     due_now;

  assign due_now = due_valid && qual_verdict.valid && (qual_verdict.tag == due_tag);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_valid <= 1'b0;
      due_tag   <= '0;
      due_ok    <= 1'b0;
      due_halt  <= 1'b0;
    end else if (inputs_take) begin
      due_valid <= 1'b1;
      due_tag   <= join_tag;
      due_ok    <= tail_due.ok;
      due_halt  <= tail_due.halt;
    end else if (due_now) begin
      due_valid <= 1'b0;
    end
  end

  assert property (inputs_take |-> !due_valid || due_now);

  assert property (due_valid |-> due_now);

  assert property (due_now |-> qual_verdict.cause_mask[CAUSE_HALT] == due_halt &&
                               qual_verdict.cause_mask[CAUSE_TAIL] == (!due_ok && !due_halt));


  // ---------------------------------------------------------------------------
  // Inputs
  // ---------------------------------------------------------------------------
  property close_report_p;
    win_tag_t tag;
    (bus_close,
    tag = fe_bus.tag
    ) |-> ##CLOSE_DELAY corr_close.valid && corr_close.tag == tag;
  endproperty

  assert property (close_report_p);

  // Closes of the last CLOSE_DELAY cycles, newest in bit 0
  logic [CLOSE_DELAY-1:0] close_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) close_line <= '0;
    else close_line <= {close_line[CLOSE_DELAY-2:0], bus_close};
  end

  assert property (corr_close.valid |-> close_line[CLOSE_DELAY-1]);

  // ---------------------------------------------------------------------------
  // Statistics and histogram
  // ---------------------------------------------------------------------------
  assert property (seg_win_valid |=> qual_stats.tag == $past(end_join_tag));

  assert property (cfg.tlm_hold |=> $stable(closed_count));

  assert property (!bus_close |-> ##2 $stable(closed_count));

  // ---------------------------------------------------------------------------
  // Known outputs
  // ---------------------------------------------------------------------------
  assert property (!$isunknown(qual_verdict.valid));
  assert property (!$isunknown(qual_seq_busy));
  assert property (qual_verdict.valid |-> !$isunknown(qual_verdict));

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cover property (qual_verdict.valid && qual_verdict.accept);
  cover property (qual_verdict.valid && qual_verdict.cause == CAUSE_GAIN_STEP);
  cover property (qual_verdict.valid && qual_verdict.cause == CAUSE_GAP);
  cover property (qual_verdict.valid && qual_verdict.cause == CAUSE_OVERRUN);
  cover property (qual_verdict.valid && $countones(qual_verdict.cause_mask) > 1);
  cover property (pending_valid && fe_tail.valid);
  cover property (cfg.tlm_hold && fe_bus.pair && fe_bus.last);
  cover property (qual_verdict.valid && qual_verdict.block_step);
  cover property (qual_verdict.valid && qual_verdict.cause == CAUSE_PHI_SAT);
  cover property (look_end && look_job_log);
  cover property (look_end && !look_job_log);
  cover property (block_job_valid && look_job_valid && look_job_log);
  cover property (look_in_valid && pending_valid);
  cover property (span_fail_now);
  cover property (span_log_valid && block_log_valid);
  cover property (qual_verdict.valid && qual_verdict.cause_mask[CAUSE_PHI_SCALE]);
  cover property (qual_verdict.valid && qual_verdict.cause_mask[CAUSE_GAP_RUN]);
  cover property (qual_verdict.valid && qual_verdict.cause_mask[CAUSE_DC]);
  cover property (qual_verdict.valid && qual_verdict.cause_mask[CAUSE_CREST]);
  cover property (qual_verdict.valid && qual_verdict.cause_mask[CAUSE_BLOCK_LEVEL]);
  cover property ((qual_verdict.valid && !seq_closed[verdict_seq]) ##1 (qual_verdict.valid
                  && seq_closed[verdict_seq] && $past(close_line[CLOSE_DELAY-1], 2)));

endmodule

// Bound in the core, where the build's minimum window is known
bind nsd_core nsd_qualifier_sva #(
    .LOG2N_LOW(LOG2N_LOW)
) u_qualifier_sva (
    .clk            (u_qualifier.clk),
    .rst_n          (u_qualifier.rst_n),
    .cfg            (u_qualifier.cfg),
    .fe_bus         (u_qualifier.fe_bus),
    .fe_tail        (u_qualifier.fe_tail),
    .corr_close     (u_qualifier.corr_close),
    .qual_verdict   (u_qualifier.qual_verdict),
    .qual_stats     (u_qualifier.qual_stats),
    .qual_seq_busy  (u_qualifier.qual_seq_busy),
    .end_join_valid (u_qualifier.end_join.valid),
    .end_join_closed(u_qualifier.end_join.closed),
    .end_join_tag   (u_qualifier.end_join.tag),
    .pending_valid  (u_qualifier.pending.valid),
    .pending_tag    (u_qualifier.pending.tag),
    .tail_held_valid(u_qualifier.tail_held.valid),
    .tail_next_valid(u_qualifier.tail_next.valid),
    .inputs_take    (u_qualifier.inputs_take),
    .seg_win_valid  (u_qualifier.seg_win_valid),
    .closed_count   (u_qualifier.u_hist.closed_count),
    .look_in_valid  (u_qualifier.look_in.valid),
    .look_held_valid(u_qualifier.look_held.valid),
    .look_start     (u_qualifier.u_block.pair_q1 && u_qualifier.u_block.last_q1),
    .look_active    (u_qualifier.u_block.look_active),
    .look_end       (u_qualifier.u_block.look_end),
    .look_job_log   (u_qualifier.u_block.look_job_log),
    .look_job_valid (u_qualifier.u_block.look_job_valid),
    .block_job_valid(u_qualifier.u_block.block_job_valid),
    .block_job_new  (u_qualifier.u_block.pair_q1 && u_qualifier.u_block.block_end_q1),
    .span_fail_now  (u_qualifier.u_block.span_fail_now),
    .span_log_valid (u_qualifier.u_block.span_log_valid),
    .block_log_valid(u_qualifier.u_block.log_out_valid && !u_qualifier.u_block.side_out.look)
);
