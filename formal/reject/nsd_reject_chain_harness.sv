// =============================================================================
// nsd_reject_chain_harness.sv
// Proof harness for rejected windows through qualifier, engine and solver
// =============================================================================

module nsd_reject_chain_harness
  import nsd_pkg::*;
#(
    parameter int LOG2N_LOW      = LOG2N_MIN_SMALL,
    parameter bit DOWNSTREAM     = 1'b0,
    parameter bit COVER_OVERTAKE = 1'b0
) (
    input logic clk,

    input cfg_t                         cfg,
    input sample_bus_t                  fe_bus,
    input tail_event_t                  fe_tail,
    input logic        [HIST_BIN_W-1:0] regs_qual_hist_addr,
    input jac_req_t                     ctrl_jac_req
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

  nsd_corr #(
      .LOG2N_LOW(LOG2N_LOW)
  ) u_corr (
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
  // A window's phi scale is set at the entry just past its scale block, so
  // its tag may change there and nowhere else.
  localparam int BLOCK_PAIRS = 1 << ((LOG2N_LOW - 3 < 6) ? LOG2N_LOW - 3 : 6);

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
        if (count_q == COUNT_W'(BLOCK_PAIRS)) tag_q <= fe_bus.tag;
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
      // One entry kind per cycle. In-service pairs outside a window feed the
      // look-ahead block.
      if (!fe_bus.pair && !fe_bus.abort) begin
        assume (!fe_bus.first && !fe_bus.last && !fe_bus.clip && fe_bus.rail_hit == '0);
        assume (fe_bus.abort_cause == CAUSE_NONE && fe_bus.tag == '0);
      end
      if (fe_bus.pair) begin
        assume (fe_bus.service && !fe_bus.abort && fe_bus.abort_cause == CAUSE_NONE);
      end
      if (fe_bus.abort) begin
        assume (!fe_bus.first && !fe_bus.last);
        assume ((fe_bus.abort_cause == CAUSE_ABORT && !fe_bus.service)
                || (fe_bus.abort_cause == CAUSE_HALT && fe_bus.service));
      end
      assume (fe_bus.clip == |fe_bus.rail_hit);

      // Open, take, close and abort
      if (fe_bus.pair && fe_bus.first) begin
        assume (!open_q);
        assume (!fe_bus.last);
        assume (fe_bus.tag.seq == next_seq_q);
        assume (fe_bus.tag.log2n == LOG2N_W'(LOG2N_LOW));
      end
      if ((fe_bus.pair && !fe_bus.first) || fe_bus.abort) begin
        assume (open_q);
        assume (fe_bus.tag.seq == tag_q.seq && fe_bus.tag.elem == tag_q.elem && fe_bus.tag.log2n == tag_q.log2n);
        if (count_q != COUNT_W'(BLOCK_PAIRS)) begin
          assume (fe_bus.tag.phi_shift == tag_q.phi_shift);
        end
      end
      if (fe_bus.pair && !fe_bus.first) begin
        assume (fe_bus.last == (count_q == last_count));
      end
      // Every slot of an open window is a pair or its abort. The engine takes
      // the window's tag from the entry one scale block after the first pair.
      if (open_q) begin
        assume (fe_bus.pair || fe_bus.abort);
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
      // A guard ends on an out-of-service slot or a halt, so it ends no
      // later than the next close or abort
      if (fe_tail.valid && !fe_tail.halt) begin
        assume (fe_tail.ok == fe_bus.service);
      end
      if (tail_run_q && (!fe_bus.service || fe_bus.abort || (fe_bus.pair && fe_bus.last))) begin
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
  // Hand-off contract
  // ---------------------------------------------------------------------------
  // A verdict is for the next window in order, or it is the abort or halt
  // reject of a later window while exactly one earlier closed window waits
  // at the qualifier's join, whose verdict then follows. A snapshot is
  // captured before its own verdict, and a held snapshot stays until the
  // solver releases it. The upstream tasks check these on the qualifier and
  // the engine with the solver free, and the downstream task assumes them
  // with the qualifier and the engine free.
  localparam logic [SEQ_W-1:0] AHEAD_MAX = SEQ_W'(1) << (SEQ_W - 1);

  logic [SEQ_W-1:0] verdict_seq_q;
  logic             wait_valid_q;
  logic [SEQ_W-1:0] wait_seq_q;
  logic [SEQ_W-1:0] last_seq_q;
  logic             snap_valid_q;
  logic             release_q;
  win_tag_t         snap_tag_q;
  logic [SEQ_W-1:0] oldest_seq;
  logic [SEQ_W-1:0] wait_distance;
  logic [SEQ_W-1:0] capture_distance;
  logic             capture;
  logic             verdict_end_reject;
  logic [SEQ_W-1:0] pass_seq;
  logic             verdict_next;
  logic             verdict_pass;
  logic             verdict_fill;
  logic             verdict_in_order;
  logic             capture_ahead;
  logic             snap_held;

  assign verdict_end_reject = !qual_verdict.accept
                              && (qual_verdict.cause == CAUSE_ABORT || qual_verdict.cause == CAUSE_HALT);

  // A window passes the waiting one only while their numbers stay less than
  // half the sequence range apart, so that every comparison below is exact.
  assign pass_seq     = wait_valid_q ? verdict_seq_q : SEQ_W'(verdict_seq_q + 1'b1);
  assign verdict_next = !wait_valid_q && qual_verdict.tag.seq == verdict_seq_q;
  assign verdict_pass = verdict_end_reject && qual_verdict.tag.seq == pass_seq
                        && (!wait_valid_q || SEQ_W'(pass_seq - wait_seq_q) < AHEAD_MAX);
  assign verdict_fill = wait_valid_q && qual_verdict.tag.seq == wait_seq_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      verdict_seq_q <= '0;
      wait_valid_q  <= 1'b0;
      wait_seq_q    <= '0;
      last_seq_q    <= '1;
      snap_valid_q  <= 1'b0;
      release_q     <= 1'b0;
      snap_tag_q    <= '0;
    end else begin
      if (qual_verdict.valid) begin
        last_seq_q <= qual_verdict.tag.seq;
        if (verdict_fill) begin
          wait_valid_q <= 1'b0;
        end else if (verdict_next) begin
          verdict_seq_q <= verdict_seq_q + 1'b1;
        end else if (verdict_pass) begin
          verdict_seq_q <= pass_seq + 1'b1;
          if (!wait_valid_q) begin
            wait_valid_q <= 1'b1;
            wait_seq_q   <= verdict_seq_q;
          end
        end
      end
      snap_valid_q <= corr_snap_valid;
      release_q    <= solver_corr_release;
      snap_tag_q   <= corr_snap.tag;
    end
  end

  // Sequence numbers count from the oldest window without a verdict. The
  // windows that passed the waiting one lie below wait_distance.
  assign oldest_seq       = wait_valid_q ? wait_seq_q : verdict_seq_q;
  assign wait_distance    = SEQ_W'(verdict_seq_q - oldest_seq);
  assign capture_distance = SEQ_W'(corr_snap.tag.seq - oldest_seq);

  assign capture          = corr_snap_valid && (!snap_valid_q || release_q);
  assign verdict_in_order = !qual_verdict.valid || verdict_next || verdict_pass || verdict_fill;
  assign capture_ahead    = !capture || (capture_distance < AHEAD_MAX
                                          && (capture_distance == '0 || capture_distance >= wait_distance));
  assign snap_held        = !(snap_valid_q && !release_q) || (corr_snap_valid && corr_snap.tag == snap_tag_q);

  always_comb begin
    if (rst_n) begin
      if (DOWNSTREAM) begin
        assume (verdict_in_order);
        assume (capture_ahead);
        assume (snap_held);
      end else begin
        assert (verdict_in_order);
        assert (capture_ahead);
        assert (snap_held);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Own verdict of the held snapshot
  // ---------------------------------------------------------------------------
  // The first verdict that carries the snapshot's sequence number after its
  // capture is its own, because the contract keeps the numbers of the other
  // verdicts before it less than half the sequence range away.
  logic own_verdict;
  logic own_seen_q;
  logic own_accept_q;
  logic own_seen;
  logic own_accept;
  logic own_before;
  logic solve_ok_q;

  assign own_verdict = qual_verdict.valid && qual_verdict.tag.seq == corr_snap.tag.seq;
  assign own_seen    = capture ? own_verdict : (own_seen_q || own_verdict);
  assign own_accept  = (capture || !own_seen_q) ? qual_verdict.accept : own_accept_q;

  // A verdict reaches the solver's join one cycle after it is issued
  assign own_before  = !capture && own_seen_q && own_accept_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      own_seen_q   <= 1'b0;
      own_accept_q <= 1'b0;
    end else begin
      own_seen_q   <= own_seen;
      own_accept_q <= own_accept;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic window_result;

  assign window_result = solver_result.valid && !solver_result.jacobian;

  if (DOWNSTREAM) begin : g_downstream
    // A window solve starts only on a held snapshot whose own verdict was an
    // accept, and every window result comes from such a start.
    always @(posedge clk) begin
      if (!rst_n) begin
        solve_ok_q <= 1'b1;
      end else if (u_solver.start_window) begin
        solve_ok_q <= corr_snap_valid && own_before;
      end
    end

    always_comb begin
      if (rst_n) begin
        if (u_solver.start_window) begin
          assert (corr_snap_valid && own_before);
        end
        if (window_result) begin
          assert (solve_ok_q);
        end
      end
    end

    // Invariants for the induction. While the join sees the held snapshot,
    // its pending verdict is the snapshot's own verdict once that has come.
    // A pending verdict older than the latest is an accept that waits for
    // the solver on its own snapshot while later verdicts are discarded.
    logic             pending_valid;
    logic             pending_accept;
    logic [SEQ_W-1:0] pending_seq;
    logic             pending_latest;
    logic             snap_seen;
    logic             pending_match;

    assign pending_valid  = u_solver.u_join.pending_valid_q;
    assign pending_accept = u_solver.u_join.pending_accept_q;
    assign pending_seq    = u_solver.u_join.pending_seq_q;
    assign pending_latest = pending_seq == last_seq_q;
    assign snap_seen      = corr_snap_valid && !capture && !u_solver.u_join.release_q && !u_solver.snap_in_use;
    assign pending_match  = pending_valid && pending_seq == corr_snap.tag.seq;

    // The latest verdict lies less than half the sequence range below the
    // next window in order, and while a window waits it is the latest pass.
    logic [SEQ_W-1:0] latest_distance;

    assign latest_distance = SEQ_W'(verdict_seq_q - last_seq_q);

    always_comb begin
      if (rst_n) begin
        if (wait_valid_q) begin
          assert (latest_distance == SEQ_W'(1) && wait_distance >= SEQ_W'(2) && wait_distance <= AHEAD_MAX);
        end else begin
          assert (latest_distance != '0 && latest_distance <= AHEAD_MAX);
        end
        assert (u_solver.jacobian_q || solve_ok_q);
        if (snap_seen && pending_match) begin
          assert (own_seen_q && own_accept_q == pending_accept);
        end
        if (snap_seen && own_seen_q) begin
          assert (pending_match);
        end
        if (own_seen_q && !own_accept_q && corr_snap_valid && !capture) begin
          assert (u_solver.u_join.release_q || (pending_match && !pending_accept));
        end
        if (pending_valid && !pending_latest) begin
          assert (pending_accept && snap_seen && pending_match && snap_valid_q && !release_q);
        end
      end
    end
  end else begin : g_upstream
    assign solve_ok_q = 1'b1;
  end

  // Reachability of a window result, or of an overtaken window's verdict
  if (COVER_OVERTAKE) begin : g_cover_overtake
    logic pass_seen_q;

    always @(posedge clk) begin
      if (!rst_n) begin
        pass_seen_q <= 1'b0;
      end else if (qual_verdict.valid && verdict_pass) begin
        pass_seen_q <= 1'b1;
      end
    end

    always_comb begin
      if (rst_n) begin
        cover (pass_seen_q && qual_verdict.valid && verdict_fill);
      end
    end
  end else begin : g_cover_result
    always_comb begin
      if (rst_n) begin
        cover (window_result);
      end
    end
  end

endmodule
