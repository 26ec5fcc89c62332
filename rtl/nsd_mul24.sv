// =============================================================================
// nsd_mul24.sv
// Pipelined signed 24x24 multiplier with tag
// =============================================================================

module nsd_mul24 #(
    parameter int TAG_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                    in_valid,
    input logic signed [     23:0] in_a,
    input logic signed [     23:0] in_b,
    input logic        [TAG_W-1:0] in_tag,

    output logic                    out_valid,
    output logic signed [     47:0] out_product,
    output logic        [TAG_W-1:0] out_tag
);

  localparam int HALF_W = 12;

  // ---------------------------------------------------------------------------
  // Stage 1, operands
  // ---------------------------------------------------------------------------
  logic                    valid_s1;
  logic signed [     23:0] a_s1;
  logic signed [     23:0] b_s1;
  logic        [TAG_W-1:0] tag_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      a_s1   <= in_a;
      b_s1   <= in_b;
      tag_s1 <= in_tag;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2, two 24x12 partial products
  // ---------------------------------------------------------------------------
  // The low half of b is taken as unsigned and the high half as signed, so
  // a*b = (a*b_high << 12) + a*b_low exactly.
  logic                    valid_s2;
  logic signed [     36:0] low_s2;
  logic signed [     35:0] high_s2;
  logic        [TAG_W-1:0] tag_s2;
  logic signed [     36:0] low_product;
  logic signed [     35:0] high_product;

  assign low_product  = 37'(a_s1) * 37'($signed({1'b0, b_s1[HALF_W-1:0]}));
  assign high_product = 36'(a_s1) * 36'($signed(b_s1[23:HALF_W]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      low_s2  <= low_product;
      high_s2 <= high_product;
      tag_s2  <= tag_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3, final sum
  // ---------------------------------------------------------------------------
  logic                    valid_s3;
  logic signed [     47:0] product_s3;
  logic        [TAG_W-1:0] tag_s3;
  logic signed [     47:0] product_sum;

  assign product_sum = (48'(high_s2) <<< HALF_W) + 48'(low_s2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      product_s3 <= product_sum;
      tag_s3     <= tag_s2;
    end
  end

  assign out_valid   = valid_s3;
  assign out_product = product_s3;
  assign out_tag     = tag_s3;

endmodule
