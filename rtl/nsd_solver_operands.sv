// =============================================================================
// nsd_solver_operands.sv
// Solver mantissa registers and multiplier operand select
// =============================================================================

module nsd_solver_operands
  import nsd_pkg::*;
  import nsd_solver_pkg::*;
(
    input logic clk,

    // Thresholds, sampled at a start
    input logic        sample_cfg,
    input logic [15:0] cfg_det_tau,
    input logic [15:0] cfg_resid_max,
    input logic [15:0] cfg_jac_tau,

    // Window mantissas from normalization
    input logic                     load_window,
    input logic signed [MANT_W-1:0] norm_a,
    input logic signed [MANT_W-1:0] norm_b_re,
    input logic signed [MANT_W-1:0] norm_b_im,
    input logic signed [MANT_W-1:0] norm_c,
    input logic signed [MANT_W-1:0] norm_c1_re,
    input logic signed [MANT_W-1:0] norm_c1_im,
    input logic signed [MANT_W-1:0] norm_c2_re,
    input logic signed [MANT_W-1:0] norm_c2_im,
    input logic signed [MANT_W-1:0] norm_py,
    input logic signed [MANT_W-1:0] norm_a_low,
    input logic signed [MANT_W-1:0] norm_b_re_low,
    input logic signed [MANT_W-1:0] norm_b_im_low,
    input logic signed [MANT_W-1:0] norm_c1_re_low,
    input logic signed [MANT_W-1:0] norm_c1_im_low,
    input logic signed [MANT_W-1:0] norm_c2_re_low,
    input logic signed [MANT_W-1:0] norm_c2_im_low,

    // Jacobian entries at a job start
    input logic  load_job,
    input jmat_t job_jac,

    // Group normalizer results
    input logic                     load_jac,
    input logic                     load_det,
    input logic                     load_num_den,
    input logic                     load_num_alone,
    input logic signed [MANT_W-1:0] group_out0,
    input logic signed [MANT_W-1:0] group_out1,
    input logic signed [MANT_W-1:0] group_out2,
    input logic signed [MANT_W-1:0] group_out3,

    // Reciprocal of det(J) with the sign of det(J)
    input logic              load_recip,
    input logic              recip_negative,
    input logic [MANT_W-1:0] recip,

    // Sums read back as operands, low mantissa bits
    input logic signed [MANT_W-1:0] sum_ac,
    input logic signed [MANT_W-1:0] sum_dp,

    input  operand_e                 select_a,
    input  operand_e                 select_b,
    output logic signed [MANT_W-1:0] operand_a,
    output logic signed [MANT_W-1:0] operand_b,

    output logic signed [MANT_W-1:0] operands_j00,
    output logic signed [MANT_W-1:0] operands_j01,
    output logic signed [MANT_W-1:0] operands_j10,
    output logic signed [MANT_W-1:0] operands_j11,
    output logic        [MANT_W-1:0] operands_det
);

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  // A, B and C hold j00, j01, j10 and j11 during a Jacobian job.
  logic signed [MANT_W-1:0] a_q;
  logic signed [MANT_W-1:0] b_re_q;
  logic signed [MANT_W-1:0] b_im_q;
  logic signed [MANT_W-1:0] c_q;
  logic signed [MANT_W-1:0] c1_re_q;
  logic signed [MANT_W-1:0] c1_im_q;
  logic signed [MANT_W-1:0] c2_re_q;
  logic signed [MANT_W-1:0] c2_im_q;
  logic signed [MANT_W-1:0] py_q;
  logic signed [MANT_W-1:0] a_low_q;
  logic signed [MANT_W-1:0] b_re_low_q;
  logic signed [MANT_W-1:0] b_im_low_q;
  logic signed [MANT_W-1:0] c1_re_low_q;
  logic signed [MANT_W-1:0] c1_im_low_q;
  logic signed [MANT_W-1:0] c2_re_low_q;
  logic signed [MANT_W-1:0] c2_im_low_q;
  logic signed [MANT_W-1:0] det_q;
  logic signed [MANT_W-1:0] num_shared_re_q;
  logic signed [MANT_W-1:0] num_shared_im_q;
  logic signed [MANT_W-1:0] den_re_q;
  logic signed [MANT_W-1:0] den_im_q;
  logic signed [MANT_W-1:0] num_alone_re_q;
  logic signed [MANT_W-1:0] num_alone_im_q;
  logic signed [MANT_W-1:0] recip_q;
  logic signed [MANT_W-1:0] recip_neg_q;
  logic        [      15:0] det_tau_q;
  logic        [      15:0] resid_max_q;
  logic        [      15:0] jac_tau_q;

  always_ff @(posedge clk) begin
    if (sample_cfg) begin
      det_tau_q   <= cfg_det_tau;
      resid_max_q <= cfg_resid_max;
      jac_tau_q   <= cfg_jac_tau;
    end

    if (load_window) begin
      a_q         <= norm_a;
      b_re_q      <= norm_b_re;
      b_im_q      <= norm_b_im;
      c_q         <= norm_c;
      c1_re_q     <= norm_c1_re;
      c1_im_q     <= norm_c1_im;
      c2_re_q     <= norm_c2_re;
      c2_im_q     <= norm_c2_im;
      py_q        <= norm_py;
      a_low_q     <= norm_a_low;
      b_re_low_q  <= norm_b_re_low;
      b_im_low_q  <= norm_b_im_low;
      c1_re_low_q <= norm_c1_re_low;
      c1_im_low_q <= norm_c1_im_low;
      c2_re_low_q <= norm_c2_re_low;
      c2_im_low_q <= norm_c2_im_low;
    end else if (load_job) begin
      a_q    <= job_jac.j00;
      b_re_q <= job_jac.j01;
      b_im_q <= job_jac.j10;
      c_q    <= job_jac.j11;
    end else if (load_jac) begin
      a_q    <= group_out0;
      b_re_q <= group_out1;
      b_im_q <= group_out2;
      c_q    <= group_out3;
    end

    if (load_det) begin
      det_q <= group_out0;
    end

    if (load_num_den) begin
      num_shared_re_q <= group_out0;
      num_shared_im_q <= group_out1;
      den_re_q        <= group_out2;
      den_im_q        <= group_out3;
    end

    if (load_num_alone) begin
      num_alone_re_q <= group_out0;
      num_alone_im_q <= group_out1;
    end

    if (load_recip) begin
      recip_q     <= recip_negative ? -signed'(recip) : signed'(recip);
      recip_neg_q <= recip_negative ? signed'(recip) : -signed'(recip);
    end
  end

  // ---------------------------------------------------------------------------
  // Operand select
  // ---------------------------------------------------------------------------
  logic signed [MANT_W-1:0] bank[OPERANDS];

  always_comb begin
    for (int i = 0; i < OPERANDS; i++) begin
      bank[i] = '0;
    end
    bank[OP_A]             = a_q;
    bank[OP_B_RE]          = b_re_q;
    bank[OP_B_IM]          = b_im_q;
    bank[OP_C]             = c_q;
    bank[OP_C1_RE]         = c1_re_q;
    bank[OP_C1_IM]         = c1_im_q;
    bank[OP_C2_RE]         = c2_re_q;
    bank[OP_C2_IM]         = c2_im_q;
    bank[OP_PY]            = py_q;
    bank[OP_DET]           = det_q;
    bank[OP_NUM_SHARED_RE] = num_shared_re_q;
    bank[OP_NUM_SHARED_IM] = num_shared_im_q;
    bank[OP_DEN_RE]        = den_re_q;
    bank[OP_DEN_IM]        = den_im_q;
    bank[OP_RECIP]         = recip_q;
    bank[OP_RECIP_NEG]     = recip_neg_q;
    bank[OP_DET_TAU]       = signed'({1'b0, det_tau_q, 7'b0});
    bank[OP_RESID_MAX]     = signed'({1'b0, resid_max_q, 7'b0});
    bank[OP_JAC_TAU]       = signed'({1'b0, jac_tau_q, 7'b0});
    bank[OP_SUM_AC]        = sum_ac;
    bank[OP_SUM_DP]        = sum_dp;
    bank[OP_A_LO]          = a_low_q;
    bank[OP_B_RE_LO]       = b_re_low_q;
    bank[OP_B_IM_LO]       = b_im_low_q;
    bank[OP_C1_RE_LO]      = c1_re_low_q;
    bank[OP_C1_IM_LO]      = c1_im_low_q;
    bank[OP_C2_RE_LO]      = c2_re_low_q;
    bank[OP_C2_IM_LO]      = c2_im_low_q;
    bank[OP_NUM_RE]        = num_alone_re_q;
    bank[OP_NUM_IM]        = num_alone_im_q;
  end

  assign operand_a    = bank[select_a];
  assign operand_b    = bank[select_b];

  assign operands_j00 = a_q;
  assign operands_j01 = b_re_q;
  assign operands_j10 = b_im_q;
  assign operands_j11 = c_q;
  assign operands_det = unsigned'(det_q);

endmodule
