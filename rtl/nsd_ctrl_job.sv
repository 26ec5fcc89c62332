// =============================================================================
// nsd_ctrl_job.sv
// Jacobian job slot of the coefficient controller
// =============================================================================

module nsd_ctrl_job
  import nsd_pkg::*;
#(
    parameter int NUM_ELEMENTS = 1
) (
    input logic clk,
    input logic rst_n,

    input logic  [NUM_ELEMENTS-1:0] bank_job_wanted,
    input jmat_t [NUM_ELEMENTS-1:0] bank_job_jac,
    input logic  [NUM_ELEMENTS-1:0] bank_job_cancel,

    input logic              solver_job_valid,
    input logic              solver_jac_ready,
    input logic [ELEM_W-1:0] seq_ctrl_obs_elem,
    input logic              seq_ctrl_obs_settled,

    output jac_req_t                    ctrl_jac_req,
    output logic                        ctrl_seq_jac_pending,
    output logic     [NUM_ELEMENTS-1:0] job_bank_apply
);

  typedef enum logic [1:0] {
    JOB_IDLE = 2'd0,
    JOB_REQ  = 2'd1,
    JOB_RUN  = 2'd2
  } job_state_e;

  // ---------------------------------------------------------------------------
  // Lowest element waiting
  // ---------------------------------------------------------------------------
  logic  [ELEM_W-1:0] job_pick;
  jmat_t              job_pick_jac;

  always_comb begin
    job_pick     = '0;
    job_pick_jac = bank_job_jac[0];
    for (int e = NUM_ELEMENTS - 1; e >= 0; e--) begin
      if (bank_job_wanted[e]) begin
        job_pick     = ELEM_W'(unsigned'(e));
        job_pick_jac = bank_job_jac[e];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------
  job_state_e              job_state_q;
  logic       [ELEM_W-1:0] job_elem_q;
  logic                    job_cancel_q;
  jmat_t                   job_jac_q;
  logic                    job_result;

  assign job_result = solver_job_valid && job_state_q == JOB_RUN;

  job_state_e              job_state_d;
  logic       [ELEM_W-1:0] job_elem_d;
  logic                    job_cancel_d;
  logic                    job_start;

  always_comb begin
    job_state_d  = job_state_q;
    job_elem_d   = job_elem_q;
    job_cancel_d = job_cancel_q;
    job_start    = 1'b0;

    case (job_state_q)
      JOB_IDLE: begin
        if (|bank_job_wanted) begin
          job_state_d  = JOB_REQ;
          job_elem_d   = job_pick;
          job_cancel_d = 1'b0;
          job_start    = 1'b1;
        end
      end
      JOB_REQ: begin
        if (solver_jac_ready) begin
          job_state_d = JOB_RUN;
        end
      end
      JOB_RUN: begin
        if (job_result) begin
          job_state_d = JOB_IDLE;
        end
      end
      default: job_state_d = JOB_IDLE;
    endcase

    for (int e = 0; e < NUM_ELEMENTS; e++) begin
      if (job_state_d != JOB_IDLE && job_elem_d == ELEM_W'(unsigned'(e)) && bank_job_cancel[e]) begin
        job_cancel_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_state_q  <= JOB_IDLE;
      job_elem_q   <= '0;
      job_cancel_q <= 1'b0;
    end else begin
      job_state_q  <= job_state_d;
      job_elem_q   <= job_elem_d;
      job_cancel_q <= job_cancel_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_jac_q <= '0;
    end else if (job_start) begin
      job_jac_q <= job_pick_jac;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  for (genvar e = 0; e < NUM_ELEMENTS; e++) begin : g_apply
    assign job_bank_apply[e] = job_result && !job_cancel_q && bank_job_wanted[e]
                            && job_elem_q == ELEM_W'(unsigned'(e))
                            && job_elem_q == seq_ctrl_obs_elem && seq_ctrl_obs_settled;
  end

  assign ctrl_jac_req.valid   = job_state_q == JOB_REQ;
  assign ctrl_jac_req.elem    = job_elem_q;
  assign ctrl_jac_req.jac     = job_jac_q;
  assign ctrl_seq_jac_pending = job_state_q != JOB_IDLE || |bank_job_wanted;

endmodule
