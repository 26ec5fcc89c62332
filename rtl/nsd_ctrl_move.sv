// =============================================================================
// nsd_ctrl_move.sv
// Hysteresis, step limit, bounds and residual re-anchor
// =============================================================================

module nsd_ctrl_move
  import nsd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Every unit takes the whole configuration and reads only its own fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                         upd_move_done,
    input logic signed [     ERR_W-1:0] upd_move_err_i,
    input logic signed [     ERR_W-1:0] upd_move_err_q,
    input logic signed [CODE_ACC_W-1:0] upd_move_acc_i,
    input logic signed [CODE_ACC_W-1:0] upd_move_acc_q,
    input logic signed [     ERR_W-1:0] upd_move_filt_i,
    input logic signed [     ERR_W-1:0] upd_move_filt_q,
    input logic        [  METRIC_W-1:0] upd_move_metric,

    input logic                bank_move_track,
    input logic [  CODE_W-1:0] bank_move_code_i,
    input logic [  CODE_W-1:0] bank_move_code_q,
    input logic [METRIC_W-1:0] bank_move_ref,
    input logic                bank_move_ref_valid,
    input logic [METRIC_W-1:0] bank_move_good_metric,
    input logic                bank_move_armed,

    output logic                       move_bank_valid,
    output logic        [  CODE_W-1:0] move_bank_code_i,
    output logic        [  CODE_W-1:0] move_bank_code_q,
    output logic signed [   RES_W-1:0] move_bank_res_i,
    output logic signed [   RES_W-1:0] move_bank_res_q,
    output logic signed [   ERR_W-1:0] move_bank_err_i,
    output logic signed [   ERR_W-1:0] move_bank_err_q,
    output logic signed [   ERR_W-1:0] move_bank_filt_i,
    output logic signed [   ERR_W-1:0] move_bank_filt_q,
    output logic        [METRIC_W-1:0] move_bank_metric,
    output logic                       move_bank_held_i,
    output logic                       move_bank_held_q,
    output logic                       move_bank_good,
    output logic                       move_bank_above
);

  // ---------------------------------------------------------------------------
  // Widths and helpers
  // ---------------------------------------------------------------------------
  localparam int CODE_X_W = CODE_W + 2;
  localparam int THRESH_W = CODE_FRAC + 1;
  localparam int MOVE_W = 5;
  localparam int ROUND_W = CODE_ACC_W - CODE_FRAC;
  localparam int GAIN_W = METRIC_W + 16;

  localparam logic [THRESH_W-1:0] HALF_CODE = THRESH_W'(2 ** (CODE_FRAC - 1));

  function automatic logic [CODE_W-1:0] clamp_code(input logic signed [CODE_X_W-1:0] value,
                                                   input logic [CODE_W-1:0] low,
                                                   input logic [CODE_W-1:0] high);
    if (value < $signed({2'b00, low})) begin
      return low;
    end else if (value > $signed({2'b00, high})) begin
      return high;
    end
    return CODE_W'($unsigned(value));
  endfunction

  function automatic logic signed [CODE_X_W-1:0] widen(input logic [CODE_W-1:0] code);
    return $signed({2'b00, code});
  endfunction

  function automatic logic [METRIC_W-1:0] wd_threshold(input logic [METRIC_W-1:0] reference,
                                                       input logic [3:0] gain_log2,
                                                       input logic [METRIC_W-1:0] floor_metric);
    logic [  GAIN_W-1:0] scaled;
    logic [METRIC_W-1:0] limit;
    scaled = GAIN_W'(reference) << gain_log2;
    limit  = (|scaled[GAIN_W-1:METRIC_W]) ? '1 : scaled[METRIC_W-1:0];
    return (limit < floor_metric) ? floor_metric : limit;
  endfunction

  // ---------------------------------------------------------------------------
  // First stage: hysteresis, rounding, step limit, held test
  // ---------------------------------------------------------------------------
  logic                       move_valid_m1;

  logic        [THRESH_W-1:0] thresh;
  logic        [METRIC_W-1:0] metric_ref;
  logic        [METRIC_W-1:0] wd_adapt_limit;
  logic        [METRIC_W-1:0] wd_track_limit;
  logic                       metric_ok;
  logic                       above;
  logic                       change_i;
  logic                       change_q;
  logic signed [  MOVE_W-1:0] move_i;
  logic signed [  MOVE_W-1:0] move_q;
  logic                       held_i;
  logic                       held_q;
  logic                       good_i;
  logic                       good_q;

  function automatic logic signed [MOVE_W-1:0] limit_move(input logic signed [CODE_ACC_W-1:0] acc,
                                                          input logic [3:0] step_max);
    logic signed [CODE_ACC_W:0] biased;
    logic signed [ ROUND_W-1:0] rounded;
    logic signed [ ROUND_W-1:0] limit;
    biased  = (CODE_ACC_W + 1)'(acc) + (CODE_ACC_W + 1)'(2 ** (CODE_FRAC - 1));
    rounded = ROUND_W'(biased >>> CODE_FRAC);
    limit   = $signed(ROUND_W'({1'b0, step_max}));
    if (rounded > limit) begin
      return MOVE_W'(limit);
    end else if (rounded < -limit) begin
      return -MOVE_W'(limit);
    end
    return MOVE_W'(rounded);
  endfunction

  function automatic logic [ERR_W-1:0] magnitude(input logic signed [ERR_W-1:0] value);
    return value[ERR_W-1] ? $unsigned(-value) : $unsigned(value);
  endfunction

  function automatic logic outside(input logic signed [CODE_ACC_W-1:0] acc,
                                   input logic [THRESH_W-1:0] limit);
    logic signed [CODE_ACC_W-1:0] bound;
    bound = $signed(CODE_ACC_W'({1'b0, limit}));
    return acc > bound || acc < -bound;
  endfunction

  always_comb begin
    thresh = HALF_CODE + (bank_move_track ? THRESH_W'(cfg.track_hyst) : '0);

    // Watchdog thresholds
    metric_ref = bank_move_ref_valid ? bank_move_ref : upd_move_metric;
    wd_adapt_limit = wd_threshold(metric_ref, cfg.wd_gain_log2, cfg.wd_floor);
    wd_track_limit = wd_threshold(bank_move_good_metric, cfg.wd_gain_log2, cfg.wd_floor);
    metric_ok = upd_move_metric <= wd_adapt_limit;
    if (bank_move_track) begin
      above = bank_move_armed && upd_move_metric > wd_track_limit;
    end else begin
      above = !metric_ok;
    end

    change_i = outside(upd_move_acc_i, thresh);
    change_q = outside(upd_move_acc_q, thresh);
    move_i = limit_move(upd_move_acc_i, cfg.step_max);
    move_q = limit_move(upd_move_acc_q, cfg.step_max);

    held_i = metric_ok
          && ((bank_move_code_i == cfg.code_max_i && upd_move_err_i > 0)
          ||  (bank_move_code_i == cfg.code_min_i && upd_move_err_i < 0));
    held_q = metric_ok
          && ((bank_move_code_q == cfg.code_max_q && upd_move_err_q > 0)
          ||  (bank_move_code_q == cfg.code_min_q && upd_move_err_q < 0));
    good_i = magnitude(upd_move_filt_i) <= ERR_W'(cfg.good_thresh) || held_i;
    good_q = magnitude(upd_move_filt_q) <= ERR_W'(cfg.good_thresh) || held_q;
  end

  logic                         change_i_m1;
  logic                         change_q_m1;
  logic signed [    MOVE_W-1:0] move_i_m1;
  logic signed [    MOVE_W-1:0] move_q_m1;
  logic signed [CODE_ACC_W-1:0] acc_i_m1;
  logic signed [CODE_ACC_W-1:0] acc_q_m1;
  logic signed [     ERR_W-1:0] err_i_m1;
  logic signed [     ERR_W-1:0] err_q_m1;
  logic signed [     ERR_W-1:0] filt_i_m1;
  logic signed [     ERR_W-1:0] filt_q_m1;
  logic        [  METRIC_W-1:0] metric_m1;
  logic        [  THRESH_W-1:0] thresh_m1;
  logic                         held_i_m1;
  logic                         held_q_m1;
  logic                         good_m1;
  logic                         above_m1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_valid_m1 <= 1'b0;
    end else begin
      move_valid_m1 <= upd_move_done;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      change_i_m1 <= 1'b0;
      change_q_m1 <= 1'b0;
      move_i_m1   <= '0;
      move_q_m1   <= '0;
      acc_i_m1    <= '0;
      acc_q_m1    <= '0;
      err_i_m1    <= '0;
      err_q_m1    <= '0;
      filt_i_m1   <= '0;
      filt_q_m1   <= '0;
      metric_m1   <= '0;
      thresh_m1   <= '0;
      held_i_m1   <= 1'b0;
      held_q_m1   <= 1'b0;
      good_m1     <= 1'b0;
      above_m1    <= 1'b0;
    end else if (upd_move_done) begin
      change_i_m1 <= change_i;
      change_q_m1 <= change_q;
      move_i_m1   <= move_i;
      move_q_m1   <= move_q;
      acc_i_m1    <= upd_move_acc_i;
      acc_q_m1    <= upd_move_acc_q;
      err_i_m1    <= upd_move_err_i;
      err_q_m1    <= upd_move_err_q;
      filt_i_m1   <= upd_move_filt_i;
      filt_q_m1   <= upd_move_filt_q;
      metric_m1   <= upd_move_metric;
      thresh_m1   <= thresh;
      held_i_m1   <= held_i;
      held_q_m1   <= held_q;
      good_m1     <= good_i && good_q;
      above_m1    <= above;
    end
  end

  // ---------------------------------------------------------------------------
  // Second stage: bounds, residual re-anchor and filter shift
  // ---------------------------------------------------------------------------
  localparam int ANCHOR_W = CODE_ACC_W + 1;

  function automatic logic signed [ERR_W-1:0] shift_filt(input logic signed [ERR_W-1:0] value,
                                                         input logic signed [CODE_X_W-1:0] moved);
    logic signed [ANCHOR_W-1:0] shifted;
    shifted = ANCHOR_W'(value) - (ANCHOR_W'(moved) <<< CODE_FRAC);
    if (shifted > ANCHOR_W'((2 ** (ERR_W - 1)) - 1)) begin
      return $signed({1'b0, {(ERR_W - 1) {1'b1}}});
    end else if (shifted < -ANCHOR_W'(2 ** (ERR_W - 1))) begin
      return $signed({1'b1, {(ERR_W - 1) {1'b0}}});
    end
    return ERR_W'(shifted);
  endfunction

  function automatic logic signed [RES_W-1:0] clamp_res(input logic signed [ANCHOR_W-1:0] value,
                                                        input logic [THRESH_W-1:0] limit);
    logic signed [ANCHOR_W-1:0] bound;
    bound = $signed(ANCHOR_W'({1'b0, limit}));
    if (value > bound) begin
      return RES_W'(bound);
    end else if (value < -bound) begin
      return RES_W'(-bound);
    end
    return RES_W'(value);
  endfunction

  logic        [CODE_W-1:0] move_code_i;
  logic        [CODE_W-1:0] move_code_q;
  logic signed [ RES_W-1:0] move_res_i;
  logic signed [ RES_W-1:0] move_res_q;
  logic signed [ ERR_W-1:0] move_filt_i;
  logic signed [ ERR_W-1:0] move_filt_q;

  always_comb begin
    logic signed [CODE_X_W-1:0] moved_i;
    logic signed [CODE_X_W-1:0] moved_q;

    moved_i     = '0;
    moved_q     = '0;
    move_code_i = bank_move_code_i;
    move_code_q = bank_move_code_q;
    move_res_i  = clamp_res(ANCHOR_W'(acc_i_m1), thresh_m1);
    move_res_q  = clamp_res(ANCHOR_W'(acc_q_m1), thresh_m1);

    if (change_i_m1) begin
      move_code_i = clamp_code(widen(bank_move_code_i) + CODE_X_W'(move_i_m1), cfg.code_min_i,
                               cfg.code_max_i);
      moved_i = widen(move_code_i) - widen(bank_move_code_i);
      move_res_i = clamp_res(ANCHOR_W'(acc_i_m1) - (ANCHOR_W'(moved_i) <<< CODE_FRAC), thresh_m1);
    end

    if (change_q_m1) begin
      move_code_q = clamp_code(widen(bank_move_code_q) + CODE_X_W'(move_q_m1), cfg.code_min_q,
                               cfg.code_max_q);
      moved_q = widen(move_code_q) - widen(bank_move_code_q);
      move_res_q = clamp_res(ANCHOR_W'(acc_q_m1) - (ANCHOR_W'(moved_q) <<< CODE_FRAC), thresh_m1);
    end

    move_filt_i = shift_filt(filt_i_m1, moved_i);
    move_filt_q = shift_filt(filt_q_m1, moved_q);
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign move_bank_valid  = move_valid_m1;
  assign move_bank_code_i = move_code_i;
  assign move_bank_code_q = move_code_q;
  assign move_bank_res_i  = move_res_i;
  assign move_bank_res_q  = move_res_q;
  assign move_bank_err_i  = err_i_m1;
  assign move_bank_err_q  = err_q_m1;
  assign move_bank_filt_i = move_filt_i;
  assign move_bank_filt_q = move_filt_q;
  assign move_bank_metric = metric_m1;
  assign move_bank_held_i = held_i_m1;
  assign move_bank_held_q = held_q_m1;
  assign move_bank_good   = good_m1;
  assign move_bank_above  = above_m1;

endmodule
