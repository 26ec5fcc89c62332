// =============================================================================
// nsd_qual_segment.sv
// Segment, gap-run, DC and crest tests of the qualifier
// =============================================================================

module nsd_qual_segment
  import nsd_pkg::*;
#(
    parameter int SEG_W          = 33,
    parameter int RUN_W          = 14,
    parameter int DC_WIN_LIMIT_W = 25,
    parameter int DC_SEG_LIMIT_W = 23
) (
    input logic clk,
    input logic rst_n,

    // Stage 1 pair of the qualifier, with the limits of its window
    input logic                              pair_valid,
    input logic                              pair_first,
    input logic                              pair_clip,
    input logic                              pair_seg_start,
    input logic                              pair_seg_end,
    input cplx_sample_t                      pair_x,
    input cplx_sample_t                      pair_y,
    input logic         [         POW_W-1:0] pair_x_pow,
    input logic         [         POW_W-1:0] pair_gap_floor,
    input logic         [         RUN_W-1:0] pair_run_limit,
    input logic         [DC_WIN_LIMIT_W-1:0] pair_dc_win_limit,
    input logic         [DC_SEG_LIMIT_W-1:0] pair_dc_seg_limit,
    input logic         [               7:0] pair_crest_min,
    input logic                              pair_crest_on,

    // Stage 2 segment sums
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
    output logic signed [7:0] win_gain_dev,

    output logic win_gap_run,
    output logic win_dc,
    output logic win_crest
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

  localparam int DC_WIN_W = ADC_W + LOG2N_MAX;
  localparam int DC_SEG_W = ADC_W + LOG2N_MAX - SEGMENT_LOG2;
  localparam int CREST_W = 8 + SEG_W;

  typedef logic signed [DC_WIN_W-1:0] dc_win_t;
  typedef logic signed [DC_SEG_W-1:0] dc_seg_t;

  localparam logic [RUN_W-1:0] RUN_ONE = 1;
  localparam logic [RUN_W-1:0] RUN_FULL = '1;

  localparam logic signed [DEV_W-1:0] DEV_ZERO = '0;
  localparam logic signed [DEV_W-1:0] DEV_REPORT_MAX = 127;
  localparam logic signed [DEV_W-1:0] DEV_REPORT_MIN = -128;

  logic        [         SEG_W-1:0] gap_threshold;
  seg_side_t                        side_in;
  seg_side_t                        side_pipe             [SIDE_STAGES];
  logic                             side_valid            [SIDE_STAGES];

  logic                             log2_valid;
  logic        [        LOG2_W-1:0] log2_x;
  logic        [        LOG2_W-1:0] log2_y;
  logic                             log2_valid_x;
  logic                             log2_valid_y;

  logic signed [       RATIO_W-1:0] ratio;
  logic signed [       RATIO_W-1:0] ratio_first;
  logic signed [         DEV_W-1:0] deviation;

  logic                             dev_valid_s4;
  seg_side_t                        side_s4;
  logic signed [         DEV_W-1:0] deviation_s4;
  logic        [         DEV_W-1:0] magnitude_s4;

  sample_t                          rail_word             [      RAILS];
  sample_t                          rail_used             [      RAILS];
  logic        [         POW_W-1:0] x_pow_used;
  logic                             pair_low;
  logic        [         RUN_W-1:0] run_length;
  logic        [         RUN_W-1:0] run_next;
  logic                             run_fail;
  logic                             run_fail_next;
  dc_win_t                          dc_win                [      RAILS];
  dc_win_t                          dc_win_next           [      RAILS];
  dc_seg_t                          dc_seg                [      RAILS];
  dc_seg_t                          dc_seg_next           [      RAILS];
  logic        [         POW_W-1:0] peak_seg;
  logic        [         POW_W-1:0] peak_seg_next;

  dc_win_t                          dc_win_q2             [      RAILS];
  dc_seg_t                          dc_seg_q2             [      RAILS];
  logic        [         POW_W-1:0] peak_seg_q2;
  logic                             run_fail_q2;
  logic        [DC_WIN_LIMIT_W-1:0] dc_win_limit_q2;
  logic        [DC_SEG_LIMIT_W-1:0] dc_seg_limit_q2;
  logic        [               7:0] crest_min_q2;
  logic                             crest_on_q2;
  logic        [      DC_WIN_W-1:0] dc_win_magnitude      [      RAILS];
  logic        [      DC_SEG_W-1:0] dc_seg_magnitude      [      RAILS];
  logic        [         RAILS-1:0] dc_win_over;
  logic        [         RAILS-1:0] dc_seg_over;

  logic                             fault_valid_q3;
  logic                             fault_first_q3;
  logic                             fault_last_q3;
  logic                             run_fail_q3;
  logic                             dc_fail_q3;
  logic                             crest_on_q3;
  logic        [       CREST_W-1:0] crest_peak_q3;
  logic        [       CREST_W-1:0] crest_floor_q3;

  logic                             window_dc;
  logic                             window_crest;
  logic                             window_dc_next;
  logic                             window_crest_next;

  logic                             window_gap;
  logic                             window_step;
  logic signed [         DEV_W-1:0] window_dev;
  logic        [         DEV_W-1:0] window_magnitude;
  logic signed [         DEV_W-1:0] window_dev_next;
  logic        [         DEV_W-1:0] window_magnitude_next;

  // ---------------------------------------------------------------------------
  // Stage 2: gap run, rail sums and segment peak
  // ---------------------------------------------------------------------------
  // Clipped pairs add nothing to the sums and end a run.
  assign rail_word[RAIL_REF_I] = pair_x.re;
  assign rail_word[RAIL_REF_Q] = pair_x.im;
  assign rail_word[RAIL_OBS_I] = pair_y.re;
  assign rail_word[RAIL_OBS_Q] = pair_y.im;
  assign x_pow_used            = pair_clip ? '0 : pair_x_pow;
  assign pair_low              = !pair_clip && (pair_x_pow < pair_gap_floor);

  always_comb begin
    if (!pair_low) begin
      run_next = '0;
    end else if (pair_first) begin
      run_next = RUN_ONE;
    end else if (run_length == RUN_FULL) begin
      run_next = RUN_FULL;
    end else begin
      run_next = run_length + RUN_ONE;
    end
    run_fail_next = (!pair_first && run_fail)
                  || ((pair_run_limit != '0) && (run_next >= pair_run_limit));

    for (int rail = 0; rail < RAILS; rail++) begin
      rail_used[rail] = pair_clip ? sample_t'(0) : rail_word[rail];
      dc_win_next[rail] = (pair_first ? dc_win_t'(0) : dc_win[rail]) + dc_win_t'(rail_used[rail]);
      dc_seg_next[rail] = (pair_seg_start ? dc_seg_t'(0) : dc_seg[rail]) + dc_seg_t'(rail_used[rail]);
    end

    peak_seg_next = (pair_seg_start || (x_pow_used > peak_seg)) ? x_pow_used : peak_seg;
  end

  always_ff @(posedge clk) begin
    if (pair_valid) begin
      run_length <= run_next;
      run_fail   <= run_fail_next;
      dc_win     <= dc_win_next;
      dc_seg     <= dc_seg_next;
      peak_seg   <= peak_seg_next;
    end
    if (pair_valid && pair_seg_end) begin
      dc_win_q2       <= dc_win_next;
      dc_seg_q2       <= dc_seg_next;
      peak_seg_q2     <= peak_seg_next;
      run_fail_q2     <= run_fail_next;
      dc_win_limit_q2 <= pair_dc_win_limit;
      dc_seg_limit_q2 <= pair_dc_seg_limit;
      crest_min_q2    <= pair_crest_min;
      crest_on_q2     <= pair_crest_on;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: DC limits and crest products
  // ---------------------------------------------------------------------------
  // Both limits are zero exactly when dc_limit is, which turns the test off.
  always_comb begin
    for (int rail = 0; rail < RAILS; rail++) begin
      dc_win_magnitude[rail] = $unsigned(dc_win_q2[rail] < 0 ? -dc_win_q2[rail] : dc_win_q2[rail]);
      dc_seg_magnitude[rail] = $unsigned(dc_seg_q2[rail] < 0 ? -dc_seg_q2[rail] : dc_seg_q2[rail]);
      dc_win_over[rail]      = dc_win_magnitude[rail] > DC_WIN_W'(dc_win_limit_q2);
      dc_seg_over[rail]      = dc_seg_magnitude[rail] > dc_seg_limit_q2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_valid_q3 <= 1'b0;
    end else begin
      fault_valid_q3 <= seg_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (seg_valid) begin
      fault_first_q3 <= seg_first;
      fault_last_q3  <= seg_last;
      run_fail_q3    <= run_fail_q2;
      dc_fail_q3     <= (dc_seg_limit_q2 != '0) && ((|dc_seg_over) || (seg_last && (|dc_win_over)));
      crest_on_q3    <= crest_on_q2;
      crest_peak_q3  <= CREST_W'(peak_seg_q2) << seg_log2n;
      crest_floor_q3 <= CREST_W'(crest_min_q2) * CREST_W'(seg_sum_x);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: short-fault result of the window
  // ---------------------------------------------------------------------------
  assign window_dc_next = dc_fail_q3 || (!fault_first_q3 && window_dc);
  assign window_crest_next = (crest_on_q3 && (crest_peak_q3 < crest_floor_q3))
                           || (!fault_first_q3 && window_crest);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_dc    <= 1'b0;
      window_crest <= 1'b0;
      win_gap_run  <= 1'b0;
      win_dc       <= 1'b0;
      win_crest    <= 1'b0;
    end else if (fault_valid_q3) begin
      window_dc    <= window_dc_next;
      window_crest <= window_crest_next;
      if (fault_last_q3) begin
        win_gap_run <= run_fail_q3;
        win_dc      <= window_dc_next;
        win_crest   <= window_crest_next;
      end
    end
  end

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
