// =============================================================================
// nsd_fe_phi_scale.sv
// Phi scale of each window from its element's last peak
// =============================================================================

module nsd_fe_phi_scale
  import nsd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Only the window flags, the clip flag and the tag are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input sample_bus_t             bus_s3,
    input tail_event_t             tail_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [POW_W-1:0] x_pow_s3,

    output logic [PHI_SHIFT_W-1:0] bus_phi_shift,
    output logic [PHI_SHIFT_W-1:0] tail_phi_shift
);

  localparam logic [POW_W-1:0] PEAK_P0 = POW_W'(1) << 17;
  localparam logic [POW_W-1:0] PEAK_P1 = POW_W'(1) << 16;
  localparam logic [POW_W-1:0] PEAK_P3 = POW_W'(1) << 15;
  localparam logic [POW_W-1:0] PEAK_P4 = POW_W'(1) << 14;
  localparam logic [POW_W-1:0] PEAK_P6 = POW_W'(1) << 13;

  logic [      POW_W-1:0] peak;
  logic [      POW_W-1:0] peak_next;
  logic [      POW_W-1:0] x_pow_used;
  logic [      POW_W-1:0] elem_peak    [MAX_ELEMENTS];
  logic [      POW_W-1:0] open_peak;
  logic [PHI_SHIFT_W-1:0] peak_shift;
  logic [PHI_SHIFT_W-1:0] window_shift;
  logic [PHI_SHIFT_W-1:0] closed_shift;
  logic                   tail_own;

  // ---------------------------------------------------------------------------
  // Peak of the window in S3
  // ---------------------------------------------------------------------------
  assign x_pow_used = bus_s3.clip ? '0 : x_pow_s3;
  assign peak_next  = (bus_s3.first || (x_pow_used > peak)) ? x_pow_used : peak;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak <= '0;
    end else if (bus_s3.pair) begin
      peak <= peak_next;
    end
  end

  // A zero peak stands for an element without a closed window since reset,
  // because both give p = 0.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elem_peak <= '{default: '0};
    end else if (bus_s3.pair && bus_s3.last) begin
      elem_peak[bus_s3.tag.elem] <= peak_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Scale at open
  // ---------------------------------------------------------------------------
  // p = min(max(floor((51 - 3 e) / 2), 0), 7) with e = floor(log2(peak))
  assign open_peak = elem_peak[bus_s3.tag.elem];

  always_comb begin
    if (open_peak >= PEAK_P0) begin
      peak_shift = 4'd0;
    end else if (open_peak >= PEAK_P1) begin
      peak_shift = 4'd1;
    end else if (open_peak >= PEAK_P3) begin
      peak_shift = 4'd3;
    end else if (open_peak >= PEAK_P4) begin
      peak_shift = 4'd4;
    end else if (open_peak >= PEAK_P6) begin
      peak_shift = 4'd6;
    end else if (open_peak != '0) begin
      peak_shift = 4'd7;
    end else begin
      peak_shift = 4'd0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_shift <= '0;
      closed_shift <= '0;
    end else begin
      if (bus_s3.pair && bus_s3.first) begin
        window_shift <= peak_shift;
      end
      if (bus_s3.pair && bus_s3.last) begin
        closed_shift <= window_shift;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scale on the outputs
  // ---------------------------------------------------------------------------
  // A tail event in the slot of its own window's last pair comes from a zero
  // guard, and that window's scale is not yet in closed_shift.
  assign tail_own = bus_s3.pair && bus_s3.last && (tail_s3.tag.seq == bus_s3.tag.seq);

  always_comb begin
    bus_phi_shift = '0;
    if (bus_s3.pair && bus_s3.first) begin
      bus_phi_shift = peak_shift;
    end else if (bus_s3.pair || bus_s3.abort) begin
      bus_phi_shift = window_shift;
    end
  end

  always_comb begin
    tail_phi_shift = '0;
    if (tail_s3.valid) begin
      tail_phi_shift = tail_own ? window_shift : closed_shift;
    end
  end

endmodule
