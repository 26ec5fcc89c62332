// =============================================================================
// nsd_div_radix4.sv
// Radix-4 restoring divider, two quotient bits a cycle
// =============================================================================

module nsd_div_radix4 #(
    parameter int QUOTIENT_W = 24,
    parameter int DIVISOR_W  = 24
) (
    input logic clk,
    input logic rst_n,

    input logic                            start,
    input logic [DIVISOR_W+QUOTIENT_W-1:0] dividend,
    input logic [           DIVISOR_W-1:0] divisor,

    output logic                  done,
    output logic [QUOTIENT_W-1:0] quotient
);

  localparam int STEPS = QUOTIENT_W / 2;
  localparam int COUNT_W = $clog2(STEPS + 1);
  localparam int WIDE_W = DIVISOR_W + 2;

  localparam logic [COUNT_W-1:0] ONE_STEP = COUNT_W'(unsigned'(1));
  localparam logic [COUNT_W-1:0] ALL_STEPS = COUNT_W'(unsigned'(STEPS));

  // ---------------------------------------------------------------------------
  // Step control
  // ---------------------------------------------------------------------------
  logic [COUNT_W-1:0] steps_left_q;
  logic               done_q;
  logic               busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      steps_left_q <= '0;
      done_q       <= 1'b0;
    end else begin
      done_q <= (steps_left_q == ONE_STEP);
      if (start) begin
        steps_left_q <= ALL_STEPS;
      end else if (steps_left_q != '0) begin
        steps_left_q <= steps_left_q - ONE_STEP;
      end
    end
  end

  assign busy = (steps_left_q != '0);
  assign done = done_q;

  // ---------------------------------------------------------------------------
  // Quotient digit selection
  // ---------------------------------------------------------------------------
  // The partial remainder stays below the divisor, so four times it plus two
  // dividend bits stays below four divisors and the digit is 0 to 3.
  logic [ DIVISOR_W-1:0] remainder_q;
  logic [QUOTIENT_W-1:0] pending_q;
  logic [QUOTIENT_W-1:0] quotient_q;
  logic [    WIDE_W-1:0] divisor1_q;
  logic [    WIDE_W-1:0] divisor3_q;

  logic [    WIDE_W-1:0] shifted;
  logic [      WIDE_W:0] diff1;
  logic [      WIDE_W:0] diff2;
  logic [      WIDE_W:0] diff3;
  logic [           1:0] digit;
  // The new remainder is below the divisor, so its top two bits are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    WIDE_W-1:0] next_remainder;
  /* verilator lint_on UNUSEDSIGNAL */

  assign shifted = {remainder_q, pending_q[QUOTIENT_W-1-:2]};
  assign diff1   = {1'b0, shifted} - {1'b0, divisor1_q};
  assign diff2   = {1'b0, shifted} - {1'b0, divisor1_q[WIDE_W-2:0], 1'b0};
  assign diff3   = {1'b0, shifted} - {1'b0, divisor3_q};

  always_comb begin
    if (!diff3[WIDE_W]) begin
      digit          = 2'd3;
      next_remainder = diff3[WIDE_W-1:0];
    end else if (!diff2[WIDE_W]) begin
      digit          = 2'd2;
      next_remainder = diff2[WIDE_W-1:0];
    end else if (!diff1[WIDE_W]) begin
      digit          = 2'd1;
      next_remainder = diff1[WIDE_W-1:0];
    end else begin
      digit          = 2'd0;
      next_remainder = shifted;
    end
  end

  // ---------------------------------------------------------------------------
  // Remainder and quotient registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (start) begin
      remainder_q <= dividend[DIVISOR_W+QUOTIENT_W-1:QUOTIENT_W];
      pending_q   <= dividend[QUOTIENT_W-1:0];
      quotient_q  <= '0;
      divisor1_q  <= WIDE_W'(divisor);
      divisor3_q  <= WIDE_W'(divisor) + {1'b0, divisor, 1'b0};
    end else if (busy) begin
      remainder_q <= next_remainder[DIVISOR_W-1:0];
      pending_q   <= {pending_q[QUOTIENT_W-3:0], 2'b00};
      quotient_q  <= {quotient_q[QUOTIENT_W-3:0], digit};
    end
  end

  assign quotient = quotient_q;

endmodule
