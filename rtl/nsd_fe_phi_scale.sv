// =============================================================================
// nsd_fe_phi_scale.sv
// Phi scale of each window from its scale block
// =============================================================================

module nsd_fe_phi_scale
  import nsd_pkg::*;
#(
    parameter int LOG2N_LOW = LOG2N_MIN
) (
    input logic clk,
    input logic rst_n,

    // Only the window flags and the tag are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input sample_bus_t             bus_s3,
    input tail_event_t             tail_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [POW_W-1:0] x_pow_s3,

    output logic [ PHI_SHIFT_W-1:0]                  bus_phi_shift,
    output logic [PHI_MARGIN_W-1:0]                  bus_phi_margin,
    output logic [ PHI_SHIFT_W-1:0]                  tail_phi_shift,
    output logic [MAX_ELEMENTS-1:0][PHI_SHIFT_W-1:0] elem_phi_shift
);

  localparam int BLOCK_LOG2    = phi_block_log2(LOG2N_LOW);
  localparam int BLOCK_COUNT_W = BLOCK_LOG2 + 1;
  localparam int LEVEL_W       = 12;
  localparam int SCALE_SHIFT   = PHI_SCALE_STEP_W;

  localparam logic [BLOCK_COUNT_W-1:0] COUNT_ONE  = 1;
  localparam logic [  PHI_SHIFT_W-1:0] SHIFT_MAX  = '1;
  localparam logic [ PHI_MARGIN_W-1:0] MARGIN_MAX = 2'd2;

  // p = floor((832 - 3 z) / 32) puts the expected peak |phi| in (2^12, 2^13]
  localparam logic signed [LEVEL_W-1:0] SCALE_OFFSET = LEVEL_W'(PHI_SCALE_OFFSET);
  localparam logic signed [LEVEL_W-1:0] BLOCK_LOG16  = LEVEL_W'(16 * BLOCK_LOG2);
  localparam logic signed [LEVEL_W-1:0] SCALE_TOP    = 15;
  localparam logic signed [LEVEL_W-1:0] MARGIN_TOP   = -2;

  // ---------------------------------------------------------------------------
  // Scale block
  // ---------------------------------------------------------------------------
  logic                     window_start;
  logic                     window_end;
  logic                     window_entry;
  logic                     block_active;
  logic [BLOCK_COUNT_W-1:0] block_count;
  logic [  PHI_LEVEL_W-1:0] block_sum;
  logic [       ELEM_W-1:0] block_elem;
  logic [  PHI_RATIO_W-1:0] block_ratio;
  logic                     block_load;
  logic                     block_done;

  assign window_start = bus_s3.pair && bus_s3.first;
  assign window_end   = (bus_s3.pair && bus_s3.last) || bus_s3.abort;
  assign window_entry = bus_s3.pair || bus_s3.abort;

  // The count reaches 2^s in the slot after the block's last pair, whatever
  // that slot carries, and the scale is formed there.
  assign block_done = block_active && block_count[BLOCK_LOG2];
  assign block_load = block_active && !block_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_active <= 1'b0;
      block_count  <= '0;
      block_sum    <= '0;
      block_elem   <= '0;
      block_ratio  <= '0;
    end else if (window_start) begin
      block_active <= 1'b1;
      block_count  <= COUNT_ONE;
      block_sum    <= PHI_LEVEL_W'(x_pow_s3);
      block_elem   <= bus_s3.tag.elem;
      block_ratio  <= phi_peak_ratio(bus_s3.tag.log2n);
    end else begin
      if (block_done || bus_s3.abort) begin
        block_active <= 1'b0;
      end
      if (block_load) begin
        block_count <= block_count + COUNT_ONE;
        block_sum   <= block_sum + PHI_LEVEL_W'(x_pow_s3);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scale of the block
  // ---------------------------------------------------------------------------
  logic signed [     LEVEL_W-1:0] level_log;
  logic signed [     LEVEL_W-1:0] peak_log;
  logic signed [     LEVEL_W-1:0] scale_diff;
  logic signed [     LEVEL_W-1:0] scale_full;
  logic        [ PHI_SHIFT_W-1:0] block_shift;
  logic        [PHI_MARGIN_W-1:0] block_margin;

  assign level_log  = signed'(LEVEL_W'(phi_level_log(block_sum)));
  assign peak_log   = level_log - BLOCK_LOG16 + signed'(LEVEL_W'(block_ratio));
  assign scale_diff = SCALE_OFFSET - peak_log - (peak_log <<< 1);
  assign scale_full = scale_diff >>> SCALE_SHIFT;

  always_comb begin
    if (scale_full < 0) begin
      block_shift = '0;
    end else if (scale_full > SCALE_TOP) begin
      block_shift = SHIFT_MAX;
    end else begin
      block_shift = PHI_SHIFT_W'(unsigned'(scale_full));
    end
  end

  // Steps by which the clamp at p = 0 leaves the prediction above 2^13
  always_comb begin
    if (scale_full < MARGIN_TOP) begin
      block_margin = MARGIN_MAX;
    end else if (scale_full < 0) begin
      block_margin = PHI_MARGIN_W'(unsigned'(-scale_full));
    end else begin
      block_margin = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Scale of the window and per element
  // ---------------------------------------------------------------------------
  // The window's scale is cleared as the window ends, so the scale block of
  // the next window carries 0. An abort in the slot that forms the scale
  // therefore takes it only by the bypass below.
  logic [ PHI_SHIFT_W-1:0] window_shift;
  logic [PHI_MARGIN_W-1:0] window_margin;
  logic [ PHI_SHIFT_W-1:0] closed_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_shift  <= '0;
      window_margin <= '0;
    end else if (window_end) begin
      window_shift  <= '0;
      window_margin <= '0;
    end else if (block_done) begin
      window_shift  <= block_shift;
      window_margin <= block_margin;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elem_phi_shift <= '0;
    end else if (block_done) begin
      elem_phi_shift[block_elem] <= block_shift;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_shift <= '0;
    end else if (bus_s3.pair && bus_s3.last) begin
      closed_shift <= bus_phi_shift;
    end
  end

  // ---------------------------------------------------------------------------
  // Scale on the outputs
  // ---------------------------------------------------------------------------
  // A tail event in the slot of its own window's last pair comes from a zero
  // guard, and that window's scale is not yet in closed_shift.
  logic tail_own;

  assign tail_own = bus_s3.pair && bus_s3.last && (tail_s3.tag.seq == bus_s3.tag.seq);

  always_comb begin
    bus_phi_shift  = '0;
    bus_phi_margin = '0;
    if (window_entry) begin
      bus_phi_shift  = block_done ? block_shift : window_shift;
      bus_phi_margin = block_done ? block_margin : window_margin;
    end
  end

  always_comb begin
    tail_phi_shift = '0;
    if (tail_s3.valid) begin
      tail_phi_shift = tail_own ? bus_phi_shift : closed_shift;
    end
  end

endmodule
