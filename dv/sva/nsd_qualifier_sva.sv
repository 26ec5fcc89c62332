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
    input logic     [HIST_BINS-1:0][COUNT_W-1:0] closed_count
);

  localparam int VERDICT_DELAY = 8;
  localparam int CLOSE_DELAY = 6;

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
    .closed_count   (u_hist.closed_count)
);
