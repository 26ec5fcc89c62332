// =============================================================================
// nsd_solver_group.sv
// Shared-exponent normalizer for up to four sums
// =============================================================================

module nsd_solver_group
  import nsd_solver_pkg::*;
(
    input logic clk,

    input logic                    length_en,
    input logic signed [EXP_W-1:0] top,
    input logic signed [SUM_W-1:0] in0,
    input logic signed [SUM_W-1:0] in1,
    input logic signed [SUM_W-1:0] in2,
    input logic signed [SUM_W-1:0] in3,

    output logic signed [MANT_W-1:0] out0,
    output logic signed [MANT_W-1:0] out1,
    output logic signed [MANT_W-1:0] out2,
    output logic signed [MANT_W-1:0] out3,
    output logic signed [ EXP_W-1:0] group_exp
);

  // ---------------------------------------------------------------------------
  // Group length
  // ---------------------------------------------------------------------------
  logic        [LEN_W-1:0] length01;
  logic        [LEN_W-1:0] length23;
  logic        [LEN_W-1:0] length;
  logic signed [EXP_W-1:0] group_exp_q;

  assign length01 = (sum_length(in0) > sum_length(in1)) ? sum_length(in0) : sum_length(in1);
  assign length23 = (sum_length(in2) > sum_length(in3)) ? sum_length(in2) : sum_length(in3);
  assign length   = (length01 > length23) ? length01 : length23;

  always_ff @(posedge clk) begin
    if (length_en) begin
      group_exp_q <= to_exp(length) - top;
    end
  end

  // ---------------------------------------------------------------------------
  // Mantissas
  // ---------------------------------------------------------------------------
  assign out0      = sum_shift(in0, group_exp_q);
  assign out1      = sum_shift(in1, group_exp_q);
  assign out2      = sum_shift(in2, group_exp_q);
  assign out3      = sum_shift(in3, group_exp_q);
  assign group_exp = group_exp_q;

endmodule
