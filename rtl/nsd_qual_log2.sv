// =============================================================================
// nsd_qual_log2.sv
// Three-stage base-2 logarithm of an unsigned value
// =============================================================================

module nsd_qual_log2 #(
    parameter int VALUE_W = 33,
    parameter int LOG2_W  = 12
) (
    input logic clk,
    input logic rst_n,

    input logic               in_valid,
    input logic [VALUE_W-1:0] in_value,

    output logic              out_valid,
    output logic [LOG2_W-1:0] out_log2
);

  localparam int EXP_W = $clog2(VALUE_W);
  localparam int MANTISSA_W = 6;
  localparam int FRAC_W = 7;

  localparam logic [EXP_W-1:0] TOP_BIT = EXP_W'(VALUE_W - 1);

  logic                  valid_s1;
  logic [     EXP_W-1:0] exponent_s1;
  logic [   VALUE_W-1:0] value_s1;

  logic                  valid_s2;
  logic [     EXP_W-1:0] exponent_s2;
  logic [MANTISSA_W-1:0] mantissa_s2;

  logic [     EXP_W-1:0] leading_one;
  logic [    FRAC_W-1:0] log2_frac;

  // ---------------------------------------------------------------------------
  // Valid pipeline
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      valid_s2  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid_s1  <= in_valid;
      valid_s2  <= valid_s1;
      out_valid <= valid_s2;
    end
  end

  // ---------------------------------------------------------------------------
  // Leading-one detector
  // ---------------------------------------------------------------------------
  // A zero input gives exponent 0, the same as an input of one.
  always_comb begin
    leading_one = '0;
    for (int bit_index = 1; bit_index < VALUE_W; bit_index++) begin
      if (in_value[bit_index]) begin
        leading_one = EXP_W'(unsigned'(bit_index));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      exponent_s1 <= leading_one;
      value_s1    <= in_value;
    end
  end

  // ---------------------------------------------------------------------------
  // Mantissa
  // ---------------------------------------------------------------------------
  // Shift the leading one to the top bit and keep the six bits below it.
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      exponent_s2 <= exponent_s1;
      mantissa_s2 <= MANTISSA_W'((value_s1 << (TOP_BIT - exponent_s1))
                                 >> (VALUE_W - 1 - MANTISSA_W));
    end
  end

  // ---------------------------------------------------------------------------
  // Table and result
  // ---------------------------------------------------------------------------
  nsd_qual_log2_table u_table (
      .mantissa (mantissa_s2),
      .log2_frac(log2_frac)
  );

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      out_log2 <= (LOG2_W'(exponent_s2) << MANTISSA_W) + LOG2_W'(log2_frac);
    end
  end

endmodule
