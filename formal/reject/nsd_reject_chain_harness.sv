// =============================================================================
// nsd_reject_chain_harness.sv
// Proof harness for rejected windows through qualifier, engine and solver
// =============================================================================

module nsd_reject_chain_harness
  import nsd_pkg::*;
#(
    parameter int LOG2N_LOW = LOG2N_MIN_SMALL
) (
    input logic clk,

    input cfg_t                         cfg,
    input sample_bus_t                  fe_bus,
    input tail_event_t                  fe_tail,
    input logic        [HIST_BIN_W-1:0] regs_qual_hist_addr,
    input jac_req_t                     ctrl_jac_req,
    input logic        [     SEQ_W-1:0] watch_seq
);

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  logic started = 1'b0;
  logic rst_n;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // ---------------------------------------------------------------------------
  // Qualifier, correlation engine and solver
  // ---------------------------------------------------------------------------
  corr_close_t               corr_close;
  logic                      corr_snap_valid;
  snapshot_t                 corr_snap;
  logic                      corr_seq_busy;
  logic                      solver_corr_release;
  logic                      solver_jac_ready;
  result_t                   solver_result;
  logic                      solver_busy;
  verdict_t                  qual_verdict;
  qual_stats_t               qual_stats;
  logic                      qual_seq_busy;
  logic        [COUNT_W-1:0] qual_regs_hist_data;

  nsd_qualifier u_qualifier (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .fe_bus             (fe_bus),
      .fe_tail            (fe_tail),
      .corr_close         (corr_close),
      .regs_qual_hist_addr(regs_qual_hist_addr),
      .qual_regs_hist_data(qual_regs_hist_data),
      .qual_verdict       (qual_verdict),
      .qual_stats         (qual_stats),
      .qual_seq_busy      (qual_seq_busy)
  );

  nsd_corr u_corr (
      .clk                (clk),
      .rst_n              (rst_n),
      .fe_bus             (fe_bus),
      .corr_close         (corr_close),
      .corr_snap_valid    (corr_snap_valid),
      .corr_snap          (corr_snap),
      .solver_corr_release(solver_corr_release),
      .corr_seq_busy      (corr_seq_busy)
  );

  nsd_solver u_solver (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .qual_verdict       (qual_verdict),
      .corr_snap_valid    (corr_snap_valid),
      .corr_snap          (corr_snap),
      .solver_corr_release(solver_corr_release),
      .ctrl_jac_req       (ctrl_jac_req),
      .solver_jac_ready   (solver_jac_ready),
      .solver_result      (solver_result),
      .solver_busy        (solver_busy)
  );

  // ---------------------------------------------------------------------------
  // Front end framing rules
  // ---------------------------------------------------------------------------
  logic                   open_q;
  logic     [COUNT_W-1:0] count_q;
  win_tag_t               tag_q;
  logic     [  SEQ_W-1:0] next_seq_q;
  logic                   tail_run_q;
  win_tag_t               tail_tag_q;
  logic     [COUNT_W-1:0] last_count;

  assign last_count = (COUNT_W'(1) << tag_q.log2n) - 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_q     <= 1'b0;
      count_q    <= '0;
      tag_q      <= '0;
      next_seq_q <= '0;
      tail_run_q <= 1'b0;
      tail_tag_q <= '0;
    end else begin
      if (fe_bus.pair && fe_bus.first) begin
        open_q     <= 1'b1;
        count_q    <= COUNT_W'(1);
        tag_q      <= fe_bus.tag;
        next_seq_q <= next_seq_q + 1'b1;
      end else if (fe_bus.pair && fe_bus.last) begin
        open_q <= 1'b0;
      end else if (fe_bus.pair) begin
        count_q <= count_q + 1'b1;
      end else if (fe_bus.abort) begin
        open_q <= 1'b0;
      end

      if (fe_bus.pair && fe_bus.last) begin
        tail_run_q <= tail_run_q || !fe_tail.valid;
        tail_tag_q <= fe_bus.tag;
      end else if (fe_tail.valid) begin
        tail_run_q <= 1'b0;
      end
    end
  end

  always_comb begin
    if (!rst_n) begin
      assume (fe_bus == '0);
      assume (fe_tail == '0);
    end else begin
      // One entry kind per cycle
      if (!fe_bus.pair && !fe_bus.abort) begin
        assume (fe_bus == '0);
      end
      if (fe_bus.pair) begin
        assume (!fe_bus.abort && fe_bus.abort_cause == CAUSE_NONE);
      end
      if (fe_bus.abort) begin
        assume (!fe_bus.first && !fe_bus.last);
        assume (fe_bus.abort_cause == CAUSE_ABORT || fe_bus.abort_cause == CAUSE_HALT);
      end
      assume (fe_bus.clip == |fe_bus.rail_hit);

      // Open, take, close and abort
      if (fe_bus.pair && fe_bus.first) begin
        assume (!open_q);
        assume (!fe_bus.last);
        assume (fe_bus.tag.seq == next_seq_q);
        assume (fe_bus.tag.log2n == LOG2N_W'(LOG2N_LOW));
      end
      if (fe_bus.pair && !fe_bus.first) begin
        assume (open_q && fe_bus.tag == tag_q);
        assume (fe_bus.last == (count_q == last_count));
      end
      if (fe_bus.abort) begin
        assume (open_q && fe_bus.tag == tag_q);
      end

      // Tail events, one per closed window and in order
      if (fe_tail.valid) begin
        assume (!(fe_tail.ok && fe_tail.halt));
        if (tail_run_q) begin
          assume (fe_tail.tag == tail_tag_q);
        end else begin
          assume (fe_bus.pair && fe_bus.last && fe_tail.tag == fe_bus.tag);
        end
      end else begin
        assume (fe_tail == '0);
      end
      if (tail_run_q && fe_bus.pair && fe_bus.last) begin
        assume (fe_tail.valid);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Jacobian request handshake
  // ---------------------------------------------------------------------------
  jac_req_t jac_req_prev;
  logic     jac_wait_prev;

  always @(posedge clk) begin
    jac_req_prev  <= ctrl_jac_req;
    jac_wait_prev <= rst_n && ctrl_jac_req.valid && !solver_jac_ready;
  end

  always_comb begin
    if (!rst_n) begin
      assume (!ctrl_jac_req.valid);
    end else if (jac_wait_prev) begin
      assume (ctrl_jac_req == jac_req_prev);
    end
  end

  // ---------------------------------------------------------------------------
  // Verdict of the watched sequence number
  // ---------------------------------------------------------------------------
  logic [SEQ_W-1:0] watch_prev;
  logic             watch_seen;
  logic             watch_accept;

  always @(posedge clk) begin
    watch_prev <= watch_seq;
    if (!rst_n) begin
      watch_seen   <= 1'b0;
      watch_accept <= 1'b0;
    end else if (qual_verdict.valid && qual_verdict.tag.seq == watch_seq) begin
      watch_seen   <= 1'b1;
      watch_accept <= qual_verdict.accept;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (watch_seq == watch_prev);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic window_result;

  assign window_result = solver_result.valid && !solver_result.jacobian
                      && solver_result.tag.seq == watch_seq;

  always_comb begin
    if (rst_n && window_result) begin
      // Any window result, solved or not, comes from an accepted window
      assert (watch_seen && watch_accept);
    end
  end

  // Overrun and result reachability
  always_comb begin
    if (rst_n) begin
      cover (corr_close.valid && corr_close.overrun);
      cover (window_result);
    end
  end

endmodule
