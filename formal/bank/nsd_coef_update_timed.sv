// =============================================================================
// nsd_coef_update_timed.sv
// Update arithmetic stand-in with free values and latency
// =============================================================================

module nsd_coef_update
  import nsd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    ctrl_upd_start,
    /* verilator lint_off UNUSEDSIGNAL */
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

  // Undriven values become free values in every cycle in the proof script.
  // Only done is tied to a start, once per start and at any later cycle, which
  // covers every latency of the real arithmetic.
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

  logic                         running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else if (ctrl_upd_start) begin
      running_q <= 1'b1;
    end else if (upd_ctrl_done) begin
      running_q <= 1'b0;
    end
  end

  assign upd_ctrl_done   = running_q && !ctrl_upd_start && free_done;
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
