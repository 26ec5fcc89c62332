// =============================================================================
// nsd_fe_dc_rail.sv
// DC estimate, correction and rail test of one rail
// =============================================================================

module nsd_fe_dc_rail
  import nsd_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [4:0] dc_shift,
    input logic [5:0] rail_margin,

    input sample_t raw_s1,
    input logic    update_s1,

    output logic    raw_hit_s1,
    output logic    sat_s1,
    output sample_t corr_s1,
    output sample_t dc_est
);

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  localparam int DC_W = 32;
  localparam int DC_FRAC = 22;
  localparam int CORR_W = ADC_W + 1;
  localparam logic [4:0] SHIFT_MIN = 5'd8;
  localparam logic [4:0] SHIFT_MAX = 5'd16;
  localparam logic [4:0] FRAC_SHIFT = 5'(DC_FRAC);

  localparam sample_t FULL_POS = sample_t'((1 << (ADC_W - 1)) - 1);
  localparam sample_t FULL_NEG = sample_t'(-(1 << (ADC_W - 1)));

  logic signed [  DC_W-1:0] dc_acc;
  logic signed [  DC_W-1:0] dc_acc_next;
  logic signed [CORR_W-1:0] corr_full;
  logic signed [  DC_W-1:0] raw_scaled;
  logic signed [  DC_W-1:0] acc_shifted;
  logic                     acc_exact;
  logic        [       4:0] shift;
  sample_t                  rail_high;
  sample_t                  rail_low;

  // ---------------------------------------------------------------------------
  // Rounded estimate and correction
  // ---------------------------------------------------------------------------
  // The estimate never leaves [-512, 511] counts, so the rounded value always
  // fits the sample width.
  assign dc_est    = sample_t'(dc_acc >>> DC_FRAC) + sample_t'({1'b0, dc_acc[DC_FRAC-1]});

  assign corr_full = CORR_W'(raw_s1) - CORR_W'(dc_est);
  assign sat_s1    = corr_full[CORR_W-1] != corr_full[CORR_W-2];
  assign corr_s1   = !sat_s1 ? sample_t'(corr_full) : corr_full[CORR_W-1] ? FULL_NEG : FULL_POS;

  // ---------------------------------------------------------------------------
  // Raw rail test
  // ---------------------------------------------------------------------------
  assign rail_high  = FULL_POS - sample_t'({4'b0, rail_margin});
  assign rail_low   = FULL_NEG + sample_t'({4'b0, rail_margin});
  assign raw_hit_s1 = (raw_s1 >= rail_high) || (raw_s1 <= rail_low);

  // ---------------------------------------------------------------------------
  // First-order update
  // ---------------------------------------------------------------------------
  always_comb begin
    shift = dc_shift;
    if (dc_shift < SHIFT_MIN) shift = SHIFT_MIN;
    if (dc_shift > SHIFT_MAX) shift = SHIFT_MAX;
  end

  // The step floor((raw * 2^22 - acc) / 2^k) is split into terms that need no
  // subtraction first, so the update is one carry-save sum and one adder:
  // raw * 2^(22-k) + floor(~acc / 2^k), plus one when acc is a multiple of 2^k.
  assign raw_scaled  = DC_W'(raw_s1) <<< (FRAC_SHIFT - shift);
  assign acc_shifted = ~dc_acc >>> shift;
  assign acc_exact   = ($unsigned(dc_acc) & ~({DC_W{1'b1}} << shift)) == '0;
  assign dc_acc_next = dc_acc + raw_scaled + acc_shifted + DC_W'(signed'({1'b0, acc_exact}));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_acc <= '0;
    end else if (update_s1) begin
      dc_acc <= dc_acc_next;
    end
  end

endmodule
