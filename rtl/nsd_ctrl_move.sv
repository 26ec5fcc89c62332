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
    input logic        [  METRIC_W-1:0] upd_move_fmetric,
    input logic        [  METRIC_W-1:0] upd_move_floor,
    input logic        [           2:0] upd_move_keff,

    input logic                       bank_move_track,
    input logic        [  CODE_W-1:0] bank_move_code_i,
    input logic        [  CODE_W-1:0] bank_move_code_q,
    input logic        [METRIC_W-1:0] bank_move_ref,
    input logic                       bank_move_ref_valid,
    input logic        [METRIC_W-1:0] bank_move_good_metric,
    input logic                       bank_move_armed,
    input logic signed [   ERR_W-1:0] bank_move_centre_err_i,
    input logic signed [   ERR_W-1:0] bank_move_centre_err_q,
    input logic        [METRIC_W-1:0] bank_move_centre_fmetric,
    input logic        [METRIC_W-1:0] bank_move_good_fmetric,
    input logic        [         7:0] bank_move_settle_i,
    input logic        [         7:0] bank_move_settle_q,
    input logic        [         1:0] bank_move_last_i,
    input logic        [         1:0] bank_move_last_q,
    input logic        [         7:0] bank_move_still_i,
    input logic        [         7:0] bank_move_still_q,

    output logic                       move_bank_valid,
    output logic        [  CODE_W-1:0] move_bank_code_i,
    output logic        [  CODE_W-1:0] move_bank_code_q,
    output logic signed [   RES_W-1:0] move_bank_res_i,
    output logic signed [   RES_W-1:0] move_bank_res_q,
    output logic signed [   ERR_W-1:0] move_bank_err_i,
    output logic signed [   ERR_W-1:0] move_bank_err_q,
    output logic signed [   ERR_W-1:0] move_bank_fm_i,
    output logic signed [   ERR_W-1:0] move_bank_fm_q,
    output logic signed [   ERR_W-1:0] move_bank_filt_i,
    output logic signed [   ERR_W-1:0] move_bank_filt_q,
    output logic        [METRIC_W-1:0] move_bank_metric,
    output logic        [METRIC_W-1:0] move_bank_fmetric,
    output logic                       move_bank_held_i,
    output logic                       move_bank_held_q,
    output logic        [         7:0] move_bank_settle_i,
    output logic        [         7:0] move_bank_settle_q,
    output logic        [         1:0] move_bank_last_i,
    output logic        [         1:0] move_bank_last_q,
    output logic        [         7:0] move_bank_still_i,
    output logic        [         7:0] move_bank_still_q,
    output logic                       move_bank_good,
    output logic                       move_bank_above,
    output logic                       move_bank_growth,
    output logic                       move_bank_bound_i,
    output logic                       move_bank_bound_q
);

  // ---------------------------------------------------------------------------
  // Widths and helpers
  // ---------------------------------------------------------------------------
  localparam int CODE_X_W = CODE_W + 2;
  localparam int THRESH_W = CODE_FRAC + 1;
  localparam int MOVE_W   = 5;
  localparam int ROUND_W  = CODE_ACC_W - CODE_FRAC;
  localparam int GAIN_W   = METRIC_W + 16;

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
  // First stage: hysteresis, rounding, step limit, watchdog tests
  // ---------------------------------------------------------------------------
  localparam logic [1:0] MOVE_UP = 2'd1;
  localparam int DELTA_QUARTER   = 2 ** (CODE_FRAC - 2);
  localparam int DELTA_LOG2_MAX  = 4;

  logic        [      2:0] delta_log2;
  logic signed [ERR_W-1:0] floor_code;

  assign delta_log2 = (cfg.delta_log2 > 3'(unsigned'(DELTA_LOG2_MAX))) ? 3'(unsigned'(DELTA_LOG2_MAX))
                    : cfg.delta_log2;
  assign floor_code                = $signed(ERR_W'(cfg.wd_floor_f));
  localparam logic [1:0] MOVE_DOWN = 2'd2;

  logic                       move_valid_m1;

  logic        [THRESH_W-1:0] thresh;
  logic        [METRIC_W-1:0] metric_ref;
  logic        [METRIC_W-1:0] fmetric_ref;
  logic        [METRIC_W-1:0] wd_adapt_limit;
  logic        [METRIC_W-1:0] wd_track_limit;
  logic        [METRIC_W-1:0] growth_adapt_limit;
  logic        [METRIC_W-1:0] growth_track_limit;
  logic                       above;
  logic                       growth;
  logic                       change_i;
  logic                       change_q;
  logic signed [  MOVE_W-1:0] move_i;
  logic signed [  MOVE_W-1:0] move_q;
  logic                       outward_i;
  logic                       outward_q;
  logic                       inward_i;
  logic                       inward_q;
  logic        [   ERR_W-1:0] held_margin;
  logic                       held_i;
  logic                       held_q;
  logic                       near_i;
  logic                       near_q;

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

  // |fm| + margin < |centre error|
  function automatic logic held_below(input logic signed [ERR_W-1:0] fm,
                                      input logic signed [ERR_W-1:0] centre,
                                      input logic [ERR_W-1:0] margin);
    return {1'b0, magnitude(fm)} + {1'b0, margin} < {1'b0, magnitude(centre)};
  endfunction

  function automatic logic outside(input logic signed [CODE_ACC_W-1:0] acc,
                                   input logic [THRESH_W-1:0] limit);
    logic signed [CODE_ACC_W-1:0] bound;
    bound = $signed(CODE_ACC_W'({1'b0, limit}));
    return acc > bound || acc < -bound;
  endfunction

  always_comb begin
    thresh         = HALF_CODE + (bank_move_track ? THRESH_W'(cfg.track_hyst) : '0);

    // One-window test
    metric_ref     = bank_move_ref_valid ? bank_move_ref : upd_move_metric;
    wd_adapt_limit = wd_threshold(metric_ref, cfg.wd_gain_log2, cfg.wd_floor);
    wd_track_limit = wd_threshold(bank_move_good_metric, cfg.wd_gain_log2, cfg.wd_floor);
    if (bank_move_track) begin
      above = bank_move_armed && upd_move_metric > wd_track_limit;
    end else begin
      above = upd_move_metric > wd_adapt_limit;
    end

    // Growth test on the filtered error
    fmetric_ref        = bank_move_ref_valid ? bank_move_centre_fmetric : upd_move_fmetric;
    growth_adapt_limit = wd_threshold(fmetric_ref, cfg.wd_gain_log2, upd_move_floor);
    growth_track_limit = wd_threshold(bank_move_good_fmetric, cfg.wd_gain_log2, upd_move_floor);
    if (bank_move_track) begin
      growth = bank_move_armed && upd_move_fmetric > growth_track_limit;
    end else begin
      growth = upd_move_fmetric > growth_adapt_limit;
    end

    change_i = outside(upd_move_acc_i, thresh);
    change_q = outside(upd_move_acc_q, thresh);
    move_i   = limit_move(upd_move_acc_i, cfg.step_max);
    move_q   = limit_move(upd_move_acc_q, cfg.step_max);

    // Held at a bound
    outward_i = (bank_move_code_i == cfg.code_max_i && upd_move_filt_i > 0)
             || (bank_move_code_i == cfg.code_min_i && upd_move_filt_i < 0);
    outward_q = (bank_move_code_q == cfg.code_max_q && upd_move_filt_q > 0)
             || (bank_move_code_q == cfg.code_min_q && upd_move_filt_q < 0);
    held_margin = ERR_W'(unsigned'(DELTA_QUARTER)) << delta_log2;
    held_i = outward_i && upd_move_filt_i[ERR_W-1] == bank_move_centre_err_i[ERR_W-1]
          && held_below(upd_move_filt_i, bank_move_centre_err_i, held_margin)
          && !(bank_move_track && growth);
    held_q = outward_q && upd_move_filt_q[ERR_W-1] == bank_move_centre_err_q[ERR_W-1]
          && held_below(upd_move_filt_q, bank_move_centre_err_q, held_margin)
          && !(bank_move_track && growth);

    // Far inward at a bound
    inward_i = (bank_move_code_i == cfg.code_max_i && upd_move_filt_i < -floor_code)
            || (bank_move_code_i == cfg.code_min_i && upd_move_filt_i > floor_code);
    inward_q = (bank_move_code_q == cfg.code_max_q && upd_move_filt_q < -floor_code)
            || (bank_move_code_q == cfg.code_min_q && upd_move_filt_q > floor_code);
    near_i = magnitude(upd_move_filt_i) <= ERR_W'(cfg.good_thresh);
    near_q = magnitude(upd_move_filt_q) <= ERR_W'(cfg.good_thresh);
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
  logic        [  METRIC_W-1:0] fmetric_m1;
  logic        [  THRESH_W-1:0] thresh_m1;
  logic        [           7:0] settle_limit_m1;
  logic                         outward_i_m1;
  logic                         outward_q_m1;
  logic                         inward_i_m1;
  logic                         inward_q_m1;
  logic                         held_i_m1;
  logic                         held_q_m1;
  logic                         near_i_m1;
  logic                         near_q_m1;
  logic                         above_m1;
  logic                         growth_m1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_valid_m1 <= 1'b0;
    end else begin
      move_valid_m1 <= upd_move_done;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      change_i_m1     <= 1'b0;
      change_q_m1     <= 1'b0;
      move_i_m1       <= '0;
      move_q_m1       <= '0;
      acc_i_m1        <= '0;
      acc_q_m1        <= '0;
      err_i_m1        <= '0;
      err_q_m1        <= '0;
      filt_i_m1       <= '0;
      filt_q_m1       <= '0;
      metric_m1       <= '0;
      fmetric_m1      <= '0;
      thresh_m1       <= '0;
      settle_limit_m1 <= '0;
      outward_i_m1    <= 1'b0;
      outward_q_m1    <= 1'b0;
      inward_i_m1     <= 1'b0;
      inward_q_m1     <= 1'b0;
      held_i_m1       <= 1'b0;
      held_q_m1       <= 1'b0;
      near_i_m1       <= 1'b0;
      near_q_m1       <= 1'b0;
      above_m1        <= 1'b0;
      growth_m1       <= 1'b0;
    end else if (upd_move_done) begin
      change_i_m1     <= change_i;
      change_q_m1     <= change_q;
      move_i_m1       <= move_i;
      move_q_m1       <= move_q;
      acc_i_m1        <= upd_move_acc_i;
      acc_q_m1        <= upd_move_acc_q;
      err_i_m1        <= upd_move_err_i;
      err_q_m1        <= upd_move_err_q;
      filt_i_m1       <= upd_move_filt_i;
      filt_q_m1       <= upd_move_filt_q;
      metric_m1       <= upd_move_metric;
      fmetric_m1      <= upd_move_fmetric;
      thresh_m1       <= thresh;
      settle_limit_m1 <= 8'd1 << upd_move_keff;
      outward_i_m1    <= outward_i;
      outward_q_m1    <= outward_q;
      inward_i_m1     <= inward_i;
      inward_q_m1     <= inward_q;
      held_i_m1       <= held_i;
      held_q_m1       <= held_q;
      near_i_m1       <= near_i;
      near_q_m1       <= near_q;
      above_m1        <= above;
      growth_m1       <= growth;
    end
  end

  // ---------------------------------------------------------------------------
  // Second stage: bounds, residual re-anchor, filter shift, settle count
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

  // A move of two codes or more, a second move in one direction or the first
  // move after a rest may have biased f, and so may the walk that left f far
  // inward at a bound.
  function automatic logic [7:0] next_settle(input logic [7:0] settle, input logic [1:0] last,
                                             input logic rested,
                                             input logic signed [CODE_X_W-1:0] moved,
                                             input logic inward);
    logic walking;
    walking = moved > CODE_X_W'(1) || moved < -CODE_X_W'(1)
           || (moved == CODE_X_W'(1) && (last == MOVE_UP || rested))
           || (moved == -CODE_X_W'(1) && (last == MOVE_DOWN || rested));
    if (walking || inward) begin
      return '0;
    end
    return (settle == '1) ? settle : settle + 1'b1;
  endfunction

  function automatic logic [7:0] next_still(input logic [7:0] still,
                                            input logic signed [CODE_X_W-1:0] moved);
    if (moved != '0) begin
      return '0;
    end
    return (still == '1) ? still : still + 1'b1;
  endfunction

  function automatic logic [1:0] next_last(input logic [1:0] last,
                                           input logic signed [CODE_X_W-1:0] moved);
    if (moved > 0) begin
      return MOVE_UP;
    end else if (moved < 0) begin
      return MOVE_DOWN;
    end
    return last;
  endfunction

  logic        [CODE_W-1:0] move_code_i;
  logic        [CODE_W-1:0] move_code_q;
  logic signed [ RES_W-1:0] move_res_i;
  logic signed [ RES_W-1:0] move_res_q;
  logic signed [ ERR_W-1:0] move_filt_i;
  logic signed [ ERR_W-1:0] move_filt_q;
  logic        [       7:0] settle_i;
  logic        [       7:0] settle_q;
  logic                     good_i;
  logic                     good_q;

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
      moved_i    = widen(move_code_i) - widen(bank_move_code_i);
      move_res_i = clamp_res(ANCHOR_W'(acc_i_m1) - (ANCHOR_W'(moved_i) <<< CODE_FRAC), thresh_m1);
    end

    if (change_q_m1) begin
      move_code_q = clamp_code(widen(bank_move_code_q) + CODE_X_W'(move_q_m1), cfg.code_min_q,
                               cfg.code_max_q);
      moved_q    = widen(move_code_q) - widen(bank_move_code_q);
      move_res_q = clamp_res(ANCHOR_W'(acc_q_m1) - (ANCHOR_W'(moved_q) <<< CODE_FRAC), thresh_m1);
    end

    move_filt_i = shift_filt(filt_i_m1, moved_i);
    move_filt_q = shift_filt(filt_q_m1, moved_q);

    settle_i          = next_settle(bank_move_settle_i, bank_move_last_i,
                                    bank_move_still_i >= settle_limit_m1, moved_i, inward_i_m1);
    settle_q          = next_settle(bank_move_settle_q, bank_move_last_q,
                                    bank_move_still_q >= settle_limit_m1, moved_q, inward_q_m1);
    move_bank_still_i = next_still(bank_move_still_i, moved_i);
    move_bank_still_q = next_still(bank_move_still_q, moved_q);
    move_bank_last_i = next_last(bank_move_last_i, moved_i);
    move_bank_last_q = next_last(bank_move_last_q, moved_q);

    good_i = settle_i >= settle_limit_m1 && (near_i_m1 || held_i_m1);
    good_q = settle_q >= settle_limit_m1 && (near_q_m1 || held_q_m1);
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign move_bank_valid    = move_valid_m1;
  assign move_bank_code_i   = move_code_i;
  assign move_bank_code_q   = move_code_q;
  assign move_bank_res_i    = move_res_i;
  assign move_bank_res_q    = move_res_q;
  assign move_bank_err_i    = err_i_m1;
  assign move_bank_err_q    = err_q_m1;
  assign move_bank_fm_i     = filt_i_m1;
  assign move_bank_fm_q     = filt_q_m1;
  assign move_bank_filt_i   = move_filt_i;
  assign move_bank_filt_q   = move_filt_q;
  assign move_bank_metric   = metric_m1;
  assign move_bank_fmetric  = fmetric_m1;
  assign move_bank_held_i   = held_i_m1;
  assign move_bank_held_q   = held_q_m1;
  assign move_bank_settle_i = settle_i;
  assign move_bank_settle_q = settle_q;
  assign move_bank_good     = good_i && good_q;
  assign move_bank_above    = above_m1;
  assign move_bank_growth   = growth_m1;
  assign move_bank_bound_i  = outward_i_m1 && !held_i_m1;
  assign move_bank_bound_q  = outward_q_m1 && !held_q_m1;

endmodule
