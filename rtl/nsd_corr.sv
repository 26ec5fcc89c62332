// =============================================================================
// nsd_corr.sv
// Correlation engine, nine accumulators and window snapshot
// =============================================================================

module nsd_corr
  import nsd_pkg::*;
(
  input  logic        clk,
  input  logic        rst_n,

  input  sample_bus_t fe_bus,

  output corr_close_t corr_close,
  output logic        corr_snap_valid,
  output snapshot_t   corr_snap,
  input  logic        solver_corr_release,
  output logic        corr_seq_busy
);

endmodule
