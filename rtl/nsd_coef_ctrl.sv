// =============================================================================
// nsd_coef_ctrl.sv
// Coefficient banks, identification, NLMS update, DAC output stage
// =============================================================================

module nsd_coef_ctrl
  import nsd_pkg::*;
#(
  parameter int NUM_ELEMENTS = 1
) (
  input  logic                                    clk,
  input  logic                                    rst_n,
  input  cfg_t                                    cfg,

  input  result_t                                 solver_result,
  output jac_req_t                                ctrl_jac_req,
  input  logic                                    solver_jac_ready,
  input  logic [SEQ_W-1:0]                        fe_next_seq,

  input  mode_e [NUM_ELEMENTS-1:0]                seq_ctrl_mode,
  input  logic [NUM_ELEMENTS-1:0]                 seq_ctrl_enable,
  input  logic [NUM_ELEMENTS-1:0]                 seq_ctrl_ident_start,
  input  logic [NUM_ELEMENTS-1:0]                 seq_ctrl_abandon,
  input  logic                                    seq_ctrl_run,
  input  logic [NUM_ELEMENTS-1:0]                 seq_ctrl_grant,
  input  logic [ELEM_W-1:0]                       seq_ctrl_obs_elem,
  input  logic                                    seq_ctrl_obs_settled,

  output logic [NUM_ELEMENTS-1:0]                 ctrl_seq_ident_done,
  output logic [NUM_ELEMENTS-1:0]                 ctrl_seq_ident_fail,
  output logic [NUM_ELEMENTS-1:0]                 ctrl_seq_converge,
  output logic [NUM_ELEMENTS-1:0]                 ctrl_seq_rollback,
  output logic [NUM_ELEMENTS-1:0]                 ctrl_seq_load_pending,
  output logic [NUM_ELEMENTS-1:0]                 ctrl_seq_restore_pending,
  output logic                                    ctrl_seq_busy,
  output logic                                    ctrl_seq_jac_pending,

  output logic [NUM_ELEMENTS-1:0][CODE_W-1:0]     dac_i,
  output logic [NUM_ELEMENTS-1:0][CODE_W-1:0]     dac_q,
  output logic [NUM_ELEMENTS-1:0]                 dac_load,

  output bank_status_t [NUM_ELEMENTS-1:0]         ctrl_bank_status,
  output logic [NUM_ELEMENTS-1:0][EVENT_CNT_W-1:0] ctrl_load_count,
  output ctrl_event_t                             ctrl_event
);

endmodule
