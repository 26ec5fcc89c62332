// =============================================================================
// nsd_reject_ctrl_harness.sv
// Proof harness for the controller ignoring unsolved windows
// =============================================================================

module nsd_reject_ctrl_harness
  import nsd_pkg::*;
#(
    parameter int NUM_ELEMENTS = 4
) (
    input logic clk,

    input cfg_t                       cfg,
    input result_t                    solver_result,
    input logic                       solver_jac_ready,
    input logic    [       SEQ_W-1:0] fe_next_seq,
    input mode_e   [NUM_ELEMENTS-1:0] seq_ctrl_mode,
    input logic    [NUM_ELEMENTS-1:0] seq_ctrl_enable,
    input logic    [NUM_ELEMENTS-1:0] seq_ctrl_ident_start,
    input logic    [NUM_ELEMENTS-1:0] seq_ctrl_abandon,
    input logic    [NUM_ELEMENTS-1:0] seq_ctrl_grant,
    input logic    [      ELEM_W-1:0] seq_ctrl_obs_elem,
    input logic                       seq_ctrl_obs_settled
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
  // Controller
  // ---------------------------------------------------------------------------
  jac_req_t                                         ctrl_jac_req;
  logic         [NUM_ELEMENTS-1:0]                  ctrl_seq_ident_done;
  logic         [NUM_ELEMENTS-1:0]                  ctrl_seq_ident_fail;
  logic         [NUM_ELEMENTS-1:0]                  ctrl_seq_converge;
  logic         [NUM_ELEMENTS-1:0]                  ctrl_seq_rollback;
  logic         [NUM_ELEMENTS-1:0]                  ctrl_seq_park;
  logic         [NUM_ELEMENTS-1:0]                  ctrl_seq_load_pending;
  logic         [NUM_ELEMENTS-1:0]                  ctrl_seq_restore_pending;
  logic                                             ctrl_seq_busy;
  logic                                             ctrl_seq_jac_pending;
  logic         [NUM_ELEMENTS-1:0][     CODE_W-1:0] dac_i;
  logic         [NUM_ELEMENTS-1:0][     CODE_W-1:0] dac_q;
  logic         [NUM_ELEMENTS-1:0]                  dac_load;
  bank_status_t [NUM_ELEMENTS-1:0]                  ctrl_bank_status;
  logic         [NUM_ELEMENTS-1:0][EVENT_CNT_W-1:0] ctrl_load_count;
  ctrl_event_t                                      ctrl_event;

  nsd_coef_ctrl #(
      .NUM_ELEMENTS(NUM_ELEMENTS)
  ) u_coef_ctrl (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg                     (cfg),
      .solver_result           (solver_result),
      .ctrl_jac_req            (ctrl_jac_req),
      .solver_jac_ready        (solver_jac_ready),
      .fe_next_seq             (fe_next_seq),
      .seq_ctrl_mode           (seq_ctrl_mode),
      .seq_ctrl_enable         (seq_ctrl_enable),
      .seq_ctrl_ident_start    (seq_ctrl_ident_start),
      .seq_ctrl_abandon        (seq_ctrl_abandon),
      .seq_ctrl_grant          (seq_ctrl_grant),
      .seq_ctrl_obs_elem       (seq_ctrl_obs_elem),
      .seq_ctrl_obs_settled    (seq_ctrl_obs_settled),
      .ctrl_seq_ident_done     (ctrl_seq_ident_done),
      .ctrl_seq_ident_fail     (ctrl_seq_ident_fail),
      .ctrl_seq_converge       (ctrl_seq_converge),
      .ctrl_seq_rollback       (ctrl_seq_rollback),
      .ctrl_seq_park           (ctrl_seq_park),
      .ctrl_seq_load_pending   (ctrl_seq_load_pending),
      .ctrl_seq_restore_pending(ctrl_seq_restore_pending),
      .ctrl_seq_busy           (ctrl_seq_busy),
      .ctrl_seq_jac_pending    (ctrl_seq_jac_pending),
      .dac_i                   (dac_i),
      .dac_q                   (dac_q),
      .dac_load                (dac_load),
      .ctrl_bank_status        (ctrl_bank_status),
      .ctrl_load_count         (ctrl_load_count),
      .ctrl_event              (ctrl_event)
  );

  // ---------------------------------------------------------------------------
  // Result history
  // ---------------------------------------------------------------------------
  logic solved;
  logic solved_prev;
  logic update_solved;

  assign solved = solver_result.valid && !solver_result.jacobian && solver_result.status == RES_OK;

  always @(posedge clk) begin
    solved_prev <= rst_n && solved;
    if (!rst_n) begin
      update_solved <= 1'b0;
    end else if (u_coef_ctrl.in_update_a) begin
      update_solved <= solved_prev;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // Measurements and updates start only from a solved window
  always_comb begin
    if (rst_n) begin
      if (u_coef_ctrl.in_ident_a || u_coef_ctrl.in_update_a) begin
        assert (solved_prev);
      end
      if (u_coef_ctrl.upd_busy_q && !u_coef_ctrl.in_update_a) begin
        assert (update_solved);
      end

      // Helper, the stand-in and the move stage run only inside an update
      if (u_coef_ctrl.u_coef_update.running_q || u_coef_ctrl.move_valid_m1) begin
        assert (u_coef_ctrl.upd_busy_q);
      end
    end
  end

  // Codes, residuals, J and the sums change only by a command, a restart,
  // a Jacobian result, the centre load or a solved window
  for (genvar e = 0; e < NUM_ELEMENTS; e++) begin : g_elem
    logic command;
    logic restart;
    logic centre;
    logic measured;
    logic updated;
    logic from_window;

    assign command = seq_ctrl_enable[e] || seq_ctrl_abandon[e] || seq_ctrl_ident_start[e];
    assign restart  = u_coef_ctrl.bank_q[e].ident_step == IDENT_HOLDOFF
                   && u_coef_ctrl.bank_q[e].ident_count == '0;
    assign centre = u_coef_ctrl.bank_q[e].ident_step == IDENT_CENTRE;
    assign measured = u_coef_ctrl.in_ident_a && u_coef_ctrl.in_elem_a == ELEM_W'(unsigned'(e))
                   && solved_prev;
    assign updated  = u_coef_ctrl.move_write && u_coef_ctrl.upd_elem_q == ELEM_W'(unsigned'(e))
                   && update_solved;

    assign from_window = u_coef_ctrl.bank_d[e].code_i != u_coef_ctrl.bank_q[e].code_i
                      || u_coef_ctrl.bank_d[e].code_q != u_coef_ctrl.bank_q[e].code_q
                      || u_coef_ctrl.bank_d[e].res_i != u_coef_ctrl.bank_q[e].res_i
                      || u_coef_ctrl.bank_d[e].res_q != u_coef_ctrl.bank_q[e].res_q
                      || u_coef_ctrl.bank_d[e].jac != u_coef_ctrl.bank_q[e].jac
                      || u_coef_ctrl.bank_d[e].ident_sum_re != u_coef_ctrl.bank_q[e].ident_sum_re
                      || u_coef_ctrl.bank_d[e].ident_sum_im != u_coef_ctrl.bank_q[e].ident_sum_im;

    always_comb begin
      if (rst_n && u_coef_ctrl.bank_we[e] && from_window) begin
        assert (command || restart || centre || u_coef_ctrl.job_apply[e] || measured || updated);
      end
    end
  end

endmodule
