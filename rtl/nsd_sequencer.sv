// =============================================================================
// nsd_sequencer.sv
// Run and hold, element modes, load grants, window enable
// =============================================================================

module nsd_sequencer
  import nsd_pkg::*;
#(
  parameter int NUM_ELEMENTS = 1
) (
  input  logic                            clk,
  input  logic                            rst_n,
  input  cfg_t                            cfg,

  input  logic                            tx_en,
  input  logic                            load_strobe,

  input  logic                            fe_seq_busy,
  input  logic                            qual_seq_busy,
  input  logic                            corr_seq_busy,
  input  logic                            solver_busy,
  input  verdict_t                        qual_verdict,
  input  result_t                         solver_result,

  input  logic [NUM_ELEMENTS-1:0]         ctrl_seq_ident_done,
  input  logic [NUM_ELEMENTS-1:0]         ctrl_seq_ident_fail,
  input  logic [NUM_ELEMENTS-1:0]         ctrl_seq_converge,
  input  logic [NUM_ELEMENTS-1:0]         ctrl_seq_rollback,
  input  logic [NUM_ELEMENTS-1:0]         ctrl_seq_load_pending,
  input  logic [NUM_ELEMENTS-1:0]         ctrl_seq_restore_pending,
  input  logic                            ctrl_seq_busy,
  input  logic                            ctrl_seq_jac_pending,

  output mode_e [NUM_ELEMENTS-1:0]        seq_ctrl_mode,
  output logic [NUM_ELEMENTS-1:0]         seq_ctrl_enable,
  output logic [NUM_ELEMENTS-1:0]         seq_ctrl_ident_start,
  output logic [NUM_ELEMENTS-1:0]         seq_ctrl_abandon,
  output logic                            seq_ctrl_run,
  output logic [NUM_ELEMENTS-1:0]         seq_ctrl_grant,
  output logic [ELEM_W-1:0]               seq_ctrl_obs_elem,
  output logic                            seq_ctrl_obs_settled,

  output logic                            seq_fe_win_en,
  output logic [ELEM_W-1:0]               seq_fe_elem,
  output logic                            seq_fe_blank_start,

  output logic [ELEM_W-1:0]               obs_sel,
  output logic [SKEW_W-1:0]               obs_skew,

  output seq_status_t                     seq_status,
  output logic [NUM_ELEMENTS-1:0]         seq_enable_refused
);

endmodule
