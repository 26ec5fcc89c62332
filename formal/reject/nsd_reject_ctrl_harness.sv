// =============================================================================
// nsd_reject_ctrl_harness.sv
// Proof harness for the controller ignoring unsolved windows
// =============================================================================

module nsd_reject_ctrl_harness
  import nsd_pkg::*;
#(
    parameter int NUM_ELEMENTS = 4
) (
    input logic clk
);

  // ---------------------------------------------------------------------------
  // Controller with free inputs
  // ---------------------------------------------------------------------------
  logic                       rst_n;
  result_t                    solver_result;
  logic    [NUM_ELEMENTS-1:0] seq_ctrl_enable;
  logic    [NUM_ELEMENTS-1:0] seq_ctrl_ident_start;
  logic    [NUM_ELEMENTS-1:0] seq_ctrl_abandon;
  logic    [NUM_ELEMENTS-1:0] bank_write;
  logic    [NUM_ELEMENTS-1:0] bank_state_change;
  logic    [NUM_ELEMENTS-1:0] bank_restart;
  logic    [NUM_ELEMENTS-1:0] bank_centre;
  logic    [NUM_ELEMENTS-1:0] job_apply;
  logic                       ident_take;
  logic                       update_take;
  logic    [ELEM_W-1:0]       take_elem;
  logic                       update_busy;
  logic    [ELEM_W-1:0]       update_elem;
  logic                       update_running;
  logic                       update_centre;
  logic                       update_write;

  nsd_ctrl_formal #(
      .NUM_ELEMENTS(NUM_ELEMENTS),
      .TIMED_UPDATE(1'b1)
  ) u_ctrl (
      .clk                  (clk),
      .rst_n                (rst_n),
      .solver_result        (solver_result),
      .seq_ctrl_enable      (seq_ctrl_enable),
      .seq_ctrl_ident_start (seq_ctrl_ident_start),
      .seq_ctrl_abandon     (seq_ctrl_abandon),
      .bank_write           (bank_write),
      .bank_state_change    (bank_state_change),
      .bank_restart         (bank_restart),
      .bank_centre          (bank_centre),
      .job_apply            (job_apply),
      .ident_take           (ident_take),
      .update_take          (update_take),
      .take_elem            (take_elem),
      .update_busy          (update_busy),
      .update_elem          (update_elem),
      .update_running       (update_running),
      .update_centre        (update_centre),
      .update_write         (update_write)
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
    end else if (update_take) begin
      update_solved <= solved_prev;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // Measurements and updates start only from a solved window
  always_comb begin
    if (rst_n) begin
      if (ident_take || update_take) begin
        assert (solved_prev);
      end
      // A centre error run follows an accepted Jacobian, not a window
      if (update_busy && !update_take) begin
        assert (update_solved || update_centre);
      end

      // Helper, the stand-in and the move stage run only inside an update
      if (update_running) begin
        assert (update_busy);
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

    assign command  = seq_ctrl_enable[e] || seq_ctrl_abandon[e] || seq_ctrl_ident_start[e];
    assign restart  = bank_restart[e];
    assign centre   = bank_centre[e];
    assign measured = ident_take && take_elem == ELEM_W'(unsigned'(e)) && solved_prev;
    assign updated  = update_write && update_elem == ELEM_W'(unsigned'(e)) && update_solved;

    always_comb begin
      if (rst_n && bank_write[e] && bank_state_change[e]) begin
        assert (command || restart || centre || job_apply[e] || measured || updated);
      end
    end
  end

endmodule
