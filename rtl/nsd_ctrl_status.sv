// =============================================================================
// nsd_ctrl_status.sv
// Controller pulses, events and bank status
// =============================================================================

module nsd_ctrl_status
  import nsd_pkg::*;
  import nsd_ctrl_pkg::*;
#(
    parameter int NUM_ELEMENTS = 1
) (
    input logic clk,
    input logic rst_n,

    // The status reads a subset of the bank fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input bank_t [NUM_ELEMENTS-1:0] bank_status_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic  [NUM_ELEMENTS-1:0] dac_status_pending,
    input logic  [NUM_ELEMENTS-1:0] dac_status_centre_wait,
    input logic  [NUM_ELEMENTS-1:0] dac_status_load,

    input logic [NUM_ELEMENTS-1:0] bank_status_done,
    input logic [NUM_ELEMENTS-1:0] bank_status_fail,
    input logic [NUM_ELEMENTS-1:0] bank_status_converge,
    input logic [NUM_ELEMENTS-1:0] bank_status_rollback,
    input logic [NUM_ELEMENTS-1:0] bank_status_park,
    input logic [NUM_ELEMENTS-1:0] bank_status_update,
    input logic [NUM_ELEMENTS-1:0] bank_status_trip,
    input logic [NUM_ELEMENTS-1:0] bank_status_ref_clear,

    input logic              in_status_stale,
    input logic [ELEM_W-1:0] in_status_elem,
    input logic              move_status_write,
    input logic [ELEM_W-1:0] upd_status_elem,

    output logic [NUM_ELEMENTS-1:0] ctrl_seq_ident_done,
    output logic [NUM_ELEMENTS-1:0] ctrl_seq_ident_fail,
    output logic [NUM_ELEMENTS-1:0] ctrl_seq_converge,
    output logic [NUM_ELEMENTS-1:0] ctrl_seq_rollback,
    output logic [NUM_ELEMENTS-1:0] ctrl_seq_park,
    output logic [NUM_ELEMENTS-1:0] ctrl_solver_ref_clear,

    output bank_status_t [NUM_ELEMENTS-1:0] ctrl_bank_status,
    output ctrl_event_t                     ctrl_event
);

  // ---------------------------------------------------------------------------
  // Sequencer and solver pulses
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_seq_ident_done   <= '0;
      ctrl_seq_ident_fail   <= '0;
      ctrl_seq_converge     <= '0;
      ctrl_seq_rollback     <= '0;
      ctrl_seq_park         <= '0;
      ctrl_solver_ref_clear <= '0;
    end else begin
      ctrl_seq_ident_done   <= bank_status_done;
      ctrl_seq_ident_fail   <= bank_status_fail;
      ctrl_seq_converge     <= bank_status_converge;
      ctrl_seq_rollback     <= bank_status_rollback;
      ctrl_seq_park         <= bank_status_park;
      ctrl_solver_ref_clear <= bank_status_ref_clear;
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  ctrl_event_t              event_d;
  logic        [ELEM_W-1:0] event_elem;

  always_comb begin
    event_elem = '0;
    for (int e = NUM_ELEMENTS - 1; e >= 0; e--) begin
      if (bank_status_done[e] || bank_status_fail[e] || bank_status_converge[e] ||
          dac_status_load[e]) begin
        event_elem = ELEM_W'(unsigned'(e));
      end
    end
    if (in_status_stale) begin
      event_elem = in_status_elem;
    end
    if (move_status_write) begin
      event_elem = upd_status_elem;
    end

    event_d.update     = |bank_status_update;
    event_d.stale      = in_status_stale;
    event_d.ident_done = |bank_status_done;
    event_d.ident_fail = |bank_status_fail;
    event_d.converge   = |bank_status_converge;
    event_d.rollback   = |bank_status_trip;
    event_d.alarm      = |bank_status_fail || |bank_status_trip;
    event_d.load       = |dac_status_load;
    event_d.elem       = event_elem;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_event <= '0;
    end else begin
      ctrl_event <= event_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Bank status
  // ---------------------------------------------------------------------------
  for (genvar e = 0; e < NUM_ELEMENTS; e++) begin : g_status
    always_comb begin
      ctrl_bank_status[e].code_i       = bank_status_q[e].code_i;
      ctrl_bank_status[e].code_q       = bank_status_q[e].code_q;
      ctrl_bank_status[e].res_i        = bank_status_q[e].res_i;
      ctrl_bank_status[e].res_q        = bank_status_q[e].res_q;
      ctrl_bank_status[e].err_i        = bank_status_q[e].err_i;
      ctrl_bank_status[e].err_q        = bank_status_q[e].err_q;
      ctrl_bank_status[e].filt_i       = bank_status_q[e].filt_i;
      ctrl_bank_status[e].filt_q       = bank_status_q[e].filt_q;
      ctrl_bank_status[e].jac          = bank_status_q[e].jac;
      ctrl_bank_status[e].kinv         = bank_status_q[e].kinv;
      ctrl_bank_status[e].ident_step   = dac_status_centre_wait[e] ? IDENT_CENTRE
                                       : bank_status_q[e].ident_step;
      ctrl_bank_status[e].mu_log2      = bank_status_q[e].mu_log2;
      ctrl_bank_status[e].load_pending = dac_status_pending[e];
      ctrl_bank_status[e].alarm        = bank_status_q[e].alarm;
      ctrl_bank_status[e].held_i       = bank_status_q[e].held_i;
      ctrl_bank_status[e].held_q       = bank_status_q[e].held_q;
      ctrl_bank_status[e].good_i       = bank_status_q[e].good_i;
      ctrl_bank_status[e].good_q       = bank_status_q[e].good_q;
      ctrl_bank_status[e].good_metric  = bank_status_q[e].good_metric;
      ctrl_bank_status[e].centre_err_i = bank_status_q[e].centre_err_i;
      ctrl_bank_status[e].centre_err_q = bank_status_q[e].centre_err_q;
      ctrl_bank_status[e].trip_cause   = bank_status_q[e].trip_cause;
    end
  end

endmodule
