// =============================================================================
// nsd_solver.sv
// Window solve for r3 and rho squared, Jacobian inversion
// =============================================================================

module nsd_solver
  import nsd_pkg::*;
(
  input  logic      clk,
  input  logic      rst_n,
  input  cfg_t      cfg,

  input  verdict_t  qual_verdict,
  input  logic      corr_snap_valid,
  input  snapshot_t corr_snap,
  output logic      solver_corr_release,

  input  jac_req_t  ctrl_jac_req,
  output logic      solver_jac_ready,

  output result_t   solver_result,
  output logic      solver_busy
);

endmodule
