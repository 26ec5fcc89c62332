// =============================================================================
// nsd_solver_fit.sv
// Poor-fit and range comparisons without division
// =============================================================================

module nsd_solver_fit
  import nsd_solver_pkg::*;
(
    input logic clk,

    input logic                    test_en,
    input logic signed [SUM_W-1:0] fit_q,
    input logic        [SUM_W-2:0] fit_lm,
    input logic signed [EXP_W-1:0] fit_exp,
    input logic signed [SUM_W-1:0] p_re,
    input logic signed [SUM_W-1:0] p_im,
    input logic        [SUM_W-2:0] den_power,
    input logic signed [EXP_W-1:0] r3_exp,

    output logic fit_none,
    output logic poor_fit,
    output logic out_of_range
);

  localparam int CMP_W = 58;
  localparam int SHIFT_W = 5;
  localparam int SHIFT_CAP = 31;
  localparam int RANGE_W = SUM_W + SHIFT_CAP;

  // ---------------------------------------------------------------------------
  // Shift amounts
  // ---------------------------------------------------------------------------
  // Beyond a shift of 31 neither outcome changes. q is below 2^25 and lm lies
  // in [32, 2^23] for any window with Py > 0, and |p| and dd are below 2^26.
  logic        [SHIFT_W-1:0] fit_left;
  logic        [SHIFT_W-1:0] fit_right;
  logic signed [  EXP_W-1:0] range_exp;
  logic        [SHIFT_W-1:0] range_left;
  logic        [SHIFT_W-1:0] range_right;

  assign range_exp = r3_exp + EXP_W'(2);

  always_comb begin
    fit_left    = '0;
    fit_right   = '0;
    range_left  = '0;
    range_right = '0;
    if (fit_exp < -EXP_W'(SHIFT_CAP)) begin
      fit_left = SHIFT_W'(unsigned'(SHIFT_CAP));
    end else if (fit_exp < 0) begin
      fit_left = SHIFT_W'(unsigned'(-fit_exp));
    end else if (fit_exp > EXP_W'(SHIFT_CAP)) begin
      fit_right = SHIFT_W'(unsigned'(SHIFT_CAP));
    end else begin
      fit_right = SHIFT_W'(unsigned'(fit_exp));
    end
    if (range_exp < -EXP_W'(SHIFT_CAP)) begin
      range_right = SHIFT_W'(unsigned'(SHIFT_CAP));
    end else if (range_exp < 0) begin
      range_right = SHIFT_W'(unsigned'(-range_exp));
    end else if (range_exp > EXP_W'(SHIFT_CAP)) begin
      range_left = SHIFT_W'(unsigned'(SHIFT_CAP));
    end else begin
      range_left = SHIFT_W'(unsigned'(range_exp));
    end
  end

  // ---------------------------------------------------------------------------
  // Aligned operands
  // ---------------------------------------------------------------------------
  logic               fit_none_q;
  logic [  CMP_W-1:0] fit_lhs_q;
  logic [  CMP_W-1:0] fit_rhs_q;
  logic [RANGE_W-1:0] range_re_q;
  logic [RANGE_W-1:0] range_im_q;
  logic [RANGE_W-1:0] range_den_q;

  always_ff @(posedge clk) begin
    if (test_en) begin
      fit_none_q  <= (fit_q <= 0);
      fit_lhs_q   <= CMP_W'(unsigned'(fit_q[SUM_W-2:0])) << fit_left;
      fit_rhs_q   <= CMP_W'(fit_lm) << fit_right;
      range_re_q  <= RANGE_W'(sum_magnitude(p_re)) << range_left;
      range_im_q  <= RANGE_W'(sum_magnitude(p_im)) << range_left;
      range_den_q <= RANGE_W'(den_power) << range_right;
    end
  end

  // ---------------------------------------------------------------------------
  // Comparisons
  // ---------------------------------------------------------------------------
  assign fit_none     = fit_none_q;
  assign poor_fit     = fit_none_q || (fit_lhs_q < fit_rhs_q);
  assign out_of_range = (range_re_q >= range_den_q) || (range_im_q >= range_den_q);

endmodule
