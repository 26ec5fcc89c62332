// =============================================================================
// nsd_qualifier_sva.sv
// Bound assertions of the window qualifier
// =============================================================================

module nsd_qualifier_sva
  import nsd_pkg::*;
(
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
    input logic block_job_new
);

  localparam int VERDICT_DELAY = 8;
  localparam int CLOSE_DELAY = 6;
  localparam int LOOK_BLOCK_MAX = 64;
  localparam int LOOK_RESULT_DELAY = 5;
  localparam int PENDING_MAX = 255 + LOOK_BLOCK_MAX + VERDICT_DELAY;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------
  logic                  verdict_seen;
  logic     [ SEQ_W-1:0] verdict_seq_last;
  logic     [      31:0] ends_open;
  win_tag_t              tail_tag_held;
  win_tag_t              tail_tag_now;
  logic     [CAUSES-1:0] lowest_bit;
  logic                  bus_close;

  assign bus_close = fe_bus.pair && fe_bus.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_seen     <= 1'b0;
      verdict_seq_last <= '0;
      ends_open        <= '0;
      tail_tag_held    <= '0;
    end else begin
      if (qual_verdict.valid) begin
        verdict_seen     <= 1'b1;
        verdict_seq_last <= qual_verdict.tag.seq;
      end

      ends_open <= ends_open + 32'(bus_close || fe_bus.abort) - 32'(qual_verdict.valid);

      if (fe_tail.valid && !(inputs_take && !tail_held_valid)) begin
        tail_tag_held <= fe_tail.tag;
      end
    end
  end

  assign tail_tag_now = tail_held_valid ? tail_tag_held : fe_tail.tag;
  assign lowest_bit   = qual_verdict.cause_mask & (~qual_verdict.cause_mask + CAUSES'(1'b1));

  // ---------------------------------------------------------------------------
  // Verdict contents
  // ---------------------------------------------------------------------------
  // Verdicts follow the sequence numbers of the windows without a gap.
  assert property (qual_verdict.valid && verdict_seen
                   |-> qual_verdict.tag.seq == verdict_seq_last + SEQ_W'(1'b1));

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

  // A closed window without tail is waiting, so the next window end must not
  // reach the join until its tail has come.
  assert property (end_join_valid |-> !pending_valid);

  assert property (fe_tail.valid && tail_held_valid |-> inputs_take);

  assert property (inputs_take |-> tail_tag_now == (pending_valid ? pending_tag : end_join_tag));

  assert property (end_join_valid && end_join_closed |-> seg_win_valid);

  assert property (seg_win_valid |-> end_join_valid && end_join_closed);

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
  // Inputs
  // ---------------------------------------------------------------------------
  property close_report_p;
    win_tag_t tag;
    (bus_close,
    tag = fe_bus.tag
    ) |-> ##CLOSE_DELAY corr_close.valid && corr_close.tag == tag;
  endproperty

  assert property (close_report_p);

  assert property (corr_close.valid |-> $past(bus_close, CLOSE_DELAY));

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

endmodule

bind nsd_qualifier nsd_qualifier_sva u_qualifier_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg            (cfg),
    .fe_bus         (fe_bus),
    .fe_tail        (fe_tail),
    .corr_close     (corr_close),
    .qual_verdict   (qual_verdict),
    .qual_stats     (qual_stats),
    .qual_seq_busy  (qual_seq_busy),
    .end_join_valid (end_join.valid),
    .end_join_closed(end_join.closed),
    .end_join_tag   (end_join.tag),
    .pending_valid  (pending.valid),
    .pending_tag    (pending.tag),
    .tail_held_valid(tail_held.valid),
    .inputs_take    (inputs_take),
    .seg_win_valid  (seg_win_valid),
    .closed_count   (u_hist.closed_count),
    .look_in_valid  (look_in.valid),
    .look_held_valid(look_held.valid),
    .look_start     (u_block.pair_q1 && u_block.last_q1),
    .look_active    (u_block.look_active),
    .look_end       (u_block.look_end),
    .look_job_log   (u_block.look_job_log),
    .look_job_valid (u_block.look_job_valid),
    .block_job_valid(u_block.block_job_valid),
    .block_job_new  (u_block.pair_q1 && u_block.block_end_q1)
);
