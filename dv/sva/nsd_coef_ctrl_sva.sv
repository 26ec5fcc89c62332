// =============================================================================
// nsd_coef_ctrl_sva.sv
// Assertions on the coefficient controller
// =============================================================================

module nsd_coef_ctrl_sva
  import nsd_pkg::*;
#(
    parameter int NUM_ELEMENTS = 1
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,

    input result_t  solver_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input jac_req_t ctrl_jac_req,
    input logic     solver_jac_ready,

    input mode_e [NUM_ELEMENTS-1:0] seq_ctrl_mode,
    input logic  [NUM_ELEMENTS-1:0] seq_ctrl_enable,
    input logic  [NUM_ELEMENTS-1:0] seq_ctrl_ident_start,
    input logic  [NUM_ELEMENTS-1:0] seq_ctrl_abandon,
    input logic  [NUM_ELEMENTS-1:0] seq_ctrl_grant,
    input logic  [NUM_ELEMENTS-1:0] ctrl_seq_ident_done,
    input logic  [NUM_ELEMENTS-1:0] ctrl_seq_rollback,
    input logic  [NUM_ELEMENTS-1:0] ctrl_seq_park,
    input logic  [NUM_ELEMENTS-1:0] ctrl_seq_load_pending,
    input logic  [NUM_ELEMENTS-1:0] ctrl_seq_restore_pending,
    input logic                     ctrl_seq_busy,
    input logic  [NUM_ELEMENTS-1:0] ctrl_solver_ref_clear,

    input logic [NUM_ELEMENTS-1:0][CODE_W-1:0] dac_i,
    input logic [NUM_ELEMENTS-1:0][CODE_W-1:0] dac_q,
    input logic [NUM_ELEMENTS-1:0]             dac_load,

    input bank_status_t [NUM_ELEMENTS-1:0] ctrl_bank_status,

    input logic [NUM_ELEMENTS-1:0] intake_ident,
    input logic [NUM_ELEMENTS-1:0] intake_update,
    input logic [NUM_ELEMENTS-1:0] bank_update,
    input logic [NUM_ELEMENTS-1:0] wd_trip,
    input logic                    upd_busy_q,
    input logic                    upd_track_q,
    input logic                    upd_centre_q,
    input logic [             2:0] upd_keff_q,
    input logic                    move_write,
    input logic                    good_m1,
    input logic [             7:0] settle_i_m1,
    input logic [             7:0] settle_q_m1,
    input logic [NUM_ELEMENTS-1:0] centre_wait
);

  localparam int HALF_CODE = 2 ** (CODE_FRAC - 1);
  localparam int BUSY_LIMIT = 21;

  // ---------------------------------------------------------------------------
  // Elements with settled configuration
  // ---------------------------------------------------------------------------
  // Bounds and step limit may change only while the engine is disabled. An
  // element counts as active from its enable until it is disabled again.
  logic [NUM_ELEMENTS-1:0] active;

  for (genvar e = 0; e < NUM_ELEMENTS; e++) begin : g_active
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        active[e] <= 1'b0;
      end else if (seq_ctrl_enable[e]) begin
        active[e] <= 1'b1;
      end else if (seq_ctrl_mode[e] == MODE_DISABLED) begin
        active[e] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Hysteresis of the update
  // ---------------------------------------------------------------------------
  // The move stage forms its threshold one cycle before the bank write, so a
  // residual is bounded by the hysteresis of that cycle, not the live field.
  logic [CODE_FRAC-2:0] track_hyst_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_hyst_prev <= '0;
    end else begin
      track_hyst_prev <= cfg.track_hyst;
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  logic window_result;
  logic window_solved;

  assign window_result = solver_result.valid && !solver_result.jacobian;
  assign window_solved = window_result && solver_result.status == RES_OK;

  a_no_update_from_reject :
  assert property (@(posedge clk) disable iff (!rst_n)
      !window_solved |-> !(|intake_update) && !(|intake_ident))
  else $error("a result other than RES_OK reached the update or identification");

  a_no_update_from_seeding :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_result && solver_result.seeding |-> !(|intake_update))
  else $error("a seeding result reached an update");

  a_result_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) window_result |-> !upd_busy_q)
  else $error("window result arrived while an update was running");

  a_busy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      ctrl_seq_busy
  ) |-> ##[1:BUSY_LIMIT] !ctrl_seq_busy)
  else $error("ctrl_seq_busy stayed high past its bound");

  // ---------------------------------------------------------------------------
  // Settle count
  // ---------------------------------------------------------------------------
  a_good_after_settle :
  assert property (@(posedge clk) disable iff (!rst_n)
      move_write && !upd_centre_q && good_m1 |->
      int'(settle_i_m1) >= (1 << upd_keff_q) && int'(settle_q_m1) >= (1 << upd_keff_q))
  else $error("an axis counted as good before its settle count reached 2^keff");

  // ---------------------------------------------------------------------------
  // Jacobian request handshake
  // ---------------------------------------------------------------------------
  a_job_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_jac_req.valid && !solver_jac_ready |=> ctrl_jac_req.valid)
  else $error("Jacobian request withdrawn before it was accepted");

  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_jac_req.valid && !solver_jac_ready |=> $stable(
      ctrl_jac_req
  ))
  else $error("Jacobian request changed while waiting");

  // ---------------------------------------------------------------------------
  // Per element
  // ---------------------------------------------------------------------------
  for (genvar e = 0; e < NUM_ELEMENTS; e++) begin : g_elem
    logic [CODE_W-1:0] code_i_prev;
    logic [CODE_W-1:0] code_q_prev;
    logic [       3:0] step_max_prev;
    int                limit_all;
    int                limit_next;
    int                res_i;
    int                res_q;
    int                step_i;
    int                step_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        code_i_prev   <= '0;
        code_q_prev   <= '0;
        step_max_prev <= '0;
      end else begin
        code_i_prev   <= ctrl_bank_status[e].code_i;
        code_q_prev   <= ctrl_bank_status[e].code_q;
        step_max_prev <= cfg.step_max;
      end
    end

    // Band of the last update, kept until the next one
    assign limit_next = HALF_CODE + (upd_track_q ? int'(track_hyst_prev) : 0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        limit_all <= HALF_CODE;
      end else if (bank_update[e]) begin
        limit_all <= limit_next;
      end
    end

    assign res_i     = int'(ctrl_bank_status[e].res_i);
    assign res_q     = int'(ctrl_bank_status[e].res_q);
    assign step_i    = int'(ctrl_bank_status[e].code_i) - int'(code_i_prev);
    assign step_q    = int'(ctrl_bank_status[e].code_q) - int'(code_q_prev);

    // Accumulator stays within 0.5 + h of the committed code, h of the update
    a_residual_track :
    assert property (@(posedge clk) disable iff (!rst_n)
        (res_i <= limit_all && res_i >= -limit_all && res_q <= limit_all && res_q >= -limit_all))
    else $error("element %0d residual beyond 0.5 + hysteresis of its update", e);

    a_residual_adapt :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_update[e] && !upd_track_q |=>
        (res_i <= HALF_CODE && res_i >= -HALF_CODE && res_q <= HALF_CODE && res_q >= -HALF_CODE))
    else $error("element %0d residual beyond 0.5 after an ADAPT update", e);

    // Code steps of an update within step_max and bounds, rollback excepted
    a_step_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        active[e] && bank_update[e] && !wd_trip[e] |=>
        (step_i <= int'(step_max_prev) && step_i >= -int'(step_max_prev)
      && step_q <= int'(step_max_prev) && step_q >= -int'(step_max_prev)))
    else $error("element %0d update moved a code past step_max", e);

    a_bounds :
    assert property (@(posedge clk) disable iff (!rst_n)
        active[e] |->
        (ctrl_bank_status[e].code_i >= cfg.code_min_i && ctrl_bank_status[e].code_i <= cfg.code_max_i
      && ctrl_bank_status[e].code_q >= cfg.code_min_q && ctrl_bank_status[e].code_q <= cfg.code_max_q))
    else $error("element %0d committed code outside its bounds", e);

    a_good_bounds :
    assert property (@(posedge clk) disable iff (!rst_n)
        active[e] |->
        (ctrl_bank_status[e].good_i >= cfg.code_min_i && ctrl_bank_status[e].good_i <= cfg.code_max_i
      && ctrl_bank_status[e].good_q >= cfg.code_min_q && ctrl_bank_status[e].good_q <= cfg.code_max_q))
    else $error("element %0d last-good code outside its bounds", e);

    // Last good and rollback
    a_good_written_by_save :
    assert property (@(posedge clk) disable iff (!rst_n)
        !seq_ctrl_enable[e] && !(bank_update[e] && upd_track_q) |=> $stable(
        ctrl_bank_status[e].good_i
    ) && $stable(
        ctrl_bank_status[e].good_q
    ) && $stable(
        ctrl_bank_status[e].good_metric
    ))
    else $error("element %0d last good changed outside a TRACK update or enable", e);

    // Poor-fit reference clears
    a_ref_clear_on_enable :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_ctrl_enable[e] |=> ctrl_solver_ref_clear[e])
    else $error("element %0d enable without a reference clear", e);

    a_ref_clear_on_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_ctrl_ident_start[e] && !seq_ctrl_enable[e] && !seq_ctrl_abandon[e] |=>
        ctrl_solver_ref_clear[e])
    else $error("element %0d identification start without a reference clear", e);

    a_ref_clear_on_trip :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctrl_seq_rollback[e] || ctrl_seq_park[e] |-> ctrl_solver_ref_clear[e])
    else $error("element %0d trip without a reference clear", e);

    a_trip_has_cause :
    assert property (@(posedge clk) disable iff (!rst_n)
        wd_trip[e] |=> ctrl_bank_status[e].trip_cause != TRIP_NONE)
    else $error("element %0d tripped without a cause", e);

    a_trip_one_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) !(ctrl_seq_rollback[e] && ctrl_seq_park[e]))
    else $error("element %0d rollback and park in one cycle", e);

    a_rollback_restores :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctrl_seq_rollback[e] || ctrl_seq_park[e] |->
        ctrl_bank_status[e].code_i == $past(
        ctrl_bank_status[e].good_i
    ) && ctrl_bank_status[e].code_q == $past(
        ctrl_bank_status[e].good_q
    ) && ctrl_bank_status[e].res_i == '0 && ctrl_bank_status[e].res_q == '0 &&
        ctrl_bank_status[e].alarm)
    else $error("element %0d rollback did not restore the last-good codes", e);

    a_rollback_is_restoring :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctrl_seq_rollback[e] || ctrl_seq_park[e] |->
        ctrl_seq_restore_pending[e] == ctrl_seq_load_pending[e])
    else $error("element %0d rollback load not marked as restoring", e);

    // DAC output stage
    a_load_granted :
    assert property (@(posedge clk) disable iff (!rst_n) dac_load[e] |-> $past(
        seq_ctrl_grant[e] && ctrl_seq_load_pending[e]
    ))
    else $error("element %0d loaded without a grant", e);

    a_dac_changes_on_load :
    assert property (@(posedge clk) disable iff (!rst_n) !dac_load[e] |-> $stable(
        dac_i[e]
    ) && $stable(
        dac_q[e]
    ))
    else $error("element %0d DAC code changed without dac_load", e);

    a_restore_is_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctrl_seq_restore_pending[e] |-> ctrl_seq_load_pending[e])
    else $error("element %0d restore pending without a pending load", e);

    // Identification ends with the centre on the DAC
    a_ident_done_loaded :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctrl_seq_ident_done[e] |-> !ctrl_seq_load_pending[e])
    else $error("element %0d left IDENTIFY with its centre not loaded", e);

    a_centre_wait_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        centre_wait[e] |-> ctrl_seq_load_pending[e])
    else $error("element %0d waits in CENTRE with nothing to load", e);
  end

