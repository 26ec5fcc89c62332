// =============================================================================
// nsd_bank_harness.sv
// Proof harness for bank writes under the settled switch
// =============================================================================

module nsd_bank_harness
  import nsd_pkg::*;
#(
    parameter int NUM_ELEMENTS = 4
) (
    input logic clk
);

  localparam int IDLE_CYCLES = 4;
  localparam int IDLE_W = 3;

  // ---------------------------------------------------------------------------
  // Controller with free inputs
  // ---------------------------------------------------------------------------
  logic                        rst_n;
  result_t                     solver_result;
  logic                        solver_jac_ready;
  logic     [NUM_ELEMENTS-1:0] seq_ctrl_enable;
  logic     [NUM_ELEMENTS-1:0] seq_ctrl_ident_start;
  logic     [NUM_ELEMENTS-1:0] seq_ctrl_abandon;
  logic     [ELEM_W-1:0]       seq_ctrl_obs_elem;
  logic                        seq_ctrl_obs_settled;
  jac_req_t                    ctrl_jac_req;
  logic                        ctrl_seq_busy;
  logic                        ctrl_seq_jac_pending;
  logic     [NUM_ELEMENTS-1:0] bank_write;
  logic                        update_take;
  logic                        update_busy;
  logic     [ELEM_W-1:0]       update_elem;
  logic                        update_running;
  logic     [NUM_ELEMENTS-1:0] bank_centre;

  nsd_ctrl_formal #(
      .NUM_ELEMENTS(NUM_ELEMENTS),
      .TIMED_UPDATE(1'b1)
  ) u_ctrl (
      .clk                  (clk),
      .rst_n                (rst_n),
      .solver_result        (solver_result),
      .solver_jac_ready     (solver_jac_ready),
      .seq_ctrl_enable      (seq_ctrl_enable),
      .seq_ctrl_ident_start (seq_ctrl_ident_start),
      .seq_ctrl_abandon     (seq_ctrl_abandon),
      .seq_ctrl_obs_elem    (seq_ctrl_obs_elem),
      .seq_ctrl_obs_settled (seq_ctrl_obs_settled),
      .ctrl_jac_req         (ctrl_jac_req),
      .ctrl_seq_busy        (ctrl_seq_busy),
      .ctrl_seq_jac_pending (ctrl_seq_jac_pending),
      .bank_write           (bank_write),
      .bank_centre          (bank_centre),
      .update_take          (update_take),
      .update_busy          (update_busy),
      .update_elem          (update_elem),
      .update_running       (update_running)
  );

  // ---------------------------------------------------------------------------
  // Sequencer and solver rules
  // ---------------------------------------------------------------------------
  logic [ELEM_W-1:0] obs_elem_prev;
  logic              obs_settled_prev;
  logic [IDLE_W-1:0] idle_run;
  logic              first_cycle;
  logic              idle;
  logic              switched;

  assign idle     = !ctrl_seq_busy && !ctrl_seq_jac_pending && !solver_result.valid
                 && !solver_jac_ready;
  assign switched = seq_ctrl_obs_elem != obs_elem_prev;

  always @(posedge clk) begin
    obs_elem_prev    <= seq_ctrl_obs_elem;
    obs_settled_prev <= seq_ctrl_obs_settled;
    first_cycle      <= !rst_n;
    if (!rst_n || !idle) begin
      idle_run <= '0;
    end else if (idle_run != IDLE_W'(IDLE_CYCLES)) begin
      idle_run <= idle_run + 1'b1;
    end
  end

  always_comb begin
    if (!rst_n) begin
      assume (seq_ctrl_obs_elem == '0);
      assume (!seq_ctrl_obs_settled);
      assume (!solver_result.valid);
    end else if (!first_cycle) begin
      // The switch moves after four idle cycles and unsettles in that cycle
      if (switched) begin
        assume (idle_run == IDLE_W'(IDLE_CYCLES));
        assume (!seq_ctrl_obs_settled);
      end
      if (obs_settled_prev && !seq_ctrl_obs_settled) begin
        assume (switched);
      end

      // No result while the switch settles
      if (!seq_ctrl_obs_settled) begin
        assume (!solver_result.valid);
      end
    end else begin
      assume (!switched);
      assume (!seq_ctrl_obs_settled);
      assume (!solver_result.valid);
    end

    // Job accept only for a waiting request
    if (solver_jac_ready) begin
      assume (ctrl_jac_req.valid);
    end
  end

  for (genvar e = 0; e < NUM_ELEMENTS; e++) begin : g_rules
    // Identification starts only on the observed element
    always_comb begin
      if (seq_ctrl_ident_start[e]) begin
        assume (seq_ctrl_obs_settled && seq_ctrl_obs_elem == ELEM_W'(unsigned'(e)));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // An update in flight belongs to the observed element. The switch waits for
  // the controller to go idle, and this helper makes that inductive for
  // updates of any length.
  always_comb begin
    if (rst_n && update_busy && !update_take) begin
      assert (seq_ctrl_obs_settled && seq_ctrl_obs_elem == update_elem);
    end
    if (rst_n && (update_running)) begin
      assert (update_busy);
    end
  end

  for (genvar e = 0; e < NUM_ELEMENTS; e++) begin : g_elem
    logic host_write;
    logic observed;

    assign host_write = seq_ctrl_enable[e] || seq_ctrl_abandon[e];
    assign observed = seq_ctrl_obs_settled && seq_ctrl_obs_elem == ELEM_W'(unsigned'(e));

    always_comb begin
      if (rst_n && bank_write[e] && !host_write) begin
        assert (observed);
      end
    end

    // A bank waiting for its centre error belongs to the observed element,
    // because the K write passed the bank-write rule and the pending job
    // holds the switch. This helper makes it inductive.
    always_comb begin
      if (rst_n && bank_centre[e]) begin
        assert (observed);
      end
    end
  end

endmodule
