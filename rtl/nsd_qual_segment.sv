// =============================================================================
// nsd_qual_segment.sv
// Segment gap and gain-step tests of the qualifier
// =============================================================================

module nsd_qual_segment
  import nsd_pkg::*;
#(
    parameter int SEG_W = 33
) (
    input logic clk,
    input logic rst_n,

    input logic               seg_valid,
    input logic               seg_first,
    input logic               seg_last,
    input logic [  SEG_W-1:0] seg_sum_x,
    input logic [  SEG_W-1:0] seg_sum_y,
    input logic [LOG2N_W-1:0] seg_log2n,
    input logic [  POW_W-1:0] seg_gap_floor,
    input logic [        7:0] seg_gain_tol,

    output logic              win_valid,
    output logic              win_gap,
    output logic              win_gain_step,
    output logic signed [7:0] win_gain_dev
);

  localparam int LOG2_W = 12;
  localparam int RATIO_W = LOG2_W + 1;
  localparam int DEV_W = LOG2_W + 2;
  localparam int TOL_W = 8;

  typedef struct packed {
    logic             first;
    logic             last;
    logic             gap;
    logic [TOL_W-1:0] gain_tol;
  } seg_side_t;

  localparam int SIDE_STAGES = 3;

  localparam logic [LOG2N_W-1:0] SEG_LOG2 = 3;

  localparam logic signed [DEV_W-1:0] DEV_ZERO = '0;
  localparam logic signed [DEV_W-1:0] DEV_REPORT_MAX = 127;
  localparam logic signed [DEV_W-1:0] DEV_REPORT_MIN = -128;

  logic        [  SEG_W-1:0] gap_threshold;
  seg_side_t                 side_in;
  seg_side_t                 side_pipe             [SIDE_STAGES];
  logic                      side_valid            [SIDE_STAGES];

  logic                      log2_valid;
  logic        [ LOG2_W-1:0] log2_x;
  logic        [ LOG2_W-1:0] log2_y;
  logic                      log2_valid_x;
  logic                      log2_valid_y;

  logic signed [RATIO_W-1:0] ratio;
  logic signed [RATIO_W-1:0] ratio_first;
  logic signed [  DEV_W-1:0] deviation;

  logic                      dev_valid_s4;
  seg_side_t                 side_s4;
  logic signed [  DEV_W-1:0] deviation_s4;
  logic        [  DEV_W-1:0] magnitude_s4;

  logic                      window_gap;
  logic                      window_step;
  logic signed [  DEV_W-1:0] window_dev;
  logic        [  DEV_W-1:0] window_magnitude;
  logic signed [  DEV_W-1:0] window_dev_next;
  logic        [  DEV_W-1:0] window_magnitude_next;

  // ---------------------------------------------------------------------------
  // Logarithms of the segment powers
  // ---------------------------------------------------------------------------
  nsd_qual_log2 #(
      .VALUE_W(SEG_W),
      .LOG2_W (LOG2_W)
  ) u_log2_x (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (seg_valid),
      .in_value (seg_sum_x),
      .out_valid(log2_valid_x),
      .out_log2 (log2_x)
  );

  nsd_qual_log2 #(
      .VALUE_W(SEG_W),
      .LOG2_W (LOG2_W)
  ) u_log2_y (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (seg_valid),
      .in_value (seg_sum_y),
      .out_valid(log2_valid_y),
      .out_log2 (log2_y)
  );

  assign log2_valid = log2_valid_x && log2_valid_y;

  // ---------------------------------------------------------------------------
  // Gap test and side pipeline
  // ---------------------------------------------------------------------------
  // seg_sum_x < gap_floor * 2^(L-3) equals a segment mean below the floor.
  assign gap_threshold = SEG_W'(seg_gap_floor) << (seg_log2n - SEG_LOG2);

  always_comb begin
    side_in.first    = seg_first;
    side_in.last     = seg_last;
    side_in.gap      = seg_sum_x < gap_threshold;
    side_in.gain_tol = seg_gain_tol;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < SIDE_STAGES; stage++) begin
        side_valid[stage] <= 1'b0;
      end
    end else begin
      side_valid[0] <= seg_valid;
      for (int stage = 1; stage < SIDE_STAGES; stage++) begin
        side_valid[stage] <= side_valid[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seg_valid) begin
      side_pipe[0] <= side_in;
    end
    for (int stage = 1; stage < SIDE_STAGES; stage++) begin
      if (side_valid[stage-1]) begin
        side_pipe[stage] <= side_pipe[stage-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Deviation from the first segment
  // ---------------------------------------------------------------------------
  assign ratio = $signed({1'b0, log2_y}) - $signed({1'b0, log2_x});
  assign deviation = side_pipe[SIDE_STAGES-1].first ? DEV_ZERO : DEV_W'(ratio) - DEV_W'(ratio_first);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dev_valid_s4 <= 1'b0;
    end else begin
      dev_valid_s4 <= log2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (log2_valid && side_pipe[SIDE_STAGES-1].first) begin
      ratio_first <= ratio;
    end
    if (log2_valid) begin
      side_s4      <= side_pipe[SIDE_STAGES-1];
      deviation_s4 <= deviation;
    end
  end

  assign magnitude_s4 = $unsigned(deviation_s4[DEV_W-1] ? -deviation_s4 : deviation_s4);

  // ---------------------------------------------------------------------------
  // Window result
  // ---------------------------------------------------------------------------
  // Keep the first deviation of the largest magnitude, so ties go to the
  // lowest segment.
  always_comb begin
    if (side_s4.first) begin
      window_dev_next       = deviation_s4;
      window_magnitude_next = magnitude_s4;
    end else if (magnitude_s4 > window_magnitude) begin
      window_dev_next       = deviation_s4;
      window_magnitude_next = magnitude_s4;
    end else begin
      window_dev_next       = window_dev;
      window_magnitude_next = window_magnitude;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid        <= 1'b0;
      window_gap       <= 1'b0;
      window_step      <= 1'b0;
      window_dev       <= '0;
      window_magnitude <= '0;
    end else begin
      win_valid <= dev_valid_s4 && side_s4.last;
      if (dev_valid_s4) begin
        window_gap <= side_s4.gap || (!side_s4.first && window_gap);
        window_step <= (magnitude_s4 > DEV_W'(side_s4.gain_tol)) || (!side_s4.first && window_step);
        window_dev <= window_dev_next;
        window_magnitude <= window_magnitude_next;
      end
    end
  end

  assign win_gap       = window_gap;
  assign win_gain_step = window_step;

  always_comb begin
    if (window_dev > DEV_REPORT_MAX) begin
      win_gain_dev = 8'sd127;
    end else if (window_dev < DEV_REPORT_MIN) begin
      win_gain_dev = -8'sd128;
    end else begin
      win_gain_dev = 8'(window_dev);
    end
  end

endmodule
