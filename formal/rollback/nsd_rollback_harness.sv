// =============================================================================
// nsd_rollback_harness.sv
// Proof harness for rollback to the last-good codes
// =============================================================================

module nsd_rollback_harness
  import nsd_pkg::*;
#(
    parameter int NUM_ELEMENTS = 2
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
  // Properties
  // ---------------------------------------------------------------------------
  logic [NUM_ELEMENTS-1:0] trip;

  assign trip = ctrl_seq_rollback | ctrl_seq_park;

  always_comb begin
    if (rst_n) begin
      assert (ctrl_event.rollback == |trip);
    end
  end

  for (genvar e = 0; e < NUM_ELEMENTS; e++) begin : g_elem
    logic [CODE_W-1:0] good_i_prev;
    logic [CODE_W-1:0] good_q_prev;
    logic [CODE_W-1:0] restored_i;
    logic [CODE_W-1:0] restored_q;
    logic              restoring;

    always @(posedge clk) begin
      good_i_prev <= ctrl_bank_status[e].good_i;
      good_q_prev <= ctrl_bank_status[e].good_q;
    end

    // Rollback codes held since the trip
    always @(posedge clk) begin
      if (!rst_n) begin
        restoring <= 1'b0;
      end else if (trip[e]) begin
        restoring <= 1'b1;
      end else if (ctrl_bank_status[e].code_i != restored_i
                || ctrl_bank_status[e].code_q != restored_q) begin
        restoring <= 1'b0;
      end
      if (trip[e]) begin
        restored_i <= ctrl_bank_status[e].code_i;
        restored_q <= ctrl_bank_status[e].code_q;
      end
    end

    always_comb begin
      if (rst_n) begin
        // Trip restores the last-good codes and zeroes the residuals
        if (trip[e]) begin
          assert (!(ctrl_seq_rollback[e] && ctrl_seq_park[e]));
          assert (ctrl_bank_status[e].code_i == good_i_prev);
          assert (ctrl_bank_status[e].code_q == good_q_prev);
          assert (ctrl_bank_status[e].good_i == good_i_prev);
          assert (ctrl_bank_status[e].good_q == good_q_prev);
          assert (ctrl_bank_status[e].res_i == '0);
          assert (ctrl_bank_status[e].res_q == '0);
          assert (ctrl_bank_status[e].alarm);
          assert (ctrl_seq_restore_pending[e] == ctrl_seq_load_pending[e]);
        end

        // A load after the trip puts exactly those codes on the DAC
        if (restoring && dac_load[e]) begin
          assert (dac_i[e] == restored_i);
          assert (dac_q[e] == restored_q);
        end
      end
    end
  end

endmodule
