// =============================================================================
// nsd_coef_update.sv
// Code-domain error, filtered error, accumulator step and metrics
// =============================================================================

module nsd_coef_update
  import nsd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    ctrl_upd_start,
    input logic signed [ R3_W-1:0] ctrl_upd_r3_re,
    input logic signed [ R3_W-1:0] ctrl_upd_r3_im,
    input kmat_t                   ctrl_upd_kinv,
    input logic signed [RES_W-1:0] ctrl_upd_res_i,
    input logic signed [RES_W-1:0] ctrl_upd_res_q,
    input logic        [      2:0] ctrl_upd_mu_log2,
    input logic signed [ERR_W-1:0] ctrl_upd_filt_i,
    input logic signed [ERR_W-1:0] ctrl_upd_filt_q,
    input logic                    ctrl_upd_filt_load,
    input logic        [      2:0] ctrl_upd_keff,
    input logic                    ctrl_upd_track,
    input logic        [     15:0] ctrl_upd_floor_f,
    input logic        [      2:0] ctrl_upd_floor_shift,
    input logic        [      2:0] ctrl_upd_floor_gain,

    output logic                         upd_ctrl_done,
    output logic signed [     ERR_W-1:0] upd_ctrl_err_i,
    output logic signed [     ERR_W-1:0] upd_ctrl_err_q,
    output logic signed [CODE_ACC_W-1:0] upd_ctrl_acc_i,
    output logic signed [CODE_ACC_W-1:0] upd_ctrl_acc_q,
    output logic signed [     ERR_W-1:0] upd_ctrl_filt_i,
    output logic signed [     ERR_W-1:0] upd_ctrl_filt_q,
    output logic        [  METRIC_W-1:0] upd_ctrl_metric,
    output logic        [  METRIC_W-1:0] upd_ctrl_fmetric,
    output logic        [  METRIC_W-1:0] upd_ctrl_floor
);

  // ---------------------------------------------------------------------------
  // Widths and product order
  // ---------------------------------------------------------------------------
  localparam int OPER_W     = R3_W;
  localparam int LOW_W      = 12;
  localparam int HIGH_W     = OPER_W - LOW_W;
  localparam int PP_LOW_W   = OPER_W + LOW_W + 1;
  localparam int PP_HIGH_W  = OPER_W + HIGH_W;
  localparam int PROD_W     = 2 * OPER_W;
  localparam int SUM_W      = PROD_W + 1;
  localparam int SUM_LOW_W  = PROD_W / 2;
  localparam int SUM_HIGH_W = SUM_W - SUM_LOW_W;
  localparam int GUARD_W    = ERR_W + 2;
  localparam int SHIFT_W    = K_EXP_W + 1;
  localparam int DIFF_W     = ERR_W + 1;
  localparam int METRIC_SH  = 12;
  localparam int FLOOR_W    = 32;

  // Products 0 to 6 issue back to back from the start. The squares of fm
  // issue later, as soon as fm of their axis is known.
  localparam int INDEX_W                     = 4;
  localparam logic [INDEX_W-1:0] LAST_EARLY  = 4'd6;
  localparam logic [INDEX_W-1:0] INDEX_FLOOR = 4'd6;
  localparam logic [INDEX_W-1:0] INDEX_FM_I  = 4'd7;
  localparam logic [INDEX_W-1:0] INDEX_FM_Q  = 4'd8;

  localparam logic [1:0] AXIS_I       = 2'd0;
  localparam logic [1:0] AXIS_Q       = 2'd1;
  localparam logic [1:0] AXIS_METRIC  = 2'd2;
  localparam logic [1:0] AXIS_FMETRIC = 2'd3;

  // Signed shift of the error, kexp - 5, ranges over -37 to 26
  localparam int E_SHIFT_OFFSET = 5;

  // Right shift with rounding half toward plus infinity
  function automatic logic signed [DIFF_W-1:0] shift_round(input logic signed [DIFF_W-1:0] value,
                                                            input logic [2:0] amount);
    logic signed [DIFF_W:0] biased;
    biased = (DIFF_W + 1)'(value);
    if (amount != '0) begin
      biased = biased + ((DIFF_W + 1)'(1) <<< (amount - 1'b1));
    end
    return DIFF_W'(biased >>> amount);
  endfunction

  // ---------------------------------------------------------------------------
  // Operand capture
  // ---------------------------------------------------------------------------
  logic signed [ R3_W-1:0] r3_re_q;
  logic signed [ R3_W-1:0] r3_im_q;
  kmat_t                   kinv_q;
  logic signed [RES_W-1:0] res_i_q;
  logic signed [RES_W-1:0] res_q_q;
  logic        [      2:0] mu_log2_q;
  logic signed [ERR_W-1:0] filt_i_q;
  logic signed [ERR_W-1:0] filt_q_q;
  logic                    filt_load_q;
  logic        [      2:0] keff_q;
  logic                    track_q;
  logic        [     15:0] floor_f_q;
  logic        [      2:0] floor_shift_q;
  logic        [      2:0] floor_gain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r3_re_q       <= '0;
      r3_im_q       <= '0;
      kinv_q        <= '0;
      res_i_q       <= '0;
      res_q_q       <= '0;
      mu_log2_q     <= '0;
      filt_i_q      <= '0;
      filt_q_q      <= '0;
      filt_load_q   <= 1'b0;
      keff_q        <= '0;
      track_q       <= 1'b0;
      floor_f_q     <= '0;
      floor_shift_q <= '0;
      floor_gain_q  <= '0;
    end else if (ctrl_upd_start) begin
      r3_re_q       <= ctrl_upd_r3_re;
      r3_im_q       <= ctrl_upd_r3_im;
      kinv_q        <= ctrl_upd_kinv;
      res_i_q       <= ctrl_upd_res_i;
      res_q_q       <= ctrl_upd_res_q;
      mu_log2_q     <= ctrl_upd_mu_log2;
      filt_i_q      <= ctrl_upd_filt_i;
      filt_q_q      <= ctrl_upd_filt_q;
      filt_load_q   <= ctrl_upd_filt_load;
      keff_q        <= ctrl_upd_keff;
      track_q       <= ctrl_upd_track;
      floor_f_q     <= ctrl_upd_floor_f;
      floor_shift_q <= ctrl_upd_floor_shift;
      floor_gain_q  <= ctrl_upd_floor_gain;
    end
  end

  // ---------------------------------------------------------------------------
  // Product issue, one per cycle
  // ---------------------------------------------------------------------------
  logic                      issue_active;
  logic        [INDEX_W-1:0] issue_index;
  logic                      fm_valid_s9;
  logic                      axis_q_s9;
  logic signed [  ERR_W-1:0] fm_s9;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active <= 1'b0;
      issue_index  <= '0;
    end else if (ctrl_upd_start) begin
      issue_active <= 1'b1;
      issue_index  <= '0;
    end else if (issue_active) begin
      issue_active <= (issue_index != LAST_EARLY);
      issue_index  <= issue_index + 1'b1;
    end
  end

  logic                      mul_valid;
  logic        [INDEX_W-1:0] mul_index;
  logic signed [ OPER_W-1:0] oper_a;
  logic signed [ OPER_W-1:0] oper_b;

  // K enters negated, so the pair sums are already -K r3. The late squares
  // of fm come more than three cycles after the last early product.
  always_comb begin
    mul_valid = issue_active || fm_valid_s9;
    mul_index = fm_valid_s9 ? (axis_q_s9 ? INDEX_FM_Q : INDEX_FM_I) : issue_index;
    oper_a    = issue_index[0] ? r3_im_q : r3_re_q;
    case (issue_index)
      4'd0:    oper_b = -OPER_W'(kinv_q.k00);
      4'd1:    oper_b = -OPER_W'(kinv_q.k01);
      4'd2:    oper_b = -OPER_W'(kinv_q.k10);
      4'd3:    oper_b = -OPER_W'(kinv_q.k11);
      4'd4:    oper_b = r3_re_q;
      4'd5:    oper_b = r3_im_q;
      default: oper_b = $signed(OPER_W'(floor_f_q));
    endcase
    if (issue_index == INDEX_FLOOR) begin
      oper_a = $signed(OPER_W'(floor_f_q));
    end
    if (fm_valid_s9) begin
      oper_a = OPER_W'(fm_s9);
      oper_b = OPER_W'(fm_s9);
    end
  end

  // ---------------------------------------------------------------------------
  // Multiplier, split in two partial products
  // ---------------------------------------------------------------------------
  logic                      valid_s1;
  logic        [INDEX_W-1:0] index_s1;
  logic signed [ OPER_W-1:0] oper_a_s1;
  logic signed [ OPER_W-1:0] oper_b_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= mul_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_s1  <= '0;
      oper_a_s1 <= '0;
      oper_b_s1 <= '0;
    end else if (mul_valid) begin
      index_s1  <= mul_index;
      oper_a_s1 <= oper_a;
      oper_b_s1 <= oper_b;
    end
  end

  logic                        valid_s2;
  logic        [  INDEX_W-1:0] index_s2;
  logic signed [ PP_LOW_W-1:0] pp_low_s2;
  logic signed [PP_HIGH_W-1:0] pp_high_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_s2   <= '0;
      pp_low_s2  <= '0;
      pp_high_s2 <= '0;
    end else if (valid_s1) begin
      index_s2   <= index_s1;
      pp_low_s2  <= PP_LOW_W'(oper_a_s1) * PP_LOW_W'($signed({1'b0, oper_b_s1[LOW_W-1:0]}));
      pp_high_s2 <= PP_HIGH_W'(oper_a_s1) * PP_HIGH_W'($signed(oper_b_s1[OPER_W-1:LOW_W]));
    end
  end

  logic                      valid_s3;
  logic        [INDEX_W-1:0] index_s3;
  logic signed [ PROD_W-1:0] prod_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_s3 <= '0;
      prod_s3  <= '0;
    end else if (valid_s2) begin
      index_s3 <= index_s2;
      prod_s3  <= (PROD_W'(pp_high_s2) <<< LOW_W) + PROD_W'(pp_low_s2);
    end
  end

  // ---------------------------------------------------------------------------
  // Growth floor
  // ---------------------------------------------------------------------------
  // The square of a 16-bit floor fits in the low 32 bits of the product,
  // and the ADAPT gain of at most 2^6 leaves it below 2^26.
  logic [FLOOR_W-1:0] floor_square;

  assign floor_square = (prod_s3[FLOOR_W-1:0] >> (METRIC_SH + int'(floor_shift_q)))
                        << floor_gain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_ctrl_floor <= '0;
    end else if (valid_s3 && index_s3 == INDEX_FLOOR) begin
      upd_ctrl_floor <= floor_square;
    end
  end

  // ---------------------------------------------------------------------------
  // Pair sums: I error, Q error, metric, fmetric
  // ---------------------------------------------------------------------------
  logic pair_first_s3;
  logic pair_second_s3;

  assign pair_first_s3  = valid_s3 && index_s3 inside {4'd0, 4'd2, 4'd4, INDEX_FM_I};
  assign pair_second_s3 = valid_s3 && index_s3 inside {4'd1, 4'd3, 4'd5, INDEX_FM_Q};

  // The 49-bit sum is split over two stages with the low-half carry
  // registered between them, because one 49-bit carry chain misses the clock.
  logic signed [    PROD_W-1:0] prod_first_s4;
  logic                         valid_s4;
  logic        [           1:0] axis_s4;
  logic        [   SUM_LOW_W:0] low_s4;
  logic signed [SUM_HIGH_W-1:0] high_a_s4;
  logic signed [SUM_HIGH_W-1:0] high_b_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= pair_second_s3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_first_s4 <= '0;
    end else if (pair_first_s3) begin
      prod_first_s4 <= prod_s3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axis_s4   <= '0;
      low_s4    <= '0;
      high_a_s4 <= '0;
      high_b_s4 <= '0;
    end else if (pair_second_s3) begin
      axis_s4 <= (index_s3 == INDEX_FM_Q) ? AXIS_FMETRIC : index_s3[2:1];
      low_s4    <= (SUM_LOW_W + 1)'(prod_first_s4[SUM_LOW_W-1:0]) +
                   (SUM_LOW_W + 1)'(prod_s3[SUM_LOW_W-1:0]);
      high_a_s4 <= SUM_HIGH_W'($signed(prod_first_s4[PROD_W-1:SUM_LOW_W]));
      high_b_s4 <= SUM_HIGH_W'($signed(prod_s3[PROD_W-1:SUM_LOW_W]));
    end
  end

  logic                         valid_s5;
  logic        [           1:0] axis_s5;
  logic signed [SUM_HIGH_W-1:0] high_s4;
  logic signed [     SUM_W-1:0] sum_s5;

  assign high_s4 = high_a_s4 + high_b_s4 + $signed(SUM_HIGH_W'(low_s4[SUM_LOW_W]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axis_s5 <= '0;
      sum_s5  <= '0;
    end else if (valid_s4) begin
      axis_s5 <= axis_s4;
      sum_s5  <= $signed({high_s4, low_s4[SUM_LOW_W-1:0]});
    end
  end

  // ---------------------------------------------------------------------------
  // Metric and fmetric
  // ---------------------------------------------------------------------------
  logic [SUM_W-METRIC_SH-1:0] metric_wide;
  logic [       METRIC_W-1:0] metric_sat;

  assign metric_wide = sum_s5[SUM_W-1:METRIC_SH];
  assign metric_sat  = (|metric_wide[SUM_W-METRIC_SH-1:METRIC_W]) ? '1 : metric_wide[METRIC_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_ctrl_metric <= '0;
    end else if (valid_s5 && axis_s5 == AXIS_METRIC) begin
      upd_ctrl_metric <= metric_sat;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_ctrl_fmetric <= '0;
    end else if (valid_s5 && axis_s5 == AXIS_FMETRIC) begin
      upd_ctrl_fmetric <= metric_sat;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_ctrl_done <= 1'b0;
    end else begin
      upd_ctrl_done <= valid_s5 && axis_s5 == AXIS_FMETRIC;
    end
  end

  // ---------------------------------------------------------------------------
  // Error: shift by kexp - 5, round and saturate
  // ---------------------------------------------------------------------------
  logic error_s5;
  logic axis_q_s5;

  assign error_s5  = valid_s5 && (axis_s5 == AXIS_I || axis_s5 == AXIS_Q);
  assign axis_q_s5 = axis_s5 == AXIS_Q;

  // The value is kept with one guard bit, so that a right shift by r becomes
  // a shift by r - 1 here and a rounding halving in the next stage.
  localparam int WIDE_W = SUM_W + 32;

  logic signed [SHIFT_W-1:0] e_shift;
  logic signed [ WIDE_W-1:0] guard_wide;
  logic signed [GUARD_W-1:0] guard_sat;

  assign e_shift = SHIFT_W'(kinv_q.k_exp) - SHIFT_W'(E_SHIFT_OFFSET);

  always_comb begin
    if (e_shift >= 0) begin
      guard_wide = WIDE_W'(sum_s5) <<< (e_shift + 1);
    end else begin
      guard_wide = WIDE_W'(sum_s5) >>> (-e_shift - 1);
    end

    if (guard_wide > WIDE_W'((2 ** (GUARD_W - 1)) - 1)) begin
      guard_sat = $signed({1'b0, {(GUARD_W - 1) {1'b1}}});
    end else if (guard_wide < -WIDE_W'(2 ** (GUARD_W - 1))) begin
      guard_sat = $signed({1'b1, {(GUARD_W - 1) {1'b0}}});
    end else begin
      guard_sat = GUARD_W'(guard_wide);
    end
  end

  logic                      valid_s6;
  logic                      axis_q_s6;
  logic signed [GUARD_W-1:0] guard_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
    end else begin
      valid_s6 <= error_s5;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axis_q_s6 <= 1'b0;
      guard_s6  <= '0;
    end else if (error_s5) begin
      axis_q_s6 <= axis_q_s5;
      guard_s6  <= guard_sat;
    end
  end

  logic signed [GUARD_W:0] rounded;
  logic signed [ERR_W-1:0] err_sat;

  always_comb begin
    rounded = ((GUARD_W + 1)'(guard_s6) + (GUARD_W + 1)'(1)) >>> 1;

    if (rounded > (GUARD_W + 1)'((2 ** (ERR_W - 1)) - 1)) begin
      err_sat = $signed({1'b0, {(ERR_W - 1) {1'b1}}});
    end else if (rounded < -(GUARD_W + 1)'(2 ** (ERR_W - 1))) begin
      err_sat = $signed({1'b1, {(ERR_W - 1) {1'b0}}});
    end else begin
      err_sat = ERR_W'(rounded);
    end
  end

  logic                    valid_s7;
  logic                    axis_q_s7;
  logic signed [ERR_W-1:0] err_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s7 <= 1'b0;
    end else begin
      valid_s7 <= valid_s6;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axis_q_s7 <= 1'b0;
      err_s7    <= '0;
    end else if (valid_s6) begin
      axis_q_s7 <= axis_q_s6;
      err_s7    <= err_sat;
    end
  end

  // ---------------------------------------------------------------------------
  // Filtered error step
  // ---------------------------------------------------------------------------
  logic signed [ ERR_W-1:0] filt_s7;
  logic signed [DIFF_W-1:0] filt_diff;
  logic signed [ ERR_W-1:0] filt_step;

  assign filt_s7 = axis_q_s7 ? filt_q_q : filt_i_q;

  always_comb begin
    filt_diff = DIFF_W'(err_s7) - DIFF_W'(filt_s7);
    filt_step = ERR_W'(shift_round(filt_diff, keff_q));
  end

  logic                    valid_s8;
  logic                    axis_q_s8;
  logic signed [ERR_W-1:0] err_s8;
  logic signed [ERR_W-1:0] filt_step_s8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s8 <= 1'b0;
    end else begin
      valid_s8 <= valid_s7;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axis_q_s8    <= 1'b0;
      err_s8       <= '0;
      filt_step_s8 <= '0;
    end else if (valid_s7) begin
      axis_q_s8    <= axis_q_s7;
      err_s8       <= err_s7;
      filt_step_s8 <= filt_step;
    end
  end

  // ---------------------------------------------------------------------------
  // Filtered error fm
  // ---------------------------------------------------------------------------
  // fm lies between the old value and e, so it fits in the error format and
  // the sum may drop the carry.
  logic signed [ERR_W-1:0] fm;
  logic signed [ERR_W-1:0] err_s9;

  assign fm = filt_load_q ? err_s8 : (axis_q_s8 ? filt_q_q : filt_i_q) + filt_step_s8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fm_valid_s9 <= 1'b0;
    end else begin
      fm_valid_s9 <= valid_s8;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axis_q_s9 <= 1'b0;
      err_s9    <= '0;
      fm_s9     <= '0;
    end else if (valid_s8) begin
      axis_q_s9 <= axis_q_s8;
      err_s9    <= err_s8;
      fm_s9     <= fm;
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulator step toward the drive, e in ADAPT and fm in TRACK
  // ---------------------------------------------------------------------------
  logic signed [ RES_W-1:0] res_s9;
  logic signed [ ERR_W-1:0] drive;
  logic signed [DIFF_W-1:0] diff;
  logic signed [DIFF_W-1:0] step;

  assign res_s9 = axis_q_s9 ? res_q_q : res_i_q;
  assign drive  = track_q ? fm_s9 : err_s9;

  always_comb begin
    diff = DIFF_W'(drive) - DIFF_W'(res_s9);
    step = shift_round(diff, mu_log2_q);
  end

  logic                     valid_s10;
  logic                     axis_q_s10;
  logic signed [ ERR_W-1:0] err_s10;
  logic signed [ ERR_W-1:0] fm_s10;
  logic signed [DIFF_W-1:0] step_s10;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s10 <= 1'b0;
    end else begin
      valid_s10 <= fm_valid_s9;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axis_q_s10 <= 1'b0;
      err_s10    <= '0;
      fm_s10     <= '0;
      step_s10   <= '0;
    end else if (fm_valid_s9) begin
      axis_q_s10 <= axis_q_s9;
      err_s10    <= err_s9;
      fm_s10     <= fm_s9;
      step_s10   <= step;
    end
  end

  logic signed [CODE_ACC_W-1:0] acc;

  assign acc = CODE_ACC_W'(axis_q_s10 ? res_q_q : res_i_q) + CODE_ACC_W'(step_s10);

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_ctrl_err_i  <= '0;
      upd_ctrl_acc_i  <= '0;
      upd_ctrl_filt_i <= '0;
    end else if (valid_s10 && !axis_q_s10) begin
      upd_ctrl_err_i  <= err_s10;
      upd_ctrl_acc_i  <= acc;
      upd_ctrl_filt_i <= fm_s10;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_ctrl_err_q  <= '0;
      upd_ctrl_acc_q  <= '0;
      upd_ctrl_filt_q <= '0;
    end else if (valid_s10 && axis_q_s10) begin
      upd_ctrl_err_q  <= err_s10;
      upd_ctrl_acc_q  <= acc;
      upd_ctrl_filt_q <= fm_s10;
    end
  end

endmodule
