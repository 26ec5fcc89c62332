// =============================================================================
// nsd_coef_update_free.sv
// Unconstrained stand-in for the update arithmetic
// =============================================================================

module nsd_coef_update
  import nsd_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n,

    input logic                    ctrl_upd_start,
    input logic signed [ R3_W-1:0] ctrl_upd_r3_re,
    input logic signed [ R3_W-1:0] ctrl_upd_r3_im,
    input kmat_t                   ctrl_upd_kinv,
    input logic signed [RES_W-1:0] ctrl_upd_res_i,
    input logic signed [RES_W-1:0] ctrl_upd_res_q,
    input logic        [      2:0] ctrl_upd_mu_log2,
    input logic signed [ERR_W-1:0] ctrl_upd_filt_i,
    input logic signed [ERR_W-1:0] ctrl_upd_filt_q,
    input logic                    ctrl_upd_filt_load,
    input logic        [      2:0] ctrl_upd_keff,
    input logic                    ctrl_upd_track,
    input logic        [     15:0] ctrl_upd_floor_f,
    input logic        [      2:0] ctrl_upd_floor_shift,
    input logic        [      2:0] ctrl_upd_floor_gain,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                         upd_ctrl_done,
    output logic signed [     ERR_W-1:0] upd_ctrl_err_i,
    output logic signed [     ERR_W-1:0] upd_ctrl_err_q,
    output logic signed [CODE_ACC_W-1:0] upd_ctrl_acc_i,
    output logic signed [CODE_ACC_W-1:0] upd_ctrl_acc_q,
    output logic signed [     ERR_W-1:0] upd_ctrl_filt_i,
    output logic signed [     ERR_W-1:0] upd_ctrl_filt_q,
    output logic        [  METRIC_W-1:0] upd_ctrl_metric,
    output logic        [  METRIC_W-1:0] upd_ctrl_fmetric,
    output logic        [  METRIC_W-1:0] upd_ctrl_floor
);

  // The free values have no driver. The proof script turns every undriven
  // value into a new free value in each cycle.
  logic                         free_done;
  logic signed [     ERR_W-1:0] free_err_i;
  logic signed [     ERR_W-1:0] free_err_q;
  logic signed [CODE_ACC_W-1:0] free_acc_i;
  logic signed [CODE_ACC_W-1:0] free_acc_q;
  logic signed [     ERR_W-1:0] free_filt_i;
  logic signed [     ERR_W-1:0] free_filt_q;
  logic        [  METRIC_W-1:0] free_metric;
  logic        [  METRIC_W-1:0] free_fmetric;
  logic        [  METRIC_W-1:0] free_floor;

  assign upd_ctrl_done   = free_done;
  assign upd_ctrl_err_i  = free_err_i;
  assign upd_ctrl_err_q  = free_err_q;
  assign upd_ctrl_acc_i  = free_acc_i;
  assign upd_ctrl_acc_q  = free_acc_q;
  assign upd_ctrl_filt_i = free_filt_i;
  assign upd_ctrl_filt_q = free_filt_q;
  assign upd_ctrl_metric = free_metric;
  assign upd_ctrl_fmetric = free_fmetric;
  assign upd_ctrl_floor = free_floor;

endmodule
