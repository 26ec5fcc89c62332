// =============================================================================
// nsd_rollback_harness.sv
// Proof harness for rollback to the last-good codes
// =============================================================================

module nsd_rollback_harness
  import nsd_pkg::*;
#(
    parameter int NUM_ELEMENTS = 2
) (
    input logic clk
);

  // ---------------------------------------------------------------------------
  // Controller with free inputs
  // ---------------------------------------------------------------------------
  logic                                        rst_n;
  logic         [NUM_ELEMENTS-1:0]             ctrl_seq_rollback;
  logic         [NUM_ELEMENTS-1:0]             ctrl_seq_park;
  logic         [NUM_ELEMENTS-1:0]             ctrl_seq_load_pending;
  logic         [NUM_ELEMENTS-1:0]             ctrl_seq_restore_pending;
  logic         [NUM_ELEMENTS-1:0][CODE_W-1:0] dac_i;
  logic         [NUM_ELEMENTS-1:0][CODE_W-1:0] dac_q;
  logic         [NUM_ELEMENTS-1:0]             dac_load;
  bank_status_t [NUM_ELEMENTS-1:0]             ctrl_bank_status;
  ctrl_event_t                                 ctrl_event;

  nsd_ctrl_formal #(
      .NUM_ELEMENTS(NUM_ELEMENTS)
  ) u_ctrl (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ctrl_seq_rollback        (ctrl_seq_rollback),
      .ctrl_seq_park            (ctrl_seq_park),
      .ctrl_seq_load_pending    (ctrl_seq_load_pending),
      .ctrl_seq_restore_pending (ctrl_seq_restore_pending),
      .dac_i                    (dac_i),
      .dac_q                    (dac_q),
      .dac_load                 (dac_load),
      .ctrl_bank_status         (ctrl_bank_status),
      .ctrl_event               (ctrl_event)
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
