// =============================================================================
// nsd_qualifier.sv
// Window statistics, limits and one verdict per window
// =============================================================================

module nsd_qualifier
  import nsd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Every unit takes the whole configuration and reads only its own fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // The qualifier reads the pair fields, not the look-ahead service flag.
    /* verilator lint_off UNUSEDSIGNAL */
    input sample_bus_t fe_bus,
    /* verilator lint_on UNUSEDSIGNAL */
    // Inputs are matched to windows by order, and the bound assertions check
    // their tags.
    /* verilator lint_off UNUSEDSIGNAL */
    input tail_event_t fe_tail,
    input corr_close_t corr_close,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic [HIST_BIN_W-1:0] regs_qual_hist_addr,
    output logic [COUNT_W-1:0]    qual_regs_hist_data,

    output verdict_t    qual_verdict,
    output qual_stats_t qual_stats,
    output logic        qual_seq_busy
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int SEG_LOG2 = SEGMENT_LOG2;
  localparam int INDEX_W = LOG2N_MAX;
  localparam int SEG_MASK_W = LOG2N_MAX - SEG_LOG2;
  localparam int SUM_W = POW_W + LOG2N_MAX;
  localparam int SEG_W = POW_W + LOG2N_MAX - SEG_LOG2;
  localparam int SHIFT_W = 5;
  localparam int PAPR_W = 8;
  localparam int PAPR_FRAC = 3;
  localparam int PAPR_PEAK_W = POW_W + LOG2N_MAX + PAPR_FRAC;
  localparam int PAPR_SUM_W = PAPR_W + SUM_W;
  localparam int PAPR_CMP_W = PAPR_SUM_W;
  localparam int CLIP_FRAC_W = 16;
  localparam int CLIP_SCALE_W = COUNT_W + CLIP_FRAC_W - LOG2N_MIN_SMALL;
  localparam int TOL_W = 8;
  localparam int END_STAGES = 6;
  localparam int DEV_W = 14;
  localparam int RUN_W = 14;
  localparam int DC_LIMIT_W = 16;
  localparam int DC_SCALE_W = 8;
  localparam int DC_PRODUCT_W = DC_LIMIT_W + DC_SCALE_W + LOG2N_MAX / 2;
  localparam int DC_WIN_LIMIT_W = DC_PRODUCT_W - 7;
  localparam int DC_SEG_LIMIT_W = DC_WIN_LIMIT_W - 2;
  localparam int CREST_W = 8;
  localparam int OWN_SCALE_W = PHI_LOG_W + 3;

  // sqrt(2) * 128, for the DC limit of an odd pair-count exponent
  localparam logic [DC_SCALE_W-1:0] DC_SCALE_EVEN = 8'd128;
  localparam logic [DC_SCALE_W-1:0] DC_SCALE_ODD = 8'd181;
  localparam int DC_SCALE_SHIFT = 7;

  localparam logic signed [DEV_W-1:0] DEV_REPORT_MAX = 127;
  localparam logic signed [DEV_W-1:0] DEV_REPORT_MIN = -128;

  localparam logic [HIST_BIN_W-1:0] BIN_TOP = HIST_BIN_W'(HIST_BINS - 1);
  localparam logic [INDEX_W-1:0] INDEX_ONE = 1;
  localparam logic [COUNT_W-1:0] COUNT_ONE = 1;
  localparam logic [LOG2N_W-1:0] SEG_LOG2N = LOG2N_W'(SEG_LOG2);
  localparam logic [LOG2N_W-1:0] PAPR_LOG2N = LOG2N_W'(PAPR_FRAC);
  localparam logic [LOG2N_W-1:0] CLIP_LOG2N = LOG2N_W'(CLIP_FRAC_W);
  localparam logic [LOG2N_W-1:0] WIDEN_LOG2N = LOG2N_W'(LOG2N_MIN);
  localparam logic [PHI_SHIFT_W-1:0] OWN_SHIFT_TOP = PHI_SHIFT_W'(13);
  localparam logic [OWN_SCALE_W-1:0] OWN_TWO_STEPS = OWN_SCALE_W'(2 << PHI_SCALE_STEP_W);
  localparam logic [OWN_SCALE_W-1:0] OWN_SCALE_TOP = OWN_SCALE_W'(PHI_SCALE_OFFSET);

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [SHIFT_W-1:0]        hist_shift;
    logic [HIST_BIN_W-1:0]     occ_bin;
    logic [COUNT_W-1:0]        occ_min;
    logic [POW_W-1:0]          pwr_min;
    logic [POW_W-1:0]          pwr_max;
    logic [PAPR_W-1:0]         papr_min;
    logic [PAPR_W-1:0]         papr_max;
    logic [CLIP_FRAC_W-1:0]    clip_frac;
    logic [TOL_W-1:0]          gain_tol;
    logic [POW_W-1:0]          gap_floor;
    logic [RUN_W-1:0]          run_limit;
    logic [DC_WIN_LIMIT_W-1:0] dc_win_limit;
    logic [DC_SEG_LIMIT_W-1:0] dc_seg_limit;
    logic [CREST_W-1:0]        crest_min;
    logic                      crest_on;
  } limits_t;

  typedef struct packed {
    logic     valid;
    logic     closed;
    cause_e   abort_cause;
    win_tag_t tag;
  } win_end_t;

  typedef struct packed {
    logic [POW_W-1:0]       pwr_min;
    logic [POW_W-1:0]       pwr_max;
    logic [PAPR_W-1:0]      papr_min;
    logic [PAPR_W-1:0]      papr_max;
    logic [CLIP_FRAC_W-1:0] clip_frac;
    logic [COUNT_W-1:0]     occ_min;
  } close_limits_t;

  typedef struct packed {
    logic [SUM_W-1:0]              sum_x;
    logic [SUM_W-1:0]              sum_y;
    logic [POW_W-1:0]              peak_x;
    logic [RAILS-1:0][COUNT_W-1:0] clip_rail;
    logic [COUNT_W-1:0]            clip_pair;
    logic [COUNT_W-1:0]            occ_count;
  } window_sums_t;

  typedef struct packed {
    logic                    valid;
    win_tag_t                tag;
    cause_mask_t             mask;
    logic                    block_fail;
    logic signed [DEV_W-1:0] block_dev;
  } pending_t;

  typedef struct packed {
    logic valid;
    logic ok;
    logic halt;
  } tail_flags_t;

  typedef struct packed {
    logic valid;
    logic overrun;
    logic phi_sat;
    logic phi_low;
  } corr_flags_t;

  typedef struct packed {
    logic                    valid;
    logic                    fail;
    logic                    compared;
    logic signed [DEV_W-1:0] dev;
  } look_flags_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  limits_t                          limits;
  limits_t                          limits_now;
  close_limits_t                    close_limits;

  logic          [     INDEX_W-1:0] pair_index;
  logic          [     INDEX_W-1:0] index_now;
  logic          [  SEG_MASK_W-1:0] seg_mask_now;
  logic          [  SEG_MASK_W-1:0] seg_offset_now;
  logic          [       POW_W-1:0] x_pow_scaled;
  logic          [     LOG2N_W-1:0] widen_now;
  logic          [     LOG2N_W-1:0] seg_log2n_now;
  logic          [DC_PRODUCT_W-1:0] dc_win_product;
  logic          [DC_PRODUCT_W-1:0] dc_seg_product;

  logic                             pair_q1;
  logic                             first_q1;
  logic                             last_q1;
  logic                             clip_q1;
  logic          [       RAILS-1:0] rail_hit_q1;
  logic                             seg_start_q1;
  logic                             seg_end_q1;
  logic                             seg_zero_q1;
  win_tag_t                         tag_q1;
  logic          [       POW_W-1:0] x_pow_q1;
  logic          [       POW_W-1:0] y_pow_q1;
  cplx_sample_t                     x_q1;
  cplx_sample_t                     y_q1;
  logic          [  HIST_BIN_W-1:0] bin_q1;
  win_end_t                         end_q1;

  window_sums_t                     sums;
  window_sums_t                     sums_next;
  logic          [       POW_W-1:0] x_pow_used;
  logic          [       POW_W-1:0] y_pow_used;
  logic          [       SEG_W-1:0] seg_x;
  logic          [       SEG_W-1:0] seg_y;
  logic          [       SEG_W-1:0] seg_x_next;
  logic          [       SEG_W-1:0] seg_y_next;

  logic                             close_valid_q2;
  window_sums_t                     close_sums;
  win_tag_t                         close_tag;
  logic                             seg_valid_q2;
  logic                             seg_zero_q2;
  logic                             seg_last_q2;
  logic          [       SEG_W-1:0] seg_x_q2;
  logic          [       SEG_W-1:0] seg_y_q2;
  logic          [     LOG2N_W-1:0] seg_log2n_q2;
  logic          [       POW_W-1:0] seg_gap_floor_q2;
  logic          [       TOL_W-1:0] seg_gain_tol_q2;
  win_end_t                         end_pipe           [END_STAGES];

  logic                             eval_valid_q3;
  logic          [       POW_W-1:0] pwr_x_q3;
  logic          [       POW_W-1:0] pwr_y_q3;
  logic          [ PAPR_PEAK_W-1:0] papr_peak_q3;
  logic          [  PAPR_SUM_W-1:0] papr_floor_q3;
  logic          [  PAPR_SUM_W-1:0] papr_ceiling_q3;
  logic          [CLIP_SCALE_W-1:0] clip_scaled_q3;
  logic                             occ_fail_q3;
  logic          [     COUNT_W-1:0] occ_below;
  logic          [       POW_W-1:0] pwr_min_q3;
  logic          [       POW_W-1:0] pwr_max_q3;
  logic          [ CLIP_FRAC_W-1:0] clip_frac_q3;
  logic                             own_test_q3;
  logic          [ OWN_SCALE_W-1:0] own_steps_q3;
  logic          [ PHI_RATIO_W-1:0] own_ratio_q3;
  logic          [ OWN_SCALE_W-1:0] own_peak_log_q3;

  logic                             fail_power_low_q4;
  logic                             fail_power_high_q4;
  logic                             fail_papr_low_q4;
  logic                             fail_papr_high_q4;
  logic                             fail_clip_q4;
  logic                             fail_occ_q4;
  logic                             fail_phi_scale_q4;

  logic                             block_closed_fail;
  logic                             block_closed_gap;
  logic signed   [       DEV_W-1:0] block_closed_dev;
  look_flags_t                      look_in;
  look_flags_t                      look_held;
  look_flags_t                      look_now;
  logic                             look_avail;
  logic                             join_block_fail;
  logic signed   [       DEV_W-1:0] join_block_dev;
  logic signed   [       DEV_W-1:0] block_dev;
  logic          [       DEV_W-1:0] join_magnitude;
  logic          [       DEV_W-1:0] look_magnitude;
  logic signed   [             7:0] block_dev_report;

  logic                             seg_win_valid;
  logic                             seg_win_gap;
  logic                             seg_win_gain_step;
  logic signed   [             7:0] seg_win_gain_dev;
  logic                             seg_win_gap_run;
  logic                             seg_win_dc;
  logic                             seg_win_crest;
  logic                             block_closed_level;

  tail_flags_t                      tail_in;
  corr_flags_t                      corr_in;
  tail_flags_t                      tail_held;
  tail_flags_t                      tail_next;
  corr_flags_t                      corr_held;
  pending_t                         pending;
  win_end_t                         end_join;
  logic                             tail_ok_now;
  logic                             tail_halt_now;
  logic                             corr_overrun_now;
  logic                             corr_phi_sat_now;
  logic                             corr_phi_low_now;
  logic                             tail_avail;
  logic                             corr_avail;
  cause_mask_t                      stats_mask;
  cause_mask_t                      input_mask;
  logic                             join_valid;
  logic                             join_closed;
  win_tag_t                         join_tag;
  cause_mask_t                      join_mask;
  cause_mask_t                      verdict_mask;
  logic                             join_ready;
  logic                             abort_now;
  logic                             verdict_fire;
  logic                             verdict_block_step;
  logic                             inputs_take;
  cause_e                           verdict_cause;
  logic                             end_busy;

  // ---------------------------------------------------------------------------
  // Window limits, sampled with the first pair
  // ---------------------------------------------------------------------------
  always_comb begin
    limits_now.hist_shift = cfg.hist_shift;
    limits_now.occ_bin    = cfg.occ_bin;
    limits_now.occ_min    = cfg.occ_min;
    limits_now.pwr_min    = cfg.pwr_min;
    limits_now.pwr_max    = cfg.pwr_max;
    limits_now.papr_min   = cfg.papr_min;
    limits_now.papr_max   = cfg.papr_max;
    limits_now.clip_frac  = cfg.clip_frac;
    limits_now.gain_tol   = cfg.gain_tol;
    limits_now.gap_floor  = cfg.gap_floor;

    // R = gap_run * 2^floor(max(0, L - 10) / 2)
    limits_now.run_limit  = RUN_W'(cfg.gap_run) << (widen_now >> 1);

    // D(l) = floor(dc_limit * K * 2^floor(l / 2) / 128) for 2^l pairs
    limits_now.dc_win_limit = DC_WIN_LIMIT_W'(dc_win_product >> DC_SCALE_SHIFT);
    limits_now.dc_seg_limit = DC_SEG_LIMIT_W'(dc_seg_product >> DC_SCALE_SHIFT);

    limits_now.crest_min  = cfg.crest_min;
    limits_now.crest_on   = (cfg.crest_min != '0) && (fe_bus.tag.log2n >= WIDEN_LOG2N);
  end

  assign widen_now = (fe_bus.tag.log2n > WIDEN_LOG2N) ? fe_bus.tag.log2n - WIDEN_LOG2N : '0;
  assign seg_log2n_now = fe_bus.tag.log2n - SEG_LOG2N;
  assign dc_win_product = (DC_PRODUCT_W'(cfg.dc_limit)
                           * DC_PRODUCT_W'(fe_bus.tag.log2n[0] ? DC_SCALE_ODD : DC_SCALE_EVEN))
                        << (fe_bus.tag.log2n >> 1);
  assign dc_seg_product = (DC_PRODUCT_W'(cfg.dc_limit)
                           * DC_PRODUCT_W'(seg_log2n_now[0] ? DC_SCALE_ODD : DC_SCALE_EVEN))
                        << (seg_log2n_now >> 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limits <= '0;
    end else if (fe_bus.pair && fe_bus.first) begin
      limits <= limits_now;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: pair position and histogram bin
  // ---------------------------------------------------------------------------
  assign index_now = fe_bus.first ? '0 : pair_index + INDEX_ONE;
  assign seg_mask_now = SEG_MASK_W'((INDEX_ONE << (fe_bus.tag.log2n - SEG_LOG2N)) - INDEX_ONE);
  assign seg_offset_now = SEG_MASK_W'(index_now) & seg_mask_now;
  assign x_pow_scaled = fe_bus.x_pow >> (fe_bus.first ? limits_now.hist_shift : limits.hist_shift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_index <= '0;
      pair_q1    <= 1'b0;
      first_q1   <= 1'b0;
      last_q1    <= 1'b0;
      end_q1     <= '0;
    end else begin
      if (fe_bus.pair) begin
        pair_index <= index_now;
      end
      pair_q1      <= fe_bus.pair;
      first_q1     <= fe_bus.pair && fe_bus.first;
      last_q1      <= fe_bus.pair && fe_bus.last;
      end_q1.valid <= (fe_bus.pair && fe_bus.last) || fe_bus.abort;
      if ((fe_bus.pair && fe_bus.last) || fe_bus.abort) begin
        end_q1.closed      <= fe_bus.pair;
        end_q1.abort_cause <= fe_bus.abort_cause;
        end_q1.tag         <= fe_bus.tag;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fe_bus.pair) begin
      clip_q1      <= fe_bus.clip;
      rail_hit_q1  <= fe_bus.rail_hit;
      seg_start_q1 <= seg_offset_now == '0;
      seg_end_q1   <= seg_offset_now == seg_mask_now;
      seg_zero_q1  <= (index_now <= INDEX_W'(seg_mask_now));
      tag_q1       <= fe_bus.tag;
      x_pow_q1     <= fe_bus.x_pow;
      y_pow_q1     <= fe_bus.y_pow;
      x_q1         <= fe_bus.x;
      y_q1         <= fe_bus.y;
      bin_q1       <= (x_pow_scaled > POW_W'(BIN_TOP)) ? BIN_TOP : HIST_BIN_W'(x_pow_scaled);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: window sums
  // ---------------------------------------------------------------------------
  // Clipped pairs count toward N but add nothing, and the first pair loads.
  assign x_pow_used = clip_q1 ? '0 : x_pow_q1;
  assign y_pow_used = clip_q1 ? '0 : y_pow_q1;

  always_comb begin
    sums_next.sum_x = (first_q1 ? '0 : sums.sum_x) + SUM_W'(x_pow_used);
    sums_next.sum_y = (first_q1 ? '0 : sums.sum_y) + SUM_W'(y_pow_used);
    sums_next.peak_x = (first_q1 || (x_pow_used > sums.peak_x)) ? x_pow_used : sums.peak_x;
    sums_next.clip_pair = (first_q1 ? '0 : sums.clip_pair) + COUNT_W'(clip_q1);
    sums_next.occ_count = (first_q1 ? '0 : sums.occ_count)
                        + COUNT_W'(!clip_q1 && (bin_q1 >= limits.occ_bin));
    for (int rail = 0; rail < RAILS; rail++) begin
      sums_next.clip_rail[rail] = (first_q1 ? '0 : sums.clip_rail[rail])
                                + COUNT_W'(rail_hit_q1[rail]);
    end

    seg_x_next = (seg_start_q1 ? '0 : seg_x) + SEG_W'(x_pow_used);
    seg_y_next = (seg_start_q1 ? '0 : seg_y) + SEG_W'(y_pow_used);
  end

  always_ff @(posedge clk) begin
    if (pair_q1) begin
      sums  <= sums_next;
      seg_x <= seg_x_next;
      seg_y <= seg_y_next;
    end
  end

  // Closed window and finished segment
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_valid_q2 <= 1'b0;
      seg_valid_q2   <= 1'b0;
    end else begin
      close_valid_q2 <= pair_q1 && last_q1;
      seg_valid_q2   <= pair_q1 && seg_end_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (pair_q1 && last_q1) begin
      close_sums             <= sums_next;
      close_tag              <= tag_q1;
      close_limits.pwr_min   <= limits.pwr_min;
      close_limits.pwr_max   <= limits.pwr_max;
      close_limits.papr_min  <= limits.papr_min;
      close_limits.papr_max  <= limits.papr_max;
      close_limits.clip_frac <= limits.clip_frac;
      close_limits.occ_min   <= limits.occ_min;
    end
    if (pair_q1 && seg_end_q1) begin
      seg_zero_q2      <= seg_zero_q1;
      seg_last_q2      <= last_q1;
      seg_x_q2         <= seg_x_next;
      seg_y_q2         <= seg_y_next;
      seg_log2n_q2     <= tag_q1.log2n;
      seg_gap_floor_q2 <= limits.gap_floor;
      seg_gain_tol_q2  <= limits.gain_tol;
    end
  end

  // ---------------------------------------------------------------------------
  // Histogram
  // ---------------------------------------------------------------------------
  nsd_qual_hist u_hist (
      .clk       (clk),
      .rst_n     (rst_n),
      .hist_pair (pair_q1),
      .hist_first(first_q1),
      .hist_last (last_q1),
      .hist_count(!clip_q1),
      .hist_bin  (bin_q1),
      .hist_hold (cfg.tlm_hold),
      .read_addr (regs_qual_hist_addr),
      .read_data (qual_regs_hist_data)
  );

  // ---------------------------------------------------------------------------
  // Segment tests
  // ---------------------------------------------------------------------------
  nsd_qual_segment #(
      .SEG_W         (SEG_W),
      .RUN_W         (RUN_W),
      .DC_WIN_LIMIT_W(DC_WIN_LIMIT_W),
      .DC_SEG_LIMIT_W(DC_SEG_LIMIT_W)
  ) u_segment (
      .clk              (clk),
      .rst_n            (rst_n),
      .pair_valid       (pair_q1),
      .pair_first       (first_q1),
      .pair_clip        (clip_q1),
      .pair_seg_start   (seg_start_q1),
      .pair_seg_end     (seg_end_q1),
      .pair_x           (x_q1),
      .pair_y           (y_q1),
      .pair_x_pow       (x_pow_q1),
      .pair_gap_floor   (limits.gap_floor),
      .pair_run_limit   (limits.run_limit),
      .pair_dc_win_limit(limits.dc_win_limit),
      .pair_dc_seg_limit(limits.dc_seg_limit),
      .pair_crest_min   (limits.crest_min),
      .pair_crest_on    (limits.crest_on),
      .seg_valid        (seg_valid_q2),
      .seg_first        (seg_zero_q2),
      .seg_last         (seg_last_q2),
      .seg_sum_x        (seg_x_q2),
      .seg_sum_y        (seg_y_q2),
      .seg_log2n        (seg_log2n_q2),
      .seg_gap_floor    (seg_gap_floor_q2),
      .seg_gain_tol     (seg_gain_tol_q2),
      .win_valid        (seg_win_valid),
      .win_gap          (seg_win_gap),
      .win_gain_step    (seg_win_gain_step),
      .win_gain_dev     (seg_win_gain_dev),
      .win_gap_run      (seg_win_gap_run),
      .win_dc           (seg_win_dc),
      .win_crest        (seg_win_crest)
  );

  // ---------------------------------------------------------------------------
  // Short-block gain test
  // ---------------------------------------------------------------------------
  nsd_qual_block #(
      .DEV_W(DEV_W)
  ) u_block (
      .clk          (clk),
      .rst_n        (rst_n),
      .fe_bus       (fe_bus),
      .gap_floor    (cfg.gap_floor),
      .block_tol    (cfg.block_tol),
      .level_tol    (cfg.level_tol),
      .closed_fail  (block_closed_fail),
      .closed_gap   (block_closed_gap),
      .closed_dev   (block_closed_dev),
      .closed_level (block_closed_level),
      .look_done    (look_in.valid),
      .look_fail    (look_in.fail),
      .look_compared(look_in.compared),
      .look_dev     (look_in.dev)
  );

  // ---------------------------------------------------------------------------
  // Stage 3: means and limit products
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eval_valid_q3 <= 1'b0;
    end else begin
      eval_valid_q3 <= close_valid_q2;
    end
  end

  // Unclipped pairs below the occupied bins. A constant envelope leaves one
  // side of the bin edge empty, so both sides must hold occ_min pairs.
  assign occ_below = (COUNT_ONE << close_tag.log2n) - close_sums.clip_pair - close_sums.occ_count;

  always_ff @(posedge clk) begin
    if (close_valid_q2) begin
      pwr_x_q3 <= POW_W'(close_sums.sum_x >> close_tag.log2n);
      pwr_y_q3 <= POW_W'(close_sums.sum_y >> close_tag.log2n);
      papr_peak_q3 <= PAPR_PEAK_W'(close_sums.peak_x) << (close_tag.log2n + PAPR_LOG2N);
      papr_floor_q3 <= PAPR_SUM_W'(close_limits.papr_min) * PAPR_SUM_W'(close_sums.sum_x);
      papr_ceiling_q3 <= PAPR_SUM_W'(close_limits.papr_max) * PAPR_SUM_W'(close_sums.sum_x);
      clip_scaled_q3 <= CLIP_SCALE_W'(close_sums.clip_pair) << (CLIP_LOG2N - close_tag.log2n);
      occ_fail_q3     <= (close_sums.occ_count < close_limits.occ_min)
                         || (occ_below < close_limits.occ_min);
      pwr_min_q3 <= close_limits.pwr_min;
      pwr_max_q3 <= close_limits.pwr_max;
      clip_frac_q3 <= close_limits.clip_frac;
      own_test_q3 <= (close_tag.phi_shift <= OWN_SHIFT_TOP);
      own_steps_q3 <= OWN_SCALE_W'({close_tag.phi_shift, {PHI_SCALE_STEP_W{1'b0}}}) + OWN_TWO_STEPS;
      own_ratio_q3 <= phi_peak_ratio(close_tag.log2n);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: limit compares
  // ---------------------------------------------------------------------------
  // A window whose own mean level sets a scale two or more steps above its p
  // was solved too coarsely and is refused with the phi scale cause.
  assign own_peak_log_q3 = OWN_SCALE_W'(phi_level_log(PHI_LEVEL_W'(pwr_x_q3)))
                           + OWN_SCALE_W'(own_ratio_q3);

  always_ff @(posedge clk) begin
    if (eval_valid_q3) begin
      fail_power_low_q4  <= pwr_x_q3 < pwr_min_q3;
      fail_power_high_q4 <= pwr_x_q3 > pwr_max_q3;
      fail_papr_low_q4   <= PAPR_CMP_W'(papr_peak_q3) < papr_floor_q3;
      fail_papr_high_q4  <= PAPR_CMP_W'(papr_peak_q3) > papr_ceiling_q3;
      fail_clip_q4       <= clip_scaled_q3 > CLIP_SCALE_W'(clip_frac_q3);
      fail_occ_q4        <= occ_fail_q3;
      fail_phi_scale_q4  <= own_test_q3
                            && (own_peak_log_q3 + (own_peak_log_q3 << 1) + own_steps_q3
                                <= OWN_SCALE_TOP);
    end
  end

  // ---------------------------------------------------------------------------
  // Window end delay line
  // ---------------------------------------------------------------------------
  // The delay matches the segment pipeline, so a window end reaches the join
  // in the cycle its segment result is valid.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < END_STAGES; stage++) begin
        end_pipe[stage] <= '0;
      end
    end else begin
      end_pipe[0] <= end_q1;
      for (int stage = 1; stage < END_STAGES; stage++) begin
        end_pipe[stage] <= end_pipe[stage-1];
      end
    end
  end

  assign end_join         = end_pipe[END_STAGES-1];

  // ---------------------------------------------------------------------------
  // Verdict join
  // ---------------------------------------------------------------------------
  // Tail events, close reports and look-ahead results are held until their
  // window fires, and are also bypassed. In the reduced build a look-ahead can
  // end with the next window, whose tail event then comes before this window's
  // verdict, so tail events queue two deep.
  //
  // The close report comes after the window end reaches the join, so every
  // closed window waits here for it. An abort that reaches the join meanwhile
  // takes the output in its own cycle and consumes no held input, so the
  // waiting window fires one cycle later at most.
  assign tail_in          = '{valid: fe_tail.valid, ok: fe_tail.ok, halt: fe_tail.halt};
  assign corr_in.valid    = corr_close.valid;
  assign corr_in.overrun  = corr_close.overrun;
  assign corr_in.phi_sat  = corr_close.phi_sat;
  assign corr_in.phi_low  = corr_close.phi_low;
  assign tail_avail       = tail_held.valid || tail_in.valid;
  assign corr_avail       = corr_held.valid || corr_in.valid;
  assign tail_ok_now      = tail_held.valid ? tail_held.ok : tail_in.ok;
  assign tail_halt_now    = tail_held.valid ? tail_held.halt : tail_in.halt;
  assign corr_overrun_now = corr_held.valid ? corr_held.overrun : corr_in.overrun;
  assign corr_phi_sat_now = corr_held.valid ? corr_held.phi_sat : corr_in.phi_sat;
  assign corr_phi_low_now = corr_held.valid ? corr_held.phi_low : corr_in.phi_low;
  assign look_now         = look_held.valid ? look_held : look_in;
  assign look_avail       = look_now.valid;

  always_comb begin
    stats_mask                    = '0;
    stats_mask[CAUSE_GAP]         = seg_win_gap || block_closed_gap;
    stats_mask[CAUSE_GAIN_STEP]   = seg_win_gain_step;
    stats_mask[CAUSE_CLIP]        = fail_clip_q4;
    stats_mask[CAUSE_POWER_LOW]   = fail_power_low_q4;
    stats_mask[CAUSE_POWER_HIGH]  = fail_power_high_q4;
    stats_mask[CAUSE_PAPR_LOW]    = fail_papr_low_q4;
    stats_mask[CAUSE_PAPR_HIGH]   = fail_papr_high_q4;
    stats_mask[CAUSE_OCCUPANCY]   = fail_occ_q4;
    stats_mask[CAUSE_PHI_SCALE]   = fail_phi_scale_q4;
    stats_mask[CAUSE_GAP_RUN]     = seg_win_gap_run;
    stats_mask[CAUSE_DC]          = seg_win_dc;
    stats_mask[CAUSE_CREST]       = seg_win_crest;
    stats_mask[CAUSE_BLOCK_LEVEL] = block_closed_level;

    input_mask                    = '0;
    input_mask[CAUSE_HALT]        = tail_halt_now;
    input_mask[CAUSE_TAIL]        = !tail_ok_now && !tail_halt_now;
    input_mask[CAUSE_OVERRUN]     = corr_overrun_now;
    input_mask[CAUSE_PHI_SAT]     = corr_phi_sat_now;
    input_mask[CAUSE_PHI_SCALE]   = corr_phi_low_now;
  end

  assign abort_now = end_join.valid && !end_join.closed;

  always_comb begin
    if (abort_now) begin
      join_valid  = 1'b1;
      join_closed = 1'b0;
      join_tag    = end_join.tag;
      join_mask   = cause_mask_t'(1) << end_join.abort_cause;
    end else if (pending.valid) begin
      join_valid  = 1'b1;
      join_closed = 1'b1;
      join_tag    = pending.tag;
      join_mask   = pending.mask;
    end else begin
      join_valid  = end_join.valid;
      join_closed = end_join.closed;
      join_tag    = end_join.tag;
      join_mask   = stats_mask;
    end

    join_block_fail    = pending.valid ? pending.block_fail : block_closed_fail;
    join_block_dev     = pending.valid ? pending.block_dev : block_closed_dev;

    join_ready         = !join_closed || (tail_avail && corr_avail && look_avail);
    verdict_fire       = join_valid && join_ready;
    inputs_take        = verdict_fire && join_closed;
    verdict_mask       = join_mask | (join_closed ? input_mask : '0);
    verdict_block_step = join_closed && (join_block_fail || look_now.fail);
  end

  // Lowest set bit wins, following the order of cause_e
  always_comb begin
    verdict_cause = CAUSE_NONE;
    for (int cause = CAUSES - 1; cause > 0; cause--) begin
      if (verdict_mask[cause]) begin
        verdict_cause = cause_e'(cause);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending      <= '0;
      tail_held    <= '0;
      tail_next    <= '0;
      corr_held    <= '0;
      look_held    <= '0;
      qual_verdict <= '0;
    end else begin
      if (pending.valid) begin
        pending.valid <= !inputs_take;
      end else if (end_join.valid && end_join.closed && !join_ready) begin
        pending.valid      <= 1'b1;
        pending.tag        <= end_join.tag;
        pending.mask       <= stats_mask;
        pending.block_fail <= block_closed_fail;
        pending.block_dev  <= block_closed_dev;
      end

      if (inputs_take && tail_held.valid) begin
        tail_held <= tail_next.valid ? tail_next : tail_in;
      end else if (!inputs_take && !tail_held.valid && tail_in.valid) begin
        tail_held <= tail_in;
      end

      if (inputs_take && tail_next.valid) begin
        tail_next <= tail_in;
      end else if (!inputs_take && tail_held.valid && tail_in.valid) begin
        tail_next <= tail_in;
      end

      if (inputs_take && corr_held.valid) begin
        corr_held <= corr_in;
      end else if (!inputs_take && corr_in.valid) begin
        corr_held <= corr_in;
      end

      if (inputs_take && look_held.valid) begin
        look_held <= look_in;
      end else if (!inputs_take && look_in.valid) begin
        look_held <= look_in;
      end

      qual_verdict.valid <= verdict_fire;
      if (verdict_fire) begin
        qual_verdict.accept     <= verdict_mask == '0;
        qual_verdict.block_step <= (verdict_mask == '0) && verdict_block_step;
        qual_verdict.cause      <= verdict_cause;
        qual_verdict.cause_mask <= verdict_mask;
        qual_verdict.tag        <= join_tag;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Block deviation of the window
  // ---------------------------------------------------------------------------
  // The look-ahead comes last, so it wins only with a larger magnitude.
  assign join_magnitude = $unsigned(join_block_dev[DEV_W-1] ? -join_block_dev : join_block_dev);
  assign look_magnitude = $unsigned(look_now.dev[DEV_W-1] ? -look_now.dev : look_now.dev);
  assign block_dev      = (look_now.compared && (look_magnitude > join_magnitude))
                        ? look_now.dev : join_block_dev;

  always_comb begin
    if (block_dev > DEV_REPORT_MAX) begin
      block_dev_report = 8'sd127;
    end else if (block_dev < DEV_REPORT_MIN) begin
      block_dev_report = -8'sd128;
    end else begin
      block_dev_report = 8'(block_dev);
    end
  end

  // ---------------------------------------------------------------------------
  // Statistics of the closed window
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qual_stats <= '0;
    end else begin
      if (seg_win_valid) begin
        qual_stats.tag          <= close_tag;
        qual_stats.pwr_x        <= pwr_x_q3;
        qual_stats.pwr_y        <= pwr_y_q3;
        qual_stats.peak_x       <= close_sums.peak_x;
        qual_stats.clip_rail    <= close_sums.clip_rail;
        qual_stats.clip_pair    <= close_sums.clip_pair;
        qual_stats.occ_count    <= close_sums.occ_count;
        qual_stats.gain_dev_max <= seg_win_gain_dev;
      end
      if (inputs_take) begin
        qual_stats.block_dev_max <= block_dev_report;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Busy
  // ---------------------------------------------------------------------------
  always_comb begin
    end_busy = end_q1.valid;
    for (int stage = 0; stage < END_STAGES; stage++) begin
      end_busy = end_busy || end_pipe[stage].valid;
    end
  end

  assign qual_seq_busy = end_busy || pending.valid;

endmodule
