// =============================================================================
// nsd_bank_harness.sv
// Proof harness for bank writes under the settled switch
// =============================================================================

module nsd_bank_harness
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

  localparam int IDLE_CYCLES = 4;
  localparam int IDLE_W = 3;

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
    if (rst_n && u_coef_ctrl.upd_busy_q && !u_coef_ctrl.in_update_a) begin
      assert (seq_ctrl_obs_settled && seq_ctrl_obs_elem == u_coef_ctrl.upd_elem_q);
    end
    if (rst_n && (u_coef_ctrl.u_coef_update.running_q || u_coef_ctrl.move_valid_m1)) begin
      assert (u_coef_ctrl.upd_busy_q);
    end
  end

  for (genvar e = 0; e < NUM_ELEMENTS; e++) begin : g_elem
    logic host_write;
    logic observed;

    assign host_write = seq_ctrl_enable[e] || seq_ctrl_abandon[e];
    assign observed = seq_ctrl_obs_settled && seq_ctrl_obs_elem == ELEM_W'(unsigned'(e));

    always_comb begin
      if (rst_n && u_coef_ctrl.bank_we[e] && !host_write) begin
        assert (observed);
      end
    end
  end

endmodule
