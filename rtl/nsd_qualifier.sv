// =============================================================================
// nsd_qualifier.sv
// Window statistics, limits and one verdict per window
// =============================================================================

module nsd_qualifier
  import nsd_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,
  input  cfg_t                  cfg,

  input  sample_bus_t           fe_bus,
  input  tail_event_t           fe_tail,
  input  corr_close_t           corr_close,

  input  logic [HIST_BIN_W-1:0] regs_qual_hist_addr,
  output logic [COUNT_W-1:0]    qual_regs_hist_data,

  output verdict_t              qual_verdict,
  output qual_stats_t           qual_stats,
  output logic                  qual_seq_busy
);

endmodule
