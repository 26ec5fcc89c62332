// =============================================================================
// nsd_solver_norm.sv
// Block-floating normalization of the window sums
// =============================================================================

module nsd_solver_norm
  import nsd_pkg::*;
  import nsd_solver_pkg::*;
(
    input logic clk,

    input logic      length_en,
    input logic      exponent_en,
    // The tag travels with the result, not through normalization.
    /* verilator lint_off UNUSEDSIGNAL */
    input snapshot_t corr_snap,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic signed [MANT_W-1:0] norm_a,
    output logic signed [MANT_W-1:0] norm_b_re,
    output logic signed [MANT_W-1:0] norm_b_im,
    output logic signed [MANT_W-1:0] norm_c,
    output logic signed [MANT_W-1:0] norm_c1_re,
    output logic signed [MANT_W-1:0] norm_c1_im,
    output logic signed [MANT_W-1:0] norm_c2_re,
    output logic signed [MANT_W-1:0] norm_c2_im,
    output logic signed [MANT_W-1:0] norm_py,
    output logic signed [MANT_W-1:0] norm_a_low,
    output logic signed [MANT_W-1:0] norm_b_re_low,
    output logic signed [MANT_W-1:0] norm_b_im_low,
    output logic signed [MANT_W-1:0] norm_c1_re_low,
    output logic signed [MANT_W-1:0] norm_c1_im_low,
    output logic signed [MANT_W-1:0] norm_c2_re_low,
    output logic signed [MANT_W-1:0] norm_c2_im_low,
    output logic signed [ EXP_W-1:0] norm_column_shift,
    output logic signed [ EXP_W-1:0] norm_gram_exp,
    output logic signed [ EXP_W-1:0] norm_cross_exp,
    output logic signed [ EXP_W-1:0] norm_py_exp,
    output logic                     norm_gram_zero
);

  localparam int SNAP_W = ACC_W + 1;
  localparam int EXT_W = SNAP_W + LOW_W;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [LEN_W-1:0] bit_length(input logic [ACC_W-1:0] value);
    bit_length = '0;
    for (int i = 0; i < ACC_W; i++) begin
      if (value[i]) begin
        bit_length = LEN_W'(unsigned'(i + 1));
      end
    end
  endfunction

  function automatic logic [ACC_W-1:0] ones_magnitude(input logic signed [ACC_W-1:0] value);
    return unsigned'(value) ^ {ACC_W{value[ACC_W-1]}};
  endfunction

  function automatic logic signed [MANT_W-1:0] shift_floor(input logic signed [SNAP_W-1:0] value,
                                                           input logic signed [EXP_W-1:0] amount);
    // Only the low mantissa bits are kept, the caller has bounded the rest.
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [SNAP_W-1:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    if (amount >= 0) begin
      shifted = (amount >= EXP_W'(SNAP_W)) ? signed'({SNAP_W{value[SNAP_W-1]}}) : value >>> amount;
    end else begin
      shifted = (-amount >= EXP_W'(MANT_W)) ? signed'(SNAP_W'(0)) : value <<< (-amount);
    end
    return MANT_W'(shifted);
  endfunction

  // The 23 bits below the mantissa, floor(value * 2^(23 - amount)) mod 2^23.
  // A left shift leaves them zero.
  function automatic logic signed [MANT_W-1:0] low_bits(input logic signed [SNAP_W-1:0] value,
                                                        input logic signed [EXP_W-1:0] amount);
    // Only the bits below the mantissa are kept.
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [EXT_W-1:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    if (amount <= 0) begin
      shifted = '0;
    end else if (amount >= EXP_W'(EXT_W)) begin
      shifted = signed'({EXT_W{value[SNAP_W-1]}});
    end else begin
      shifted = signed'({value, LOW_W'(0)}) >>> amount;
    end
    return signed'(MANT_W'(shifted[LOW_W-1:0]));
  endfunction

  function automatic logic signed [SNAP_W-1:0] widen_unsigned(input logic [ACC_W-1:0] value);
    return signed'({1'b0, value});
  endfunction

  function automatic logic signed [SNAP_W-1:0] widen_signed(input logic signed [ACC_W-1:0] value);
    return SNAP_W'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1, signed lengths
  // ---------------------------------------------------------------------------
  logic [LEN_W-1:0] len_a_q;
  logic [LEN_W-1:0] len_c_q;
  logic [LEN_W-1:0] len_c1_q;
  logic [LEN_W-1:0] len_c2_q;
  logic [LEN_W-1:0] len_py_q;

  always_ff @(posedge clk) begin
    if (length_en) begin
      len_a_q  <= bit_length(corr_snap.a);
      len_c_q  <= bit_length(corr_snap.c);
      len_c1_q <= bit_length(ones_magnitude(corr_snap.c1_re) | ones_magnitude(corr_snap.c1_im));
      len_c2_q <= bit_length(ones_magnitude(corr_snap.c2_re) | ones_magnitude(corr_snap.c2_im));
      len_py_q <= bit_length(corr_snap.py);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2, column shift and group exponents
  // ---------------------------------------------------------------------------
  logic signed [EXP_W-1:0] column_shift;
  logic signed [EXP_W-1:0] len_c2_scaled;
  logic signed [EXP_W-1:0] gram_exp;
  logic signed [EXP_W-1:0] cross_exp;

  assign column_shift = (to_exp(len_a_q) - to_exp(len_c_q)) >>> 1;
  assign len_c2_scaled = to_exp(len_c2_q) + column_shift;
  assign gram_exp = to_exp(len_a_q) - EXP_W'(MANT_TOP);
  assign cross_exp = ((to_exp(
      len_c1_q
  ) > len_c2_scaled) ? to_exp(
      len_c1_q
  ) : len_c2_scaled) - EXP_W'(MANT_TOP);

  logic signed [EXP_W-1:0] column_shift_q;
  logic signed [EXP_W-1:0] gram_exp_q;
  logic signed [EXP_W-1:0] cross_exp_q;
  logic signed [EXP_W-1:0] py_exp_q;
  logic signed [EXP_W-1:0] b_shift_q;
  logic signed [EXP_W-1:0] c_shift_q;
  logic signed [EXP_W-1:0] c2_shift_q;
  logic                    gram_zero_q;

  always_ff @(posedge clk) begin
    if (exponent_en) begin
      column_shift_q <= column_shift;
      gram_exp_q  <= gram_exp;
      cross_exp_q <= cross_exp;
      py_exp_q    <= to_exp(len_py_q) - EXP_W'(MANT_TOP);
      b_shift_q   <= gram_exp - column_shift;
      c_shift_q   <= gram_exp - (column_shift <<< 1);
      c2_shift_q  <= cross_exp - column_shift;
      gram_zero_q <= (len_a_q == '0) || (len_c_q == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3, mantissas
  // ---------------------------------------------------------------------------
  assign norm_a            = shift_floor(widen_unsigned(corr_snap.a), gram_exp_q);
  assign norm_b_re         = shift_floor(widen_signed(corr_snap.b_re), b_shift_q);
  assign norm_b_im         = shift_floor(widen_signed(corr_snap.b_im), b_shift_q);
  assign norm_c            = shift_floor(widen_unsigned(corr_snap.c), c_shift_q);
  assign norm_c1_re        = shift_floor(widen_signed(corr_snap.c1_re), cross_exp_q);
  assign norm_c1_im        = shift_floor(widen_signed(corr_snap.c1_im), cross_exp_q);
  assign norm_c2_re        = shift_floor(widen_signed(corr_snap.c2_re), c2_shift_q);
  assign norm_c2_im        = shift_floor(widen_signed(corr_snap.c2_im), c2_shift_q);
  assign norm_py           = shift_floor(widen_unsigned(corr_snap.py), py_exp_q);

  assign norm_a_low        = low_bits(widen_unsigned(corr_snap.a), gram_exp_q);
  assign norm_b_re_low     = low_bits(widen_signed(corr_snap.b_re), b_shift_q);
  assign norm_b_im_low     = low_bits(widen_signed(corr_snap.b_im), b_shift_q);
  assign norm_c1_re_low    = low_bits(widen_signed(corr_snap.c1_re), cross_exp_q);
  assign norm_c1_im_low    = low_bits(widen_signed(corr_snap.c1_im), cross_exp_q);
  assign norm_c2_re_low    = low_bits(widen_signed(corr_snap.c2_re), c2_shift_q);
  assign norm_c2_im_low    = low_bits(widen_signed(corr_snap.c2_im), c2_shift_q);

  assign norm_column_shift = column_shift_q;
  assign norm_gram_exp     = gram_exp_q;
  assign norm_cross_exp    = cross_exp_q;
  assign norm_py_exp       = py_exp_q;
  assign norm_gram_zero    = gram_zero_q;

endmodule
