// =============================================================================
// nsd_formal_props_sva.sv
// Proved window and bank properties, checked in simulation
// =============================================================================

module nsd_formal_props_sva
  import nsd_pkg::*;
#(
    parameter int NUM_ELEMENTS = 1
) (
    input logic clk,
    input logic rst_n,

    // Only the valid flags, status, tags and accept flag are checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input verdict_t qual_verdict,
    input result_t  solver_result,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [NUM_ELEMENTS-1:0] seq_ctrl_enable,
    input logic [NUM_ELEMENTS-1:0] seq_ctrl_abandon,
    input logic [NUM_ELEMENTS-1:0] seq_ctrl_ident_start,
    input logic [      ELEM_W-1:0] seq_ctrl_obs_elem,
    input logic                    seq_ctrl_obs_settled,

    // Only the identification step is read from the bank status.
    /* verilator lint_off UNUSEDSIGNAL */
    input bank_status_t [NUM_ELEMENTS-1:0] ctrl_bank_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [NUM_ELEMENTS-1:0] bank_we,
    input logic         [NUM_ELEMENTS-1:0] dac_pending,
    input logic                            in_ident_a,
    input logic                            in_update_a,
    input logic                            move_write
);

  localparam int SEQS = 2 ** SEQ_W;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Last verdict of every sequence number
  // ---------------------------------------------------------------------------
  logic [SEQS-1:0] verdict_seen_q;
  logic [SEQS-1:0] verdict_accept_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_seen_q   <= '0;
      verdict_accept_q <= '0;
    end else if (qual_verdict.valid) begin
      verdict_seen_q[qual_verdict.tag.seq]   <= 1'b1;
      verdict_accept_q[qual_verdict.tag.seq] <= qual_verdict.accept;
    end
  end

  logic window_result;
  logic solved;

  assign window_result = solver_result.valid && !solver_result.jacobian;
  assign solved        = window_result && solver_result.status == RES_OK;

  a_result_accepted :
  assert property (window_result |->
                   verdict_seen_q[solver_result.tag.seq] && verdict_accept_q[solver_result.tag.seq])
  else $error("window result %0d without an accept verdict", solver_result.tag.seq);

  // ---------------------------------------------------------------------------
  // Controller takes solved windows only
  // ---------------------------------------------------------------------------
  logic update_solved_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_solved_q <= 1'b0;
    end else if (in_update_a) begin
      update_solved_q <= $past(solved);
    end
  end

  a_taken_solved :
  assert property (in_ident_a || in_update_a |-> $past(solved))
  else $error("controller took a window result that was not solved");

  a_update_solved :
  assert property (move_write |-> update_solved_q)
  else $error("update written from a window result that was not solved");

  // ---------------------------------------------------------------------------
  // Bank writes under the settled switch
  // ---------------------------------------------------------------------------
  for (genvar e = 0; e < NUM_ELEMENTS; e++) begin : g_elem
    logic host_write;
    logic observed;

    assign host_write = seq_ctrl_enable[e] || seq_ctrl_abandon[e];
    assign observed = seq_ctrl_obs_settled && seq_ctrl_obs_elem == ELEM_W'(unsigned'(e));

    a_bank_write_observed :
    assert property (bank_we[e] && !host_write |-> observed)
    else $error("element %0d bank written while the switch is not settled on it", e);

    c_centre_load_unobserved :
    cover property (ctrl_bank_status[e].ident_step == 3'(IDENT_CENTRE) && dac_pending[e]
                    ##1 !dac_pending[e] && !observed);
  end

endmodule

bind nsd_core nsd_formal_props_sva #(
    .NUM_ELEMENTS(NUM_ELEMENTS)
) u_formal_props_sva (
    .clk                 (clk),
    .rst_n               (rst_n_sync),
    .qual_verdict        (qual_verdict),
    .solver_result       (solver_result),
    .seq_ctrl_enable     (seq_ctrl_enable),
    .seq_ctrl_abandon    (seq_ctrl_abandon),
    .seq_ctrl_ident_start(seq_ctrl_ident_start),
    .seq_ctrl_obs_elem   (seq_ctrl_obs_elem),
    .seq_ctrl_obs_settled(seq_ctrl_obs_settled),
    .ctrl_bank_status    (ctrl_bank_status),
    .bank_we             (u_coef_ctrl.bank_we),
    .dac_pending         (u_coef_ctrl.dac_pending),
    .in_ident_a          (u_coef_ctrl.in_ident_a),
    .in_update_a         (u_coef_ctrl.in_update_a),
    .move_write          (u_coef_ctrl.move_write && !u_coef_ctrl.upd_centre_q)
);
