// =============================================================================
// nsd_ctrl_formal.sv
// Controller with free inputs for the proof harnesses
// =============================================================================

module nsd_ctrl_formal
  import nsd_pkg::*;
#(
    parameter int NUM_ELEMENTS = 1,
    parameter bit TIMED_UPDATE = 1'b0
) (
    input  logic clk,
    output logic rst_n,

    // Free inputs of the controller
    output cfg_t                       cfg,
    output result_t                    solver_result,
    output logic                       solver_jac_ready,
    output logic    [       SEQ_W-1:0] fe_next_seq,
    output mode_e   [NUM_ELEMENTS-1:0] seq_ctrl_mode,
    output logic    [NUM_ELEMENTS-1:0] seq_ctrl_enable,
    output logic    [NUM_ELEMENTS-1:0] seq_ctrl_ident_start,
    output logic    [NUM_ELEMENTS-1:0] seq_ctrl_abandon,
    output logic    [NUM_ELEMENTS-1:0] seq_ctrl_grant,
    output logic    [      ELEM_W-1:0] seq_ctrl_obs_elem,
    output logic                       seq_ctrl_obs_settled,

    // Controller outputs
    output jac_req_t                                         ctrl_jac_req,
    output logic         [NUM_ELEMENTS-1:0]                  ctrl_seq_ident_done,
    output logic         [NUM_ELEMENTS-1:0]                  ctrl_seq_ident_fail,
    output logic         [NUM_ELEMENTS-1:0]                  ctrl_seq_converge,
    output logic         [NUM_ELEMENTS-1:0]                  ctrl_seq_rollback,
    output logic         [NUM_ELEMENTS-1:0]                  ctrl_seq_park,
    output logic         [NUM_ELEMENTS-1:0]                  ctrl_seq_load_pending,
    output logic         [NUM_ELEMENTS-1:0]                  ctrl_seq_restore_pending,
    output logic                                             ctrl_seq_busy,
    output logic                                             ctrl_seq_jac_pending,
    output logic         [NUM_ELEMENTS-1:0][     CODE_W-1:0] dac_i,
    output logic         [NUM_ELEMENTS-1:0][     CODE_W-1:0] dac_q,
    output logic         [NUM_ELEMENTS-1:0]                  dac_load,
    output bank_status_t [NUM_ELEMENTS-1:0]                  ctrl_bank_status,
    output logic         [NUM_ELEMENTS-1:0][EVENT_CNT_W-1:0] ctrl_load_count,
    output ctrl_event_t                                      ctrl_event,

    // Internal state read by the proofs
    output logic [NUM_ELEMENTS-1:0] bank_write,
    output logic [NUM_ELEMENTS-1:0] bank_state_change,
    output logic [NUM_ELEMENTS-1:0] bank_restart,
    output logic [NUM_ELEMENTS-1:0] bank_centre,
    output logic [NUM_ELEMENTS-1:0] job_apply,
    output logic                    ident_take,
    output logic                    update_take,
    output logic [      ELEM_W-1:0] take_elem,
    output logic                    update_busy,
    output logic [      ELEM_W-1:0] update_elem,
    output logic                    update_running,
    output logic                    update_centre,
    output logic                    update_write
);

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  logic started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // ---------------------------------------------------------------------------
  // Controller
  // ---------------------------------------------------------------------------
  // The free inputs have no driver. Every proof script turns undriven values
  // into new free values in each cycle, so the harnesses constrain them only
  // through their own assumptions.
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
  // Internal state
  // ---------------------------------------------------------------------------
  assign bank_write     = u_coef_ctrl.bank_we;
  assign job_apply      = u_coef_ctrl.job_apply;
  assign ident_take     = u_coef_ctrl.in_ident_a;
  assign update_take    = u_coef_ctrl.in_update_a;
  assign take_elem      = u_coef_ctrl.in_elem_a;
  assign update_busy    = u_coef_ctrl.upd_busy_q;
  assign update_elem    = u_coef_ctrl.upd_elem_q;
  assign update_centre  = u_coef_ctrl.upd_centre_q;

  // Only the timed stand-in of the update arithmetic has a running flag
  if (TIMED_UPDATE) begin : g_timed
    assign update_running = u_coef_ctrl.u_coef_update.running_q || u_coef_ctrl.move_valid_m1;
  end else begin : g_free
    assign update_running = u_coef_ctrl.move_valid_m1;
  end
  assign update_write   = u_coef_ctrl.move_write;

  for (genvar e = 0; e < NUM_ELEMENTS; e++) begin : g_bank
    // Codes, residuals, J or identification sums change in this cycle
    assign bank_state_change[e] =
        u_coef_ctrl.bank_d[e].code_i != u_coef_ctrl.bank_q[e].code_i
        || u_coef_ctrl.bank_d[e].code_q != u_coef_ctrl.bank_q[e].code_q
        || u_coef_ctrl.bank_d[e].res_i != u_coef_ctrl.bank_q[e].res_i
        || u_coef_ctrl.bank_d[e].res_q != u_coef_ctrl.bank_q[e].res_q
        || u_coef_ctrl.bank_d[e].jac != u_coef_ctrl.bank_q[e].jac
        || u_coef_ctrl.bank_d[e].ident_sum_re != u_coef_ctrl.bank_q[e].ident_sum_re
        || u_coef_ctrl.bank_d[e].ident_sum_im != u_coef_ctrl.bank_q[e].ident_sum_im;

    assign bank_restart[e] = u_coef_ctrl.bank_q[e].ident_step == IDENT_HOLDOFF
                          && u_coef_ctrl.bank_q[e].ident_count == '0;
    assign bank_centre[e] = u_coef_ctrl.bank_q[e].ident_step == IDENT_CENTRE;
  end

endmodule
