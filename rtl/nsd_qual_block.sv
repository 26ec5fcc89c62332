// =============================================================================
// nsd_qual_block.sv
// Short-block gain and level tests and look-ahead block
// =============================================================================

module nsd_qual_block
  import nsd_pkg::*;
#(
    parameter int DEV_W = 14
) (
    input logic clk,
    input logic rst_n,

    // The block test reads the service, window and power fields only.
    /* verilator lint_off UNUSEDSIGNAL */
    input sample_bus_t             fe_bus,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [POW_W-1:0] gap_floor,
    input logic        [      7:0] block_tol,
    input logic        [      7:0] level_tol,

    output logic                    closed_fail,
    output logic                    closed_gap,
    output logic signed [DEV_W-1:0] closed_dev,
    output logic                    closed_level,

    output logic                    look_done,
    output logic                    look_fail,
    output logic                    look_compared,
    output logic signed [DEV_W-1:0] look_dev
);

  localparam int BLOCK_LOG2_MAX = 6;
  localparam int SUM_W = POW_W + BLOCK_LOG2_MAX;
  localparam int FLOOR_W = SUM_W + 1;
  localparam int COUNT_W_LOOK = BLOCK_LOG2_MAX + 1;
  localparam int BL_W = 3;
  localparam int TOL_W = 8;
  localparam int LOG2_W = 12;
  localparam int RATIO_W = LOG2_W + 1;
  localparam int LOG2_STAGES = 3;
  localparam int LEVEL_TOL_W = TOL_W + 1;
  localparam int WIDEN_W = 3;
  localparam int WIDEN_PRODUCT_W = TOL_W + WIDEN_W;
  localparam int WIDEN_SHIFT = 4;
  localparam int SPAN_LOG2 = 4;
  localparam int HOP_LOG2 = 3;
  localparam int HOP_SUM_W = POW_W + HOP_LOG2;
  localparam int SPAN_SUM_W = POW_W + SPAN_LOG2;
  localparam int SPAN_TOL_W = TOL_W + 1;
  localparam int SPAN_PRODUCT_W = SPAN_TOL_W + WIDEN_W;

  localparam logic [LOG2N_W-1:0] SEG_LOG2N = LOG2N_W'(SEGMENT_LOG2);
  localparam logic [BL_W-1:0] BL_SPAN = 2;
  localparam logic [COUNT_W_LOOK-1:0] LOOK_ONE = 1;
  localparam logic [COUNT_W_LOOK-1:0] LOOK_MIN_PAIRS = 2;
  localparam logic [BLOCK_LOG2_MAX-1:0] MASK_FULL = '1;
  localparam logic signed [DEV_W-1:0] DEV_ZERO = '0;
  localparam logic [LOG2N_W-1:0] BLOCK_LOG2N_MAX = LOG2N_W'(BLOCK_LOG2_MAX + SEGMENT_LOG2);
  localparam logic [LOG2N_W-1:0] WIDEN_LOG2N = LOG2N_W'(LOG2N_MIN);
  localparam logic [BL_W-1:0] BL_FULL = BL_W'(BLOCK_LOG2_MAX);
  localparam logic [HOP_LOG2-1:0] HOP_LAST = '1;

  typedef struct packed {
    logic                  skip;
    logic [SPAN_TOL_W-1:0] tol;
  } span_side_t;

  typedef struct packed {
    logic [BL_W-1:0]        bl;
    logic [POW_W-1:0]       gap_floor;
    logic [TOL_W-1:0]       tol;
    logic                   level_on;
    logic [LEVEL_TOL_W-1:0] level_tol;
  } block_param_t;

  typedef struct packed {
    logic                   look;
    logic                   first;
    logic                   last;
    logic                   skip;
    logic [TOL_W-1:0]       tol;
    logic                   level_on;
    logic [LEVEL_TOL_W-1:0] level_tol;
  } job_side_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  block_param_t                       param_now;
  logic         [        WIDEN_W-1:0] widen_now;
  logic         [WIDEN_PRODUCT_W-1:0] widen_product;
  logic         [    LEVEL_TOL_W-1:0] level_tol_now;
  logic         [     SPAN_TOL_W-1:0] span_base_now;
  logic         [ SPAN_PRODUCT_W-1:0] span_widen_product;
  logic         [     SPAN_TOL_W-1:0] span_tol_now;
  logic         [     SPAN_TOL_W-1:0] window_span_tol;
  block_param_t                       window_param;
  logic         [           BL_W-1:0] bl_now;
  logic         [ BLOCK_LOG2_MAX-1:0] mask_now;
  logic         [ BLOCK_LOG2_MAX-1:0] offset;
  logic         [ BLOCK_LOG2_MAX-1:0] offset_now;
  logic                               first_block;
  logic                               first_block_now;

  logic                               service_q1;
  logic                               pair_q1;
  logic                               last_q1;
  logic                               abort_q1;
  logic                               clip_q1;
  logic         [          POW_W-1:0] x_pow_q1;
  logic         [          POW_W-1:0] y_pow_q1;
  logic                               block_start_q1;
  logic                               block_end_q1;
  logic                               first_block_q1;
  logic         [          POW_W-1:0] x_pow_used;
  logic         [          POW_W-1:0] y_pow_used;

  logic         [          SUM_W-1:0] block_x;
  logic         [          SUM_W-1:0] block_y;
  logic         [          SUM_W-1:0] block_x_next;
  logic         [          SUM_W-1:0] block_y_next;
  logic                               block_job_valid;
  logic         [          SUM_W-1:0] block_job_x;
  logic         [          SUM_W-1:0] block_job_y;
  job_side_t                          block_job_side;
  logic         [          SUM_W-1:0] block_floor;

  block_param_t                       look_param;
  logic                               look_active;
  logic         [   COUNT_W_LOOK-1:0] look_count;
  logic         [   COUNT_W_LOOK-1:0] look_count_next;
  logic         [   COUNT_W_LOOK-1:0] look_block;
  logic         [   COUNT_W_LOOK-1:0] look_minimum;
  logic                               look_short;
  logic                               look_full;
  logic         [          SUM_W-1:0] look_x;
  logic         [          SUM_W-1:0] look_y;
  logic         [          SUM_W-1:0] look_x_next;
  logic         [          SUM_W-1:0] look_y_next;
  logic         [        FLOOR_W-1:0] look_floor;
  logic         [        FLOOR_W-1:0] look_floor_next;
  logic                               look_take;
  logic                               look_end;
  logic                               look_job_valid;
  logic                               look_job_log;
  logic         [          SUM_W-1:0] look_job_x;
  logic         [          SUM_W-1:0] look_job_y;
  job_side_t                          look_job_side;

  logic                               log_in_valid;
  logic         [          SUM_W-1:0] log_in_x;
  logic         [          SUM_W-1:0] log_in_y;
  job_side_t                          log_in_side;
  logic                               log_out_valid;
  logic                               log_out_valid_x;
  logic                               log_out_valid_y;
  logic         [         LOG2_W-1:0] log2_x;
  logic         [         LOG2_W-1:0] log2_y;
  job_side_t                          side_pipe             [LOG2_STAGES];
  logic         [    LOG2_STAGES-1:0] skip_only_pipe;

  logic signed  [        RATIO_W-1:0] ratio;
  job_side_t                          side_out;
  logic                               chain_valid;
  logic signed  [        RATIO_W-1:0] chain_ratio;
  logic                               chain_fail;
  logic                               chain_gap;
  logic signed  [          DEV_W-1:0] chain_dev;
  logic         [          DEV_W-1:0] chain_magnitude;
  logic                               chain_base_valid;
  logic                               chain_base_fail;
  logic signed  [          DEV_W-1:0] chain_base_dev;
  logic         [          DEV_W-1:0] chain_base_magnitude;
  logic signed  [          DEV_W-1:0] block_deviation;
  logic         [          DEV_W-1:0] block_magnitude;
  logic                               chain_valid_next;
  logic signed  [        RATIO_W-1:0] chain_ratio_next;
  logic                               chain_fail_next;
  logic                               chain_gap_next;
  logic signed  [          DEV_W-1:0] chain_dev_next;
  logic         [          DEV_W-1:0] chain_magnitude_next;
  logic                               hop_start_q1;
  logic                               hop_end_q1;
  logic                               span_compare_q1;
  logic         [      HOP_SUM_W-1:0] hop_x;
  logic         [      HOP_SUM_W-1:0] hop_y;
  logic         [      HOP_SUM_W-1:0] hop_x_next;
  logic         [      HOP_SUM_W-1:0] hop_y_next;
  logic         [      HOP_SUM_W-1:0] hop_last_x;
  logic         [      HOP_SUM_W-1:0] hop_last_y;
  logic         [     SPAN_SUM_W-1:0] span_x_next;
  logic         [     SPAN_SUM_W-1:0] span_y_next;
  logic         [     SPAN_SUM_W-1:0] span_job_floor;
  logic                               span_job_valid;
  logic         [     SPAN_SUM_W-1:0] span_job_x;
  logic         [     SPAN_SUM_W-1:0] span_job_y;
  logic         [     SPAN_TOL_W-1:0] span_job_tol;
  span_side_t                         span_side_pipe        [LOG2_STAGES];
  logic                               span_log_valid;
  logic                               span_log_valid_x;
  logic                               span_log_valid_y;
  logic         [         LOG2_W-1:0] span_log2_x;
  logic         [         LOG2_W-1:0] span_log2_y;
  logic signed  [          DEV_W-1:0] span_deviation;
  logic         [          DEV_W-1:0] span_magnitude;
  logic                               span_fail_now;
  logic                               span_fail;
  logic         [         LOG2_W-1:0] chain_level;
  logic                               chain_level_fail;
  logic         [         LOG2_W-1:0] chain_level_next;
  logic                               chain_level_fail_next;
  logic                               chain_base_level_fail;
  logic signed  [          DEV_W-1:0] level_deviation;
  logic         [          DEV_W-1:0] level_magnitude;
  logic                               closed_valid;
  logic signed  [        RATIO_W-1:0] closed_ratio;
  logic signed  [          DEV_W-1:0] look_deviation;
  logic         [          DEV_W-1:0] look_magnitude;
  logic                               look_compare;

  // ---------------------------------------------------------------------------
  // Window parameters, sampled with the first pair
  // ---------------------------------------------------------------------------
  // B = 2^min(6, L - 3)
  assign bl_now = (fe_bus.tag.log2n >= BLOCK_LOG2N_MAX)
                ? BL_W'(BLOCK_LOG2_MAX) : BL_W'(fe_bus.tag.log2n - SEG_LOG2N);

  // V = level_tol + floor(level_tol * max(0, L - 10) / 16)
  assign widen_now = (fe_bus.tag.log2n > WIDEN_LOG2N) ? WIDEN_W'(fe_bus.tag.log2n - WIDEN_LOG2N) : '0;
  assign widen_product = WIDEN_PRODUCT_W'(level_tol) * WIDEN_PRODUCT_W'(widen_now);
  assign level_tol_now = LEVEL_TOL_W'(level_tol) + LEVEL_TOL_W'(widen_product >> WIDEN_SHIFT);

  // S = block_tol + floor(block_tol / 4), widened with L as V
  assign span_base_now = SPAN_TOL_W'(block_tol) + SPAN_TOL_W'(block_tol >> 2);
  assign span_widen_product = SPAN_PRODUCT_W'(span_base_now) * SPAN_PRODUCT_W'(widen_now);
  assign span_tol_now = span_base_now + SPAN_TOL_W'(span_widen_product >> WIDEN_SHIFT);

  always_comb begin
    param_now.bl        = fe_bus.first ? bl_now : window_param.bl;
    param_now.gap_floor = fe_bus.first ? gap_floor : window_param.gap_floor;
    param_now.tol       = fe_bus.first ? block_tol : window_param.tol;
    param_now.level_on  = fe_bus.first ? (level_tol != '0) : window_param.level_on;
    param_now.level_tol = fe_bus.first ? level_tol_now : window_param.level_tol;
  end

  assign mask_now        = ~(MASK_FULL << param_now.bl);
  assign offset_now      = fe_bus.first ? '0 : (offset + 1'b1) & mask_now;
  assign first_block_now = fe_bus.first || (first_block && (offset != mask_now));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_param    <= '0;
      window_span_tol <= '0;
      offset          <= '0;
      first_block     <= 1'b0;
    end else if (fe_bus.pair) begin
      window_param <= param_now;
      offset       <= offset_now;
      first_block  <= first_block_now;
      if (fe_bus.first) window_span_tol <= span_tol_now;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: entry register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      service_q1 <= 1'b0;
      pair_q1    <= 1'b0;
      last_q1    <= 1'b0;
      abort_q1   <= 1'b0;
    end else begin
      service_q1 <= fe_bus.service;
      pair_q1    <= fe_bus.pair;
      last_q1    <= fe_bus.pair && fe_bus.last;
      abort_q1   <= fe_bus.abort;
    end
  end

  always_ff @(posedge clk) begin
    if (fe_bus.service) begin
      clip_q1  <= fe_bus.clip;
      x_pow_q1 <= fe_bus.x_pow;
      y_pow_q1 <= fe_bus.y_pow;
    end
    if (fe_bus.pair) begin
      block_start_q1  <= offset_now == '0;
      block_end_q1    <= offset_now == mask_now;
      first_block_q1  <= first_block_now;
      hop_start_q1    <= offset_now[HOP_LOG2-1:0] == '0;
      hop_end_q1      <= offset_now[HOP_LOG2-1:0] == HOP_LAST;
      span_compare_q1 <= (param_now.bl == BL_FULL) && !first_block_now;
    end
  end

  assign x_pow_used   = clip_q1 ? '0 : x_pow_q1;
  assign y_pow_used   = clip_q1 ? '0 : y_pow_q1;

  // ---------------------------------------------------------------------------
  // Stage 2: block sums
  // ---------------------------------------------------------------------------
  assign block_x_next = (block_start_q1 ? '0 : block_x) + SUM_W'(x_pow_used);
  assign block_y_next = (block_start_q1 ? '0 : block_y) + SUM_W'(y_pow_used);
  assign block_floor  = SUM_W'(window_param.gap_floor) << window_param.bl;

  always_ff @(posedge clk) begin
    if (pair_q1) begin
      block_x <= block_x_next;
      block_y <= block_y_next;
    end
    if (pair_q1 && block_end_q1) begin
      block_job_x              <= block_x_next;
      block_job_y              <= block_y_next;
      block_job_side.look      <= 1'b0;
      block_job_side.first     <= first_block_q1;
      block_job_side.last      <= last_q1;
      block_job_side.skip      <= block_x_next < block_floor;
      block_job_side.tol       <= window_param.tol;
      block_job_side.level_on  <= window_param.level_on;
      block_job_side.level_tol <= window_param.level_tol;
    end
  end

  // A block that meets a look-ahead job waits one cycle, and the next block
  // ends two or more cycles later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_job_valid <= 1'b0;
    end else if (pair_q1 && block_end_q1) begin
      block_job_valid <= 1'b1;
    end else if (!(look_job_valid && look_job_log)) begin
      block_job_valid <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: spans
  // ---------------------------------------------------------------------------
  // A span is 16 pairs, and one ends every 8 pairs. Each span that ends after
  // the first block of a window is compared in gain with the latest unskipped
  // block, which finds a short receiver dip that its whole block would dilute
  // below the tolerance. At least 9 pairs of a 10-pair dip lie in one span,
  // wherever the dip falls.
  assign hop_x_next  = (hop_start_q1 ? '0 : hop_x) + HOP_SUM_W'(x_pow_used);
  assign hop_y_next  = (hop_start_q1 ? '0 : hop_y) + HOP_SUM_W'(y_pow_used);
  assign span_x_next = SPAN_SUM_W'(hop_last_x) + SPAN_SUM_W'(hop_x_next);
  assign span_y_next = SPAN_SUM_W'(hop_last_y) + SPAN_SUM_W'(hop_y_next);

  always_ff @(posedge clk) begin
    if (pair_q1) begin
      hop_x <= hop_x_next;
      hop_y <= hop_y_next;
    end
    if (pair_q1 && hop_end_q1) begin
      hop_last_x     <= hop_x_next;
      hop_last_y     <= hop_y_next;
      span_job_x     <= span_x_next;
      span_job_y     <= span_y_next;
      span_job_floor <= SPAN_SUM_W'(window_param.gap_floor) << SPAN_LOG2;
      span_job_tol   <= window_span_tol;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_job_valid <= 1'b0;
    end else begin
      span_job_valid <= pair_q1 && hop_end_q1 && span_compare_q1;
    end
  end

  nsd_qual_log2 #(
      .VALUE_W(SPAN_SUM_W),
      .LOG2_W (LOG2_W)
  ) u_log2_span_x (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (span_job_valid),
      .in_value (span_job_x),
      .out_valid(span_log_valid_x),
      .out_log2 (span_log2_x)
  );

  nsd_qual_log2 #(
      .VALUE_W(SPAN_SUM_W),
      .LOG2_W (LOG2_W)
  ) u_log2_span_y (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (span_job_valid),
      .in_value (span_job_y),
      .out_valid(span_log_valid_y),
      .out_log2 (span_log2_y)
  );

  assign span_log_valid = span_log_valid_x && span_log_valid_y;

  always_ff @(posedge clk) begin
    if (span_job_valid) begin
      span_side_pipe[0].skip <= span_job_x < span_job_floor;
      span_side_pipe[0].tol  <= span_job_tol;
    end
    for (int stage = 1; stage < LOG2_STAGES; stage++) begin
      span_side_pipe[stage] <= span_side_pipe[stage-1];
    end
  end

  // A span that ends with a block leaves its logarithm no later than the
  // block itself, so chain_ratio still holds an earlier block here.
  assign span_deviation = $signed(DEV_W'(span_log2_y) - DEV_W'(span_log2_x)) - DEV_W'(chain_ratio);
  assign span_magnitude = $unsigned(span_deviation[DEV_W-1] ? -span_deviation : span_deviation);
  assign span_fail_now = span_log_valid && !span_side_pipe[LOG2_STAGES-1].skip
                          && chain_valid
                          && (span_magnitude > DEV_W'(span_side_pipe[LOG2_STAGES-1].tol));

  // ---------------------------------------------------------------------------
  // Stage 2: look-ahead block
  // ---------------------------------------------------------------------------
  // M = max(2, B / 4)
  assign look_block = LOOK_ONE << look_param.bl;
  assign look_short = look_param.bl <= BL_SPAN;
  assign look_minimum = look_short ? LOOK_MIN_PAIRS : LOOK_ONE << (look_param.bl - BL_SPAN);

  assign look_take = look_active && service_q1;
  assign look_count_next = look_count + COUNT_W_LOOK'(look_take);
  assign look_x_next = look_x + (look_take ? SUM_W'(x_pow_used) : '0);
  assign look_y_next = look_y + (look_take ? SUM_W'(y_pow_used) : '0);
  assign look_floor_next = look_floor + (look_take ? FLOOR_W'(look_param.gap_floor) : '0);
  assign look_full = look_count_next == look_block;
  assign look_end = look_active && (!service_q1 || look_full || last_q1 || abort_q1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_active <= 1'b0;
      look_count  <= '0;
      look_x      <= '0;
      look_y      <= '0;
      look_floor  <= '0;
      look_param  <= '0;
    end else if (pair_q1 && last_q1) begin
      look_active <= 1'b1;
      look_count  <= '0;
      look_x      <= '0;
      look_y      <= '0;
      look_floor  <= '0;
      look_param  <= window_param;
    end else if (look_active) begin
      look_active <= !look_end;
      look_count  <= look_count_next;
      look_x      <= look_x_next;
      look_y      <= look_y_next;
      look_floor  <= look_floor_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_job_valid <= 1'b0;
    end else begin
      look_job_valid <= look_end;
    end
  end

  always_ff @(posedge clk) begin
    if (look_end) begin
      look_job_log            <= look_count_next >= look_minimum;
      look_job_x              <= look_x_next;
      look_job_y              <= look_y_next;
      look_job_side.look      <= 1'b1;
      look_job_side.first     <= 1'b0;
      look_job_side.last      <= 1'b0;
      look_job_side.skip      <= FLOOR_W'(look_x_next) < look_floor_next;
      look_job_side.tol       <= look_param.tol;
      look_job_side.level_on  <= look_param.level_on;
      look_job_side.level_tol <= look_param.level_tol;
    end
  end

  // ---------------------------------------------------------------------------
  // Shared logarithm
  // ---------------------------------------------------------------------------
  always_comb begin
    if (look_job_valid && look_job_log) begin
      log_in_valid = 1'b1;
      log_in_x     = look_job_x;
      log_in_y     = look_job_y;
      log_in_side  = look_job_side;
    end else begin
      log_in_valid = block_job_valid;
      log_in_x     = block_job_x;
      log_in_y     = block_job_y;
      log_in_side  = block_job_side;
    end
  end

  nsd_qual_log2 #(
      .VALUE_W(SUM_W),
      .LOG2_W (LOG2_W)
  ) u_log2_x (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (log_in_valid),
      .in_value (log_in_x),
      .out_valid(log_out_valid_x),
      .out_log2 (log2_x)
  );

  nsd_qual_log2 #(
      .VALUE_W(SUM_W),
      .LOG2_W (LOG2_W)
  ) u_log2_y (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (log_in_valid),
      .in_value (log_in_y),
      .out_valid(log_out_valid_y),
      .out_log2 (log2_y)
  );

  assign log_out_valid = log_out_valid_x && log_out_valid_y;

  always_ff @(posedge clk) begin
    if (log_in_valid) begin
      side_pipe[0] <= log_in_side;
    end
    for (int stage = 1; stage < LOG2_STAGES; stage++) begin
      side_pipe[stage] <= side_pipe[stage-1];
    end
  end

  // A look-ahead too short for a comparison skips the logarithm and is
  // delayed by the same three cycles, so every look-ahead ends alike.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_only_pipe <= '0;
    end else begin
      skip_only_pipe <= {skip_only_pipe[LOG2_STAGES-2:0], look_job_valid && !look_job_log};
    end
  end

  assign side_out = side_pipe[LOG2_STAGES-1];
  assign ratio    = $signed({1'b0, log2_y}) - $signed({1'b0, log2_x});

  // ---------------------------------------------------------------------------
  // Block chain
  // ---------------------------------------------------------------------------
  // The first block of a window restarts the chain, and each unskipped block
  // is compared with the latest unskipped block before it, in gain and in
  // level. A skipped block also marks the window as a gap.
  always_comb begin
    chain_base_valid = side_out.first ? 1'b0 : chain_valid;
    chain_base_fail = side_out.first ? 1'b0 : chain_fail;
    chain_base_dev = side_out.first ? DEV_ZERO : chain_dev;
    chain_base_magnitude = side_out.first ? '0 : chain_magnitude;

    chain_base_level_fail = side_out.first ? 1'b0 : chain_level_fail;

    block_deviation = DEV_W'(ratio) - DEV_W'(chain_ratio);
    block_magnitude = $unsigned(block_deviation[DEV_W-1] ? -block_deviation : block_deviation);
    level_deviation = $signed(DEV_W'(log2_x) - DEV_W'(chain_level));
    level_magnitude = $unsigned(level_deviation[DEV_W-1] ? -level_deviation : level_deviation);

    chain_valid_next = chain_base_valid;
    chain_ratio_next = chain_ratio;
    chain_fail_next = chain_base_fail;
    chain_gap_next = (!side_out.first && chain_gap) || side_out.skip;
    chain_dev_next = chain_base_dev;
    chain_magnitude_next = chain_base_magnitude;
    chain_level_next = chain_level;
    chain_level_fail_next = chain_base_level_fail;
    if (!side_out.skip) begin
      chain_valid_next = 1'b1;
      chain_ratio_next = ratio;
      chain_level_next = log2_x;
      if (chain_base_valid) begin
        chain_level_fail_next = chain_base_level_fail
                              || (side_out.level_on && (level_magnitude > DEV_W'(side_out.level_tol)));
        chain_fail_next = chain_base_fail || (block_magnitude > DEV_W'(side_out.tol));
        if (block_magnitude > chain_base_magnitude) begin
          chain_dev_next       = block_deviation;
          chain_magnitude_next = block_magnitude;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_valid      <= 1'b0;
      chain_ratio      <= '0;
      chain_fail       <= 1'b0;
      chain_gap        <= 1'b0;
      chain_dev        <= '0;
      chain_magnitude  <= '0;
      chain_level      <= '0;
      chain_level_fail <= 1'b0;
      closed_valid     <= 1'b0;
      closed_ratio     <= '0;
      closed_fail      <= 1'b0;
      closed_gap       <= 1'b0;
      closed_dev       <= '0;
      closed_level     <= 1'b0;
    end else if (log_out_valid && !side_out.look) begin
      chain_valid      <= chain_valid_next;
      chain_ratio      <= chain_ratio_next;
      chain_fail       <= chain_fail_next;
      chain_gap        <= chain_gap_next;
      chain_dev        <= chain_dev_next;
      chain_magnitude  <= chain_magnitude_next;
      chain_level      <= chain_level_next;
      chain_level_fail <= chain_level_fail_next;
      if (side_out.last) begin
        closed_valid <= chain_valid_next;
        closed_ratio <= chain_ratio_next;
        closed_fail  <= chain_fail_next || span_fail || span_fail_now;
        closed_gap   <= chain_gap_next;
        closed_dev   <= chain_dev_next;
        closed_level <= chain_level_fail_next;
      end
    end
  end

  // The first block of a window clears the span result, because no span
  // that ends in that block is compared.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_fail <= 1'b0;
    end else if (log_out_valid && !side_out.look && side_out.first) begin
      span_fail <= 1'b0;
    end else if (span_fail_now) begin
      span_fail <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Look-ahead comparison
  // ---------------------------------------------------------------------------
  assign look_deviation = DEV_W'(ratio) - DEV_W'(closed_ratio);
  assign look_magnitude = $unsigned(look_deviation[DEV_W-1] ? -look_deviation : look_deviation);
  assign look_compare   = log_out_valid && side_out.look && !side_out.skip && closed_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_done     <= 1'b0;
      look_fail     <= 1'b0;
      look_compared <= 1'b0;
      look_dev      <= '0;
    end else begin
      look_done     <= (log_out_valid && side_out.look) || skip_only_pipe[LOG2_STAGES-1];
      look_fail     <= look_compare && (look_magnitude > DEV_W'(side_out.tol));
      look_compared <= look_compare;
      look_dev      <= look_compare ? look_deviation : DEV_ZERO;
    end
  end

endmodule