endmodule

bind nsd_coef_ctrl nsd_coef_ctrl_sva #(
    .NUM_ELEMENTS(NUM_ELEMENTS)
) u_coef_ctrl_sva (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .cfg                     (cfg),
    .solver_result           (solver_result),
    .ctrl_jac_req            (ctrl_jac_req),
    .solver_jac_ready        (solver_jac_ready),
    .seq_ctrl_mode           (seq_ctrl_mode),
    .seq_ctrl_enable         (seq_ctrl_enable),
    .seq_ctrl_ident_start    (seq_ctrl_ident_start),
    .seq_ctrl_abandon        (seq_ctrl_abandon),
    .seq_ctrl_grant          (seq_ctrl_grant),
    .ctrl_seq_ident_done     (ctrl_seq_ident_done),
    .ctrl_seq_rollback       (ctrl_seq_rollback),
    .ctrl_seq_park           (ctrl_seq_park),
    .ctrl_seq_load_pending   (ctrl_seq_load_pending),
    .ctrl_seq_restore_pending(ctrl_seq_restore_pending),
    .ctrl_seq_busy           (ctrl_seq_busy),
    .ctrl_solver_ref_clear   (ctrl_solver_ref_clear),
    .dac_i                   (dac_i),
    .dac_q                   (dac_q),
    .dac_load                (dac_load),
    .ctrl_bank_status        (ctrl_bank_status),
    .intake_ident            (intake_ident),
    .intake_update           (intake_update),
    .bank_update             (bank_update),
    .wd_trip                 (wd_trip),
    .upd_busy_q              (upd_busy_q),
    .upd_track_q             (upd_track_q),
    .upd_centre_q            (upd_centre_q),
    .upd_keff_q              (upd_keff_q),
    .move_write              (move_write),
    .good_m1                 (good_m1),
    .settle_i_m1             (settle_i_m1),
    .settle_q_m1             (settle_q_m1),
    .centre_wait             (centre_wait)
);
