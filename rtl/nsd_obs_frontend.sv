// =============================================================================
// nsd_obs_frontend.sv
// Pair capture, DC removal, guards and window framing
// =============================================================================

module nsd_obs_frontend
  import nsd_pkg::*;
#(
  parameter int LOG2N_LOW = LOG2N_MIN
) (
  input  logic              clk,
  input  logic              rst_n,
  input  cfg_t              cfg,

  input  logic              adc_valid,
  input  sample_t           ref_i,
  input  sample_t           ref_q,
  input  sample_t           obs_i,
  input  sample_t           obs_q,
  input  logic              tx_en,

  input  logic              seq_fe_win_en,
  input  logic [ELEM_W-1:0] seq_fe_elem,
  input  logic              seq_fe_blank_start,
  input  logic              ctrl_fe_load,

  output sample_bus_t       fe_bus,
  output tail_event_t       fe_tail,
  output fe_status_t        fe_status,
  output logic              fe_seq_busy,
  output logic              fe_regs_open
);

endmodule
