// =============================================================================
// nsd_solver_join.sv
// Verdict and snapshot join, job arbitration
// =============================================================================

module nsd_solver_join
  import nsd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             verdict_valid,
    input logic             verdict_accept,
    input logic             verdict_block_step,
    input logic [SEQ_W-1:0] verdict_seq,
    input logic             snap_valid,
    input logic [SEQ_W-1:0] snap_seq,
    input logic             snap_in_use,
    input logic             snap_done,
    input logic             solver_idle,
    input logic             job_valid,

    output logic join_start_window,
    output logic join_start_job,
    output logic join_release,
    output logic join_accept_pending,
    output logic join_block_step
);

  logic             pending_valid_q;
  logic             pending_accept_q;
  logic             pending_block_step_q;
  logic [SEQ_W-1:0] pending_seq_q;
  logic             release_q;
  logic             job_turn_q;

  // ---------------------------------------------------------------------------
  // Match
  // ---------------------------------------------------------------------------
  logic             snap_seen;
  logic             match;
  logic             accept_ready;
  logic             reject_ready;
  logic             job_first;
  logic             discard;
  logic             stale;

  assign snap_seen         = snap_valid && !release_q && !snap_in_use;
  assign match             = pending_valid_q && snap_seen && (snap_seq == pending_seq_q);
  assign accept_ready      = match && pending_accept_q;
  assign reject_ready      = match && !pending_accept_q;

  // A job requested before the last window solve started goes ahead of the
  // next accept, so back-to-back accepts in a reduced build cannot starve it.
  assign job_first         = job_valid && (job_turn_q || !accept_ready);
  assign join_start_job    = solver_idle && job_first;
  assign join_start_window = solver_idle && accept_ready && !job_first;
  assign discard           = verdict_valid && accept_ready && !join_start_window;
  assign stale             = pending_valid_q && snap_seen && !match;

  // ---------------------------------------------------------------------------
  // Pending verdict
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q      <= 1'b0;
      pending_accept_q     <= 1'b0;
      pending_block_step_q <= 1'b0;
      pending_seq_q        <= '0;
    end else if (verdict_valid && !discard) begin
      pending_valid_q      <= 1'b1;
      pending_accept_q     <= verdict_accept;
      pending_block_step_q <= verdict_block_step;
      pending_seq_q        <= verdict_seq;
    end else if (join_start_window || reject_ready || stale) begin
      pending_valid_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Release and job turn
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q  <= 1'b0;
      job_turn_q <= 1'b0;
    end else begin
      release_q <= reject_ready || snap_done;
      if (join_start_job) begin
        job_turn_q <= 1'b0;
      end else if (join_start_window && job_valid) begin
        job_turn_q <= 1'b1;
      end
    end
  end

  assign join_release        = release_q;
  assign join_accept_pending = pending_valid_q && pending_accept_q;
  assign join_block_step     = pending_block_step_q;

endmodule
