// =============================================================================
// nsd_fe_phi_scale.sv
// Phi scale of each window from its element's block level
// =============================================================================

module nsd_fe_phi_scale
  import nsd_pkg::*;
#(
    parameter int LOG2N_LOW = LOG2N_MIN
) (
    input logic clk,
    input logic rst_n,

    input logic [LOG2N_W-1:0] win_log2,

    // Only the service and window flags and the tag are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input sample_bus_t              bus_s3,
    input tail_event_t              tail_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [ POW_W-1:0] x_pow_s3,
    input logic        [ELEM_W-1:0] elem_s3,

    output logic [ PHI_SHIFT_W-1:0]                  bus_phi_shift,
    output logic [PHI_MARGIN_W-1:0]                  bus_phi_margin,
    output logic [ PHI_SHIFT_W-1:0]                  tail_phi_shift,
    output logic [MAX_ELEMENTS-1:0][PHI_SHIFT_W-1:0] elem_phi_shift
);

  localparam int BLOCK_LOG2_MAX = PHI_BLOCK_LOG2_MAX;
  localparam logic [LOG2N_W-1:0] LOG2N_FLOOR = LOG2N_W'(LOG2N_LOW);
  localparam logic [LOG2N_W-1:0] LOG2N_CEIL = LOG2N_W'(LOG2N_MAX);
  localparam logic [LOG2N_W-1:0] LOG2N_FULL_BLOCK = LOG2N_W'(BLOCK_LOG2_MAX + 3);
  localparam logic [LOG2N_W-1:0] BLOCK_TO_WINDOW = LOG2N_W'(3);
  localparam int BLOCK_COUNT_W = BLOCK_LOG2_MAX + 1;
  localparam int SUM_W = POW_W + BLOCK_LOG2_MAX;
  localparam logic [BLOCK_COUNT_W-1:0] COUNT_ONE = 1;
  localparam int LEVEL_W = 12;
  localparam int SCALE_SHIFT = PHI_SCALE_STEP_W;
  localparam logic [PHI_SHIFT_W-1:0] SHIFT_MAX = '1;
  localparam logic [PHI_MARGIN_W-1:0] MARGIN_MAX = 2'd2;

  // p = floor((832 - 3 z) / 32) puts the expected peak |phi| in (2^12, 2^13]
  localparam logic signed [LEVEL_W-1:0] SCALE_OFFSET = LEVEL_W'(PHI_SCALE_OFFSET);
  localparam logic signed [LEVEL_W-1:0] SCALE_TOP = 15;
  localparam logic signed [LEVEL_W-1:0] MARGIN_TOP = -2;

  // ---------------------------------------------------------------------------
  // Block length
  // ---------------------------------------------------------------------------
  logic [LOG2N_W-1:0] log2n;
  logic [        2:0] block_log2;

  always_comb begin
    log2n = win_log2;
    if (log2n < LOG2N_FLOOR) log2n = LOG2N_FLOOR;
    if (log2n > LOG2N_CEIL) log2n = LOG2N_CEIL;
    block_log2 = (log2n >= LOG2N_FULL_BLOCK) ? 3'(BLOCK_LOG2_MAX) : 3'(log2n - BLOCK_TO_WINDOW);
  end

  // ---------------------------------------------------------------------------
  // Level block of the observed element
  // ---------------------------------------------------------------------------
  logic                     block_active;
  logic [BLOCK_COUNT_W-1:0] block_count;
  logic [        SUM_W-1:0] block_sum;
  logic [       ELEM_W-1:0] block_elem;
  logic                     block_start;
  logic [BLOCK_COUNT_W-1:0] count_next;
  logic [        SUM_W-1:0] sum_next;
  logic                     block_end;

  assign block_start = !block_active || bus_s3.first || (elem_s3 != block_elem);
  assign count_next  = block_start ? COUNT_ONE : block_count + COUNT_ONE;
  assign sum_next    = (block_start ? '0 : block_sum) + SUM_W'(x_pow_s3);
  assign block_end   = bus_s3.service && (count_next >= (COUNT_ONE << block_log2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_active <= 1'b0;
      block_count  <= '0;
      block_sum    <= '0;
      block_elem   <= '0;
    end else begin
      block_active <= bus_s3.service && !block_end;
      if (bus_s3.service) begin
        block_count <= count_next;
        block_sum   <= sum_next;
        block_elem  <= elem_s3;
      end
    end
  end

  // Completed block
  logic                   level_valid;
  logic [      SUM_W-1:0] level_sum;
  logic [     ELEM_W-1:0] level_elem;
  logic [            2:0] level_block_log2;
  logic [PHI_RATIO_W-1:0] level_ratio;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_valid      <= 1'b0;
      level_sum        <= '0;
      level_elem       <= '0;
      level_block_log2 <= '0;
      level_ratio      <= '0;
    end else begin
      level_valid <= block_end;
      if (block_end) begin
        level_sum        <= sum_next;
        level_elem       <= elem_s3;
        level_block_log2 <= block_log2;
        level_ratio      <= phi_peak_ratio(log2n);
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

  assign level_log  = signed'(LEVEL_W'(phi_level_log(level_sum)));
  assign peak_log   = level_log - signed'(LEVEL_W'({level_block_log2, 4'b0000}))
                      + signed'(LEVEL_W'(level_ratio));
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
  // Store per element
  // ---------------------------------------------------------------------------
  // The store resets to the smallest scale, which fits the reference level.
  // A weak first window then lies below the scale's reach and is refused.
  logic [MAX_ELEMENTS-1:0][ PHI_SHIFT_W-1:0] store_now;
  logic [MAX_ELEMENTS-1:0][PHI_MARGIN_W-1:0] elem_phi_margin;
  logic [MAX_ELEMENTS-1:0][PHI_MARGIN_W-1:0] margin_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elem_phi_shift  <= '0;
      elem_phi_margin <= '0;
    end else if (level_valid) begin
      elem_phi_shift[level_elem]  <= block_shift;
      elem_phi_margin[level_elem] <= block_margin;
    end
  end

  // A block that ended on the slot before a window's first pair reaches the
  // store only at the end of this cycle, so it is passed around it.
  always_comb begin
    store_now  = elem_phi_shift;
    margin_now = elem_phi_margin;
    if (level_valid) begin
      store_now[level_elem]  = block_shift;
      margin_now[level_elem] = block_margin;
    end
  end

  // ---------------------------------------------------------------------------
  // Scale of the window
  // ---------------------------------------------------------------------------
  logic [ PHI_SHIFT_W-1:0] open_shift;
  logic [ PHI_SHIFT_W-1:0] window_shift;
  logic [ PHI_SHIFT_W-1:0] closed_shift;
  logic [PHI_MARGIN_W-1:0] open_margin;
  logic [PHI_MARGIN_W-1:0] window_margin;
  logic                    tail_own;

  assign open_shift  = store_now[bus_s3.tag.elem];
  assign open_margin = margin_now[bus_s3.tag.elem];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_shift  <= '0;
      window_margin <= '0;
      closed_shift  <= '0;
    end else begin
      if (bus_s3.pair && bus_s3.first) begin
        window_shift  <= open_shift;
        window_margin <= open_margin;
      end
      if (bus_s3.pair && bus_s3.last) begin
        closed_shift <= bus_phi_shift;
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
    bus_phi_shift  = '0;
    bus_phi_margin = '0;
    if (bus_s3.pair && bus_s3.first) begin
      bus_phi_shift  = open_shift;
      bus_phi_margin = open_margin;
    end else if (bus_s3.pair || bus_s3.abort) begin
      bus_phi_shift  = window_shift;
      bus_phi_margin = window_margin;
    end
  end

  always_comb begin
    tail_phi_shift = '0;
    if (tail_s3.valid) begin
      tail_phi_shift = tail_own ? bus_phi_shift : closed_shift;
    end
  end

endmodule
