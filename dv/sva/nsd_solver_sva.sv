// =============================================================================
// nsd_solver_sva.sv
// Bound assertions of the solver
// =============================================================================

module nsd_solver_sva
  import nsd_pkg::*;
#(
    parameter int NUM_ELEMENTS = 1
) (
    input logic clk,
    input logic rst_n,

    // Only the accept flag, the cause mask, the tags and the sequence numbers
    // are checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input verdict_t  qual_verdict,
    input logic      corr_snap_valid,
    input snapshot_t corr_snap,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      solver_corr_release,
    input jac_req_t  ctrl_jac_req,
    input logic      solver_jac_ready,
    input result_t   solver_result,
    input logic      solver_busy,

    input logic [NUM_ELEMENTS-1:0]              ctrl_solver_ref_clear,
    input logic [NUM_ELEMENTS-1:0][RHO2_W-1:0] solver_resid_ref,
    input logic [NUM_ELEMENTS-1:0]              solver_ref_valid,

    input logic             start_window,
    input logic             start_job,
    input logic             join_discard,
    input logic             join_stale,
    input logic             pending_accept,
    input logic [SEQ_W-1:0] pending_seq
);

  // ---------------------------------------------------------------------------
  // Latencies
  // ---------------------------------------------------------------------------
  localparam int AGE_W = 8;
  localparam int SEQS  = 1 << SEQ_W;

  localparam logic [AGE_W-1:0] LAT_OK = 8'd126;
  localparam logic [AGE_W-1:0] LAT_TESTED = 8'd94;
  localparam logic [AGE_W-1:0] LAT_SINGULAR = 8'd39;
  localparam logic [AGE_W-1:0] LAT_ZERO = 8'd4;
  localparam logic [AGE_W-1:0] LAT_JOB = 8'd43;
  localparam logic [AGE_W-1:0] LAT_JOB_ILL = 8'd15;
  localparam logic [AGE_W-1:0] AGE_ONE = 8'd1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Job tracking
  // ---------------------------------------------------------------------------
  logic                  running_q;
  logic                  running_job_q;
  logic     [ AGE_W-1:0] age_q;
  win_tag_t              tag_q;
  logic     [ELEM_W-1:0] elem_q;
  logic     [ SEQ_W-1:0] seq_gap;
  logic                  start_ref_valid_q;
  logic                  ref_valid_at_start;

  localparam logic [ELEM_W-1:0] ELEM_MASK = ELEM_W'(NUM_ELEMENTS - 1);

  always_comb begin
    ref_valid_at_start = 1'b0;
    for (int e = 0; e < NUM_ELEMENTS; e++) begin
      if ((corr_snap.tag.elem & ELEM_MASK) == ELEM_W'(unsigned'(e))) begin
        ref_valid_at_start = solver_ref_valid[e];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q     <= 1'b0;
      running_job_q <= 1'b0;
      age_q         <= '0;
      tag_q         <= '0;
      elem_q        <= '0;
      start_ref_valid_q <= 1'b0;
    end else begin
      if (start_window || start_job) begin
        start_ref_valid_q <= ref_valid_at_start;
        running_q     <= 1'b1;
        running_job_q <= start_job;
        age_q         <= AGE_ONE;
        tag_q         <= corr_snap.tag;
        elem_q        <= ctrl_jac_req.elem;
      end else if (solver_result.valid) begin
        running_q <= 1'b0;
      end else if (running_q && (age_q != '1)) begin
        age_q <= age_q + AGE_ONE;
      end
    end
  end

  assign seq_gap = corr_snap.tag.seq - pending_seq;

  // ---------------------------------------------------------------------------
  // Pulses and handshakes
  // ---------------------------------------------------------------------------
  assert property (solver_result.valid |=> !solver_result.valid)
  else $error("solver result longer than one cycle");

  assert property (solver_corr_release |=> !solver_corr_release)
  else $error("snapshot release longer than one cycle");

  assert property (solver_corr_release |-> corr_snap_valid)
  else $error("release without a snapshot");

  assert property (solver_jac_ready |-> ctrl_jac_req.valid)
  else $error("Jacobian ready without a request");

  assert property (ctrl_jac_req.valid && !solver_jac_ready |=> ctrl_jac_req.valid && $stable(
      ctrl_jac_req
  ))
  else $error("Jacobian request dropped or changed before it was taken");

  // ---------------------------------------------------------------------------
  // One job at a time, one result per start
  // ---------------------------------------------------------------------------
  assert property (start_window || start_job |-> !running_q)
  else $error("solver started while busy");

  assert property (!(start_window && start_job))
  else $error("window solve and job started together");

  assert property (solver_result.valid |-> running_q)
  else $error("result without a start");

  assert property (running_q |-> solver_busy)
  else $error("solver_busy low during a solve");

  assert property (solver_result.valid |-> solver_result.jacobian == running_job_q)
  else $error("result type differs from the started job");

  // ---------------------------------------------------------------------------
  // Window results
  // ---------------------------------------------------------------------------
  assert property (solver_result.valid && !solver_result.jacobian |-> solver_result.tag == tag_q)
  else $error("window result tag differs from the snapshot tag");

  assert property (solver_result.valid && !solver_result.jacobian |->
                   solver_result.status inside {RES_OK, RES_SINGULAR, RES_RANGE, RES_RESIDUAL,
                                                RES_BLOCK_STEP})
  else $error("window result with a job status");

  assert property (solver_result.valid && !solver_result.jacobian && solver_result.status != RES_OK |->
                   solver_result.r3_re == '0 && solver_result.r3_im == '0)
  else $error("r3 reported for a rejected window");

  assert property (solver_result.valid && !solver_result.jacobian &&
                   solver_result.status == RES_SINGULAR |->
                   solver_result.rho2 == '0 && solver_result.resid == '0)
  else $error("fractions reported for a singular window");

  assert property (solver_result.valid && !solver_result.jacobian && solver_result.status == RES_OK |->
                   age_q == (LAT_OK))
  else $error("window solve latency differs from %0d", LAT_OK);

  assert property (solver_result.valid && !solver_result.jacobian &&
                   solver_result.status inside {RES_RANGE, RES_RESIDUAL, RES_BLOCK_STEP} |->
                   age_q == (LAT_TESTED))
  else $error("tested window latency differs from %0d", LAT_TESTED);

  assert property (solver_result.valid && !solver_result.jacobian &&
                   solver_result.status == RES_SINGULAR |->
                   age_q == (LAT_SINGULAR) || age_q == (LAT_ZERO))
  else $error("singular window latency differs from %0d and %0d", LAT_SINGULAR, LAT_ZERO);

  // ---------------------------------------------------------------------------
  // Poor-fit reference
  // ---------------------------------------------------------------------------
  assert property (solver_result.valid && !solver_result.jacobian |->
                   solver_result.seeding == !start_ref_valid_q)
  else $error("seeding differs from the reference state at the solve start");

  assert property (solver_result.valid && solver_result.reseed |->
                   !solver_result.jacobian && !solver_result.seeding &&
                   solver_result.status == RES_RESIDUAL)
  else $error("reseed on a result that is not a judged poor fit");

  assert property (solver_result.valid && solver_result.jacobian |->
                   !solver_result.seeding && !solver_result.reseed)
  else $error("reference flags on a job result");

  for (genvar e = 0; e < NUM_ELEMENTS; e++) begin : g_reference
    assert property (!solver_ref_valid[e] |-> solver_resid_ref[e] == '0)
    else $error("element %0d reference not zero while it collects", e);

    assert property (ctrl_solver_ref_clear[e] |=> !solver_ref_valid[e])
    else $error("element %0d reference valid after a clear", e);
  end

  // ---------------------------------------------------------------------------
  // Job results
  // ---------------------------------------------------------------------------
  assert property (solver_result.valid && solver_result.jacobian |->
                   solver_result.tag.elem == elem_q && solver_result.tag.seq == '0)
  else $error("job result element differs from the request");

  assert property (solver_result.valid && solver_result.jacobian |->
                   solver_result.status inside {RES_JAC_OK, RES_JAC_ILL})
  else $error("job result with a window status");

  assert property (solver_result.valid && solver_result.jacobian &&
                   solver_result.status == RES_JAC_OK |->
                   age_q == (LAT_JOB))
  else $error("job latency differs from %0d", LAT_JOB);

  assert property (solver_result.valid && solver_result.jacobian &&
                   solver_result.status == RES_JAC_ILL |->
                   age_q == (LAT_JOB) || age_q == (LAT_JOB_ILL))
  else $error("rejected job latency differs from %0d and %0d", LAT_JOB, LAT_JOB_ILL);

  assert property (solver_result.valid && solver_result.jacobian &&
                   solver_result.status == RES_JAC_ILL |-> solver_result.kinv == '0)
  else $error("K reported for a rejected Jacobian");

  // ---------------------------------------------------------------------------
  // Join
  // ---------------------------------------------------------------------------
  assert property (join_discard |-> !qual_verdict.accept)
  else $error("an accept verdict was discarded by the join");

  assert property (join_stale |-> !pending_accept)
  else $error("an accept verdict was dropped as stale");

  // A stale verdict that is newer than the held snapshot can only be that of
  // an aborted window, which passes a closed window still waiting for its
  // close report. Its mask then holds the abort cause alone.
  logic [SEQS-1:0] seq_abort_form;
  logic            verdict_abort_form;
  logic            pending_abort_form;

  assign verdict_abort_form = !qual_verdict.accept &&
                              (qual_verdict.cause_mask == (CAUSES'(1'b1) << CAUSE_ABORT) ||
                               qual_verdict.cause_mask == (CAUSES'(1'b1) << CAUSE_HALT));
  assign pending_abort_form = (qual_verdict.valid && (qual_verdict.tag.seq == pending_seq))
                            ? verdict_abort_form : seq_abort_form[pending_seq];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_abort_form <= '0;
    end else if (qual_verdict.valid) begin
      seq_abort_form[qual_verdict.tag.seq] <= verdict_abort_form;
    end
  end

  assert property (join_stale |-> seq_gap != '0)
  else $error("verdict dropped as stale for its own snapshot");

  assert property (join_stale && seq_gap[SEQ_W-1] |-> pending_abort_form)
  else $error("held snapshot is older than a pending verdict of a closed window");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cover property (solver_result.valid && solver_result.status == RES_OK);
  cover property (solver_result.valid && solver_result.status == RES_SINGULAR);
  cover property (solver_result.valid && solver_result.status == RES_RANGE);
  cover property (solver_result.valid && solver_result.status == RES_RESIDUAL);
  cover property (solver_result.valid && solver_result.status == RES_BLOCK_STEP);
  cover property (solver_result.valid && solver_result.seeding);
  cover property (solver_result.valid && solver_result.reseed);
  cover property (solver_result.valid && solver_result.status == RES_JAC_OK);
  cover property (solver_result.valid && solver_result.status == RES_JAC_ILL);
  cover property (pending_accept && running_q);
  cover property (ctrl_jac_req.valid && running_q && !running_job_q);
  cover property (join_discard);
  cover property (join_stale);
  cover property (join_stale && seq_gap[SEQ_W-1]);

endmodule

bind nsd_solver nsd_solver_sva #(
    .NUM_ELEMENTS(NUM_ELEMENTS)
) u_solver_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .qual_verdict       (qual_verdict),
    .corr_snap_valid    (corr_snap_valid),
    .corr_snap          (corr_snap),
    .solver_corr_release(solver_corr_release),
    .ctrl_jac_req       (ctrl_jac_req),
    .solver_jac_ready   (solver_jac_ready),
    .solver_result      (solver_result),
    .solver_busy        (solver_busy),
    .ctrl_solver_ref_clear(ctrl_solver_ref_clear),
    .solver_resid_ref   (solver_resid_ref),
    .solver_ref_valid   (solver_ref_valid),
    .start_window       (start_window),
    .start_job          (start_job),
    .join_discard       (u_join.discard),
    .join_stale         (u_join.stale),
    .pending_accept     (accept_pending),
    .pending_seq        (u_join.pending_seq_q)
);
