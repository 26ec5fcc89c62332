// =============================================================================
// nsd_solver_divide.sv
// Dividend alignment, saturation and the radix-4 divider
// =============================================================================

module nsd_solver_divide
  import nsd_solver_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     prepare,
    input logic                     check,
    input logic                     fraction,
    input logic        [ SUM_W-1:0] numer,
    input logic signed [ EXP_W-1:0] shift,
    input logic        [MANT_W-1:0] denom,

    output logic              divide_done,
    output logic [MANT_W-1:0] divide_quotient
);

  // ---------------------------------------------------------------------------
  // Dividend
  // ---------------------------------------------------------------------------
  logic [ LEN_W-1:0] numer_length;
  logic              overflow;
  logic [WIDE_W-1:0] dividend;

  assign numer_length = sum_length(signed'(numer));

  always_comb begin
    overflow = 1'b0;
    dividend = '0;
    if (shift >= 0) begin
      overflow = (numer != '0) &&
          ((shift > EXP_W'(WIDE_W)) || (to_exp(numer_length) + shift > EXP_W'(WIDE_W)));
      dividend = WIDE_W'(numer) << unsigned'(shift[LEN_W-1:0]);
    end else if (shift > -EXP_W'(SUM_W)) begin
      dividend = WIDE_W'(numer >> unsigned'(-shift));
    end
  end

  logic [WIDE_W-1:0] dividend_q;
  logic [MANT_W-1:0] denom_q;
  logic              fraction_q;
  logic              zero_q;
  logic              overflow_q;

  always_ff @(posedge clk) begin
    if (prepare) begin
      dividend_q <= dividend;
      denom_q    <= denom;
      fraction_q <= fraction;
      zero_q     <= (numer == '0);
      overflow_q <= overflow;
    end
  end

  // ---------------------------------------------------------------------------
  // Early results
  // ---------------------------------------------------------------------------
  // A zero numerator or a fraction that would reach 2^17 is decided here. The
  // divider still runs, so that every quotient takes the same time, and its
  // result is then ignored because the precondition may not hold.
  logic              saturate;
  logic              done;
  logic [MANT_W-1:0] quotient;
  logic              early_q;
  logic [MANT_W-1:0] early_value_q;
  logic [MANT_W-1:0] quotient_q;

  assign saturate = fraction_q &&
                    (overflow_q || (denom_q == '0) ||
                     (dividend_q >= (WIDE_W'(denom_q) << FRAC_LIMIT)));

  always_ff @(posedge clk) begin
    if (check) begin
      early_q       <= zero_q || saturate;
      early_value_q <= zero_q ? '0 : MANT_W'(1 << FRAC_LIMIT);
    end
    if (done) begin
      quotient_q <= early_q ? early_value_q : quotient;
    end
  end

  nsd_div_radix4 #(
      .QUOTIENT_W(MANT_W),
      .DIVISOR_W (MANT_W)
  ) u_div_radix4 (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (check),
      .dividend(dividend_q),
      .divisor (denom_q),
      .done    (done),
      .quotient(quotient)
  );

  assign divide_done     = done;
  assign divide_quotient = quotient_q;

endmodule
