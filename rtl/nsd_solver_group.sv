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
    input logic signed [NUM_W-1:0] in0,
    input logic signed [NUM_W-1:0] in1,
    input logic signed [NUM_W-1:0] in2,
    input logic signed [NUM_W-1:0] in3,

    output logic signed [MANT_W-1:0] out0,
    output logic signed [MANT_W-1:0] out1,
    output logic signed [MANT_W-1:0] out2,
    output logic signed [MANT_W-1:0] out3,
    output logic signed [ EXP_W-1:0] group_exp
);

  // ---------------------------------------------------------------------------
  // Group length
  // ---------------------------------------------------------------------------
  logic        [NUM_LEN_W-1:0] length0;
  logic        [NUM_LEN_W-1:0] length1;
  logic        [NUM_LEN_W-1:0] length2;
  logic        [NUM_LEN_W-1:0] length3;
  logic        [NUM_LEN_W-1:0] length01;
  logic        [NUM_LEN_W-1:0] length23;
  logic        [NUM_LEN_W-1:0] length;
  logic signed [    EXP_W-1:0] group_exp_q;

  assign length0  = num_length(in0);
  assign length1  = num_length(in1);
  assign length2  = num_length(in2);
  assign length3  = num_length(in3);
  assign length01 = (length0 > length1) ? length0 : length1;
  assign length23 = (length2 > length3) ? length2 : length3;
  assign length   = (length01 > length23) ? length01 : length23;

  always_ff @(posedge clk) begin
    if (length_en) begin
      group_exp_q <= signed'(EXP_W'(length)) - top;
    end
  end

  // ---------------------------------------------------------------------------
  // Mantissas
  // ---------------------------------------------------------------------------
  assign out0      = num_shift(in0, group_exp_q);
  assign out1      = num_shift(in1, group_exp_q);
  assign out2      = num_shift(in2, group_exp_q);
  assign out3      = num_shift(in3, group_exp_q);
  assign group_exp = group_exp_q;

endmodule
