// =============================================================================
// nsd_solver_accumulate.sv
// Solver multiplier and product accumulators
// =============================================================================

module nsd_solver_accumulate
  import nsd_solver_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     issue,
    input logic signed [MANT_W-1:0] operand_a,
    input logic signed [MANT_W-1:0] operand_b,
    input op_tag_t                  issue_tag,

    output logic                    pass_finished,
    output sum_t        [ SUMS-1:0] sums,
    output logic signed [NUM_W-1:0] num_wide_re,
    output logic signed [NUM_W-1:0] num_wide_im
);

  // ---------------------------------------------------------------------------
  // Multiplier
  // ---------------------------------------------------------------------------
  logic               product_valid;
  op_tag_t            product_tag;
  logic signed [47:0] product;

  nsd_mul24 #(
      .TAG_W(TAG_W)
  ) u_mul24 (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (issue),
      .in_a       (operand_a),
      .in_b       (operand_b),
      .in_tag     (issue_tag),
      .out_valid  (product_valid),
      .out_product(product),
      .out_tag    (product_tag)
  );

  assign pass_finished = product_valid && product_tag.last;

  // ---------------------------------------------------------------------------
  // Product terms
  // ---------------------------------------------------------------------------
  // Operands stay within 2^23 in magnitude. The one product that reaches
  // 2^46, a square of -2^23, saturates so that every product fits 24 bits.
  logic                    product_full;
  logic signed [SUM_W-1:0] product_term;
  logic signed [SUM_W-1:0] signed_term;
  logic signed [NUM_W-1:0] wide_term;
  logic signed [NUM_W-1:0] signed_wide_term;

  assign product_full = !product[47] && product[46];
  assign product_term = product_full ? SUM_W'(24'sh7fffff) : SUM_W'(signed'(product[47:PROD_SHIFT]));
  assign signed_term = product_tag.sub ? -product_term : product_term;
  assign wide_term = product_tag.whole ? NUM_W'(product) : NUM_W'(signed'(product[47:PROD_SHIFT]));
  assign signed_wide_term = product_tag.sub ? -wide_term : wide_term;

  // ---------------------------------------------------------------------------
  // Accumulators
  // ---------------------------------------------------------------------------
  sum_t                    sums_q        [SUMS];
  logic signed [NUM_W-1:0] num_wide_re_q;
  logic signed [NUM_W-1:0] num_wide_im_q;

  always_ff @(posedge clk) begin
    if (product_valid && !product_tag.wide) begin
      for (int i = 0; i < SUMS; i++) begin
        if (product_tag.dst == sum_e'(i)) begin
          sums_q[i] <= product_tag.load ? signed_term : sums_q[i] + signed_term;
        end
        if (product_tag.copy && (product_tag.copy_dst == sum_e'(i))) begin
          sums_q[i] <= signed_term;
        end
      end
    end

    if (product_valid && product_tag.wide) begin
      if (product_tag.dst == SUM_NUM_RE) begin
        num_wide_re_q <= product_tag.load ? signed_wide_term : num_wide_re_q + signed_wide_term;
      end
      if (product_tag.dst == SUM_NUM_IM) begin
        num_wide_im_q <= product_tag.load ? signed_wide_term : num_wide_im_q + signed_wide_term;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < SUMS; i++) begin
      sums[i] = sums_q[i];
    end
  end

  assign num_wide_re = num_wide_re_q;
  assign num_wide_im = num_wide_im_q;

endmodule
