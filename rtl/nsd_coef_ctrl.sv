// =============================================================================
// nsd_coef_ctrl.sv
// Coefficient banks, identification, NLMS update, DAC output stage
// =============================================================================

module nsd_coef_ctrl
  import nsd_pkg::*;
  import nsd_ctrl_pkg::*;
#(
    parameter int NUM_ELEMENTS = 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    // Every unit takes the whole configuration and the whole result, and reads
    // only the fields it needs.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                 cfg,
    input  result_t              solver_result,
    /* verilator lint_on UNUSEDSIGNAL */
    output jac_req_t             ctrl_jac_req,
    input  logic                 solver_jac_ready,
    input  logic     [SEQ_W-1:0] fe_next_seq,

    input mode_e [NUM_ELEMENTS-1:0] seq_ctrl_mode,
    input logic  [NUM_ELEMENTS-1:0] seq_ctrl_enable,
    input logic  [NUM_ELEMENTS-1:0] seq_ctrl_ident_start,
    input logic  [NUM_ELEMENTS-1:0] seq_ctrl_abandon,
    input logic  [NUM_ELEMENTS-1:0] seq_ctrl_grant,
    input logic  [      ELEM_W-1:0] seq_ctrl_obs_elem,
    input logic                     seq_ctrl_obs_settled,

    output logic [NUM_ELEMENTS-1:0] ctrl_seq_ident_done,
    output logic [NUM_ELEMENTS-1:0] ctrl_seq_ident_fail,
    output logic [NUM_ELEMENTS-1:0] ctrl_seq_converge,
    output logic [NUM_ELEMENTS-1:0] ctrl_seq_rollback,
    output logic [NUM_ELEMENTS-1:0] ctrl_seq_park,
    output logic [NUM_ELEMENTS-1:0] ctrl_seq_load_pending,
    output logic [NUM_ELEMENTS-1:0] ctrl_seq_restore_pending,
    output logic                    ctrl_seq_busy,
    output logic                    ctrl_seq_jac_pending,

    output logic [NUM_ELEMENTS-1:0][CODE_W-1:0] dac_i,
    output logic [NUM_ELEMENTS-1:0][CODE_W-1:0] dac_q,
    output logic [NUM_ELEMENTS-1:0]             dac_load,

    output bank_status_t [NUM_ELEMENTS-1:0]                  ctrl_bank_status,
    output logic         [NUM_ELEMENTS-1:0][EVENT_CNT_W-1:0] ctrl_load_count,
    output ctrl_event_t                                      ctrl_event,
    output logic         [NUM_ELEMENTS-1:0]                  ctrl_solver_ref_clear
);

  // ---------------------------------------------------------------------------
  // Configuration terms
  // ---------------------------------------------------------------------------
  logic        [          2:0] delta_log2;
  logic signed [ CODE_X_W-1:0] delta;
  logic signed [ CODE_X_W-1:0] centre_low_i;
  logic signed [ CODE_X_W-1:0] centre_high_i;
  logic signed [ CODE_X_W-1:0] centre_low_q;
  logic signed [ CODE_X_W-1:0] centre_high_q;
  logic        [          2:0] mu_adapt;
  logic        [          2:0] mu_track;

  always_comb begin
    delta_log2    = (cfg.delta_log2 > 3'(unsigned'(DELTA_MAX))) ? 3'(unsigned'(DELTA_MAX))
                  : cfg.delta_log2;
    delta         = CODE_X_W'(1) <<< delta_log2;
    centre_low_i  = widen(cfg.code_min_i) + delta;
    centre_high_i = widen(cfg.code_max_i) - delta;
    centre_low_q  = widen(cfg.code_min_q) + delta;
    centre_high_q = widen(cfg.code_max_q) - delta;
    mu_adapt = limit_mu(cfg.mu_adapt_log2);
    mu_track = limit_mu(cfg.mu_track_log2);
  end

  // ---------------------------------------------------------------------------
  // Banks and output stage
  // ---------------------------------------------------------------------------
  bank_t [NUM_ELEMENTS-1:0]             bank_q;
  bank_t [NUM_ELEMENTS-1:0]             bank_d;
  logic  [NUM_ELEMENTS-1:0]             bank_we;

  logic  [NUM_ELEMENTS-1:0][CODE_W-1:0] bank_code_i;
  logic  [NUM_ELEMENTS-1:0][CODE_W-1:0] bank_code_q;
  logic  [NUM_ELEMENTS-1:0]             bank_force;
  logic  [NUM_ELEMENTS-1:0]             bank_restore_set;
  logic  [NUM_ELEMENTS-1:0]             bank_restore_clear;
  logic  [NUM_ELEMENTS-1:0]             dac_pending;
  logic  [NUM_ELEMENTS-1:0]             dac_restore;
  logic  [NUM_ELEMENTS-1:0]             dac_fire;
  logic  [NUM_ELEMENTS-1:0]             dac_stale;
  logic  [NUM_ELEMENTS-1:0]             bank_centre_set;
  logic  [NUM_ELEMENTS-1:0]             centre_wait;
  logic  [NUM_ELEMENTS-1:0]             centre_done;
  logic  [NUM_ELEMENTS-1:0]             elem_kill;

  for (genvar e = 0; e < NUM_ELEMENTS; e++) begin : g_bank_codes
    assign bank_code_i[e] = bank_q[e].code_i;
    assign bank_code_q[e] = bank_q[e].code_q;
  end

  nsd_ctrl_dac #(
      .NUM_ELEMENTS(NUM_ELEMENTS)
  ) u_ctrl_dac (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .bank_dac_code_i       (bank_code_i),
      .bank_dac_code_q       (bank_code_q),
      .bank_dac_force        (bank_force),
      .bank_dac_restore_set  (bank_restore_set),
      .bank_dac_restore_clear(bank_restore_clear),
      .bank_dac_centre_set   (bank_centre_set),
      .bank_dac_centre_clear (elem_kill),
      .seq_ctrl_grant        (seq_ctrl_grant),
      .fe_next_seq           (fe_next_seq),
      .result_dac_seq        (solver_result.tag.seq),
      .dac_i                 (dac_i),
      .dac_q                 (dac_q),
      .dac_load              (dac_load),
      .dac_load_count        (ctrl_load_count),
      .dac_bank_pending      (dac_pending),
      .dac_bank_restore      (dac_restore),
      .dac_bank_load         (dac_fire),
      .dac_bank_stale        (dac_stale),
      .dac_bank_centre_wait  (centre_wait),
      .dac_bank_centre_done  (centre_done)
  );

  assign ctrl_seq_load_pending    = dac_pending;
  assign ctrl_seq_restore_pending = dac_restore;

  // ---------------------------------------------------------------------------
  // Result intake
  // ---------------------------------------------------------------------------
  logic                           upd_busy_q;
  logic                           centre_start;
  logic        [NUM_ELEMENTS-1:0] intake_update;
  logic        [NUM_ELEMENTS-1:0] intake_ident;
  logic                           in_valid_a;
  logic                           in_ident_a;
  logic                           in_update_a;
  logic                           in_holdoff_a;
  logic                           in_stale_a;
  logic        [      ELEM_W-1:0] in_elem_a;
  logic                           in_track_a;
  logic        [      KEFF_W-1:0] in_keff_a;
  logic        [      KEFF_W-1:0] in_floor_shift_a;
  logic signed [        R3_W-1:0] in_r3_re_a;
  logic signed [        R3_W-1:0] in_r3_im_a;
  kmat_t                          in_kinv_a;
  logic signed [       RES_W-1:0] in_res_i_a;
  logic signed [       RES_W-1:0] in_res_q_a;
  logic signed [       ERR_W-1:0] in_filt_i_a;
  logic signed [       ERR_W-1:0] in_filt_q_a;
  logic                           in_filt_load_a;
  logic        [             2:0] in_mu_log2_a;
  logic                           ident_minus;
  logic                           ident_point_done;
  logic signed [       SUM_W-1:0] ident_sum_re;
  logic signed [       SUM_W-1:0] ident_sum_im;
  logic signed [      CSUM_W-1:0] centre_sum_re;
  logic signed [      CSUM_W-1:0] centre_sum_im;
  logic signed [       JAC_W-1:0] ident_col_re;
  logic signed [       JAC_W-1:0] ident_col_im;

  nsd_ctrl_intake #(
      .NUM_ELEMENTS(NUM_ELEMENTS)
  ) u_ctrl_intake (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg                   (cfg),
      .solver_result         (solver_result),
      .bank_intake_q         (bank_q),
      .seq_ctrl_mode         (seq_ctrl_mode),
      .seq_ctrl_obs_elem     (seq_ctrl_obs_elem),
      .seq_ctrl_obs_settled  (seq_ctrl_obs_settled),
      .dac_intake_stale      (dac_stale),
      .upd_intake_busy       (upd_busy_q || centre_start),
      .ctrl_intake_delta_log2(delta_log2),
      .intake_ident          (intake_ident),
      .intake_update         (intake_update),
      .in_valid_a            (in_valid_a),
      .in_update_a           (in_update_a),
      .in_holdoff_a          (in_holdoff_a),
      .in_stale_a            (in_stale_a),
      .in_elem_a             (in_elem_a),
      .in_track_a            (in_track_a),
      .in_keff_a             (in_keff_a),
      .in_floor_shift_a      (in_floor_shift_a),
      .in_r3_re_a            (in_r3_re_a),
      .in_r3_im_a            (in_r3_im_a),
      .in_kinv_a             (in_kinv_a),
      .in_res_i_a            (in_res_i_a),
      .in_res_q_a            (in_res_q_a),
      .in_filt_i_a           (in_filt_i_a),
      .in_filt_q_a           (in_filt_q_a),
      .in_filt_load_a        (in_filt_load_a),
      .in_mu_log2_a          (in_mu_log2_a),
      .ident_minus           (ident_minus),
      .ident_point_done      (ident_point_done),
      .ident_sum_re          (ident_sum_re),
      .ident_sum_im          (ident_sum_im),
      .centre_sum_re         (centre_sum_re),
      .centre_sum_im         (centre_sum_im),
      .ident_col_re          (ident_col_re),
      .ident_col_im          (ident_col_im)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ident_a <= 1'b0;
    end else begin
      in_ident_a <= |intake_ident;
    end
  end

  // ---------------------------------------------------------------------------
  // Centre error start
  // ---------------------------------------------------------------------------
  // After a RES_JAC_OK result the element holds CENTRE in its bank, and the
  // update arithmetic forms e_c from the mean r3 of the identification.
  logic        [ELEM_W-1:0] centre_elem;
  logic                     centre_held_any;
  logic signed [  R3_W-1:0] centre_r3_re;
  logic signed [  R3_W-1:0] centre_r3_im;
  kmat_t                    centre_kinv;

  function automatic logic signed [R3_W-1:0] centre_mean(input logic signed [CSUM_W-1:0] sum,
                                                         input logic [2:0] avg_log2);
    logic signed [CSUM_W:0] rounded;
    logic        [     3:0] shift;
    shift   = 4'(avg_log2) + 4'd2;
    rounded = ((CSUM_W + 1)'(sum) + ((CSUM_W + 1)'(1) <<< (shift - 1'b1))) >>> shift;
    if (rounded > (CSUM_W + 1)'((2 ** (R3_W - 1)) - 1)) begin
      return $signed({1'b0, {(R3_W - 1) {1'b1}}});
    end else if (rounded < -(CSUM_W + 1)'(2 ** (R3_W - 1))) begin
      return $signed({1'b1, {(R3_W - 1) {1'b0}}});
    end
    return R3_W'(rounded);
  endfunction

  always_comb begin
    centre_held_any = 1'b0;
    centre_elem     = '0;
    for (int e = NUM_ELEMENTS - 1; e >= 0; e--) begin
      if (bank_q[e].ident_step == IDENT_CENTRE) begin
        centre_held_any = 1'b1;
        centre_elem     = ELEM_W'(unsigned'(e));
      end
    end
  end

  logic centre_run_q;

  assign centre_start = centre_held_any && !upd_busy_q && !centre_run_q;

  always_comb begin
    centre_r3_re = '0;
    centre_r3_im = '0;
    centre_kinv  = '0;
    for (int e = 0; e < NUM_ELEMENTS; e++) begin
      if (centre_elem == ELEM_W'(unsigned'(e))) begin
        centre_r3_re = centre_mean(bank_q[e].centre_sum_re, bank_q[e].ident_avg_log2);
        centre_r3_im = centre_mean(bank_q[e].centre_sum_im, bank_q[e].ident_avg_log2);
        centre_kinv  = bank_q[e].kinv;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Update arithmetic
  // ---------------------------------------------------------------------------
  logic        [    ELEM_W-1:0] upd_elem_q;
  logic                         upd_track_q;
  logic                         upd_centre_q;
  logic        [    KEFF_W-1:0] upd_keff_q;
  logic                         upd_kill_q;
  logic                         upd_start;
  logic                         upd_done;
  logic signed [     ERR_W-1:0] upd_err_i;
  logic signed [     ERR_W-1:0] upd_err_q;
  logic signed [CODE_ACC_W-1:0] upd_acc_i;
  logic signed [CODE_ACC_W-1:0] upd_acc_q;
  logic signed [     ERR_W-1:0] upd_filt_i;
  logic signed [     ERR_W-1:0] upd_filt_q;
  logic        [  METRIC_W-1:0] upd_metric;
  logic        [  METRIC_W-1:0] upd_fmetric;
  logic        [  METRIC_W-1:0] upd_floor;
  logic        [           2:0] floor_gain;
  logic                         move_valid_m1;

  logic                         kill_in;
  logic                         kill_upd;
  logic                         kill_centre;

  assign elem_kill = seq_ctrl_enable | seq_ctrl_abandon | seq_ctrl_ident_start;
  assign upd_start = in_update_a || centre_start;

  // ADAPT growth floor gain, the noise that the adapt step adds to the code
  assign floor_gain = (centre_start || in_track_a || in_mu_log2_a >= mu_track) ? '0
                    : mu_track - in_mu_log2_a;

  always_comb begin
    kill_in     = 1'b0;
    kill_upd    = 1'b0;
    kill_centre = 1'b0;
    for (int e = 0; e < NUM_ELEMENTS; e++) begin
      kill_in     = kill_in || (elem_kill[e] && in_elem_a == ELEM_W'(unsigned'(e)));
      kill_upd    = kill_upd || (elem_kill[e] && upd_elem_q == ELEM_W'(unsigned'(e)));
      kill_centre = kill_centre || (elem_kill[e] && centre_elem == ELEM_W'(unsigned'(e)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_busy_q <= 1'b0;
    end else if (|intake_update || centre_start) begin
      upd_busy_q <= 1'b1;
    end else if (move_valid_m1) begin
      upd_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      centre_run_q <= 1'b0;
    end else if (centre_start) begin
      centre_run_q <= 1'b1;
    end else if (move_valid_m1) begin
      centre_run_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_elem_q   <= '0;
      upd_track_q  <= 1'b0;
      upd_centre_q <= 1'b0;
      upd_keff_q   <= '0;
    end else if (centre_start) begin
      upd_elem_q   <= centre_elem;
      upd_track_q  <= 1'b0;
      upd_centre_q <= 1'b1;
      upd_keff_q   <= '0;
    end else if (in_update_a) begin
      upd_elem_q   <= in_elem_a;
      upd_track_q  <= in_track_a;
      upd_centre_q <= 1'b0;
      upd_keff_q   <= in_keff_a;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_kill_q <= 1'b0;
    end else if (centre_start) begin
      upd_kill_q <= kill_centre;
    end else if (in_update_a) begin
      upd_kill_q <= kill_in;
    end else if (upd_busy_q && kill_upd) begin
      upd_kill_q <= 1'b1;
    end
  end

  nsd_coef_update u_coef_update (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_upd_start      (upd_start),
      .ctrl_upd_r3_re      (centre_start ? centre_r3_re : in_r3_re_a),
      .ctrl_upd_r3_im      (centre_start ? centre_r3_im : in_r3_im_a),
      .ctrl_upd_kinv       (centre_start ? centre_kinv : in_kinv_a),
      .ctrl_upd_res_i      (in_res_i_a),
      .ctrl_upd_res_q      (in_res_q_a),
      .ctrl_upd_mu_log2    (in_track_a ? mu_track : in_mu_log2_a),
      .ctrl_upd_filt_i     (in_filt_i_a),
      .ctrl_upd_filt_q     (in_filt_q_a),
      .ctrl_upd_filt_load  (centre_start || in_filt_load_a),
      .ctrl_upd_keff       (in_keff_a),
      .ctrl_upd_track      (!centre_start && in_track_a),
      .ctrl_upd_floor_f    (cfg.wd_floor_f),
      .ctrl_upd_floor_shift(in_floor_shift_a),
      .ctrl_upd_floor_gain (floor_gain),
      .upd_ctrl_done       (upd_done),
      .upd_ctrl_err_i      (upd_err_i),
      .upd_ctrl_err_q      (upd_err_q),
      .upd_ctrl_acc_i      (upd_acc_i),
      .upd_ctrl_acc_q      (upd_acc_q),
      .upd_ctrl_filt_i     (upd_filt_i),
      .upd_ctrl_filt_q     (upd_filt_q),
      .upd_ctrl_metric     (upd_metric),
      .upd_ctrl_fmetric    (upd_fmetric),
      .upd_ctrl_floor      (upd_floor)
  );

  // ---------------------------------------------------------------------------
  // Code move
  // ---------------------------------------------------------------------------
  // The move stage and the watchdog read a few fields of the updating bank,
  // and synthesis drops the rest of the multiplexer.
  /* verilator lint_off UNUSEDSIGNAL */
  bank_t upd_bank;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    upd_bank = bank_q[0];
    for (int e = 1; e < NUM_ELEMENTS; e++) begin
      if (upd_elem_q == ELEM_W'(unsigned'(e))) begin
        upd_bank = bank_q[e];
      end
    end
  end

  logic                        move_write;
  logic        [   CODE_W-1:0] move_code_i;
  logic        [   CODE_W-1:0] move_code_q;
  logic signed [    RES_W-1:0] move_res_i;
  logic signed [    RES_W-1:0] move_res_q;
  logic signed [    ERR_W-1:0] err_i_m1;
  logic signed [    ERR_W-1:0] err_q_m1;
  logic signed [    ERR_W-1:0] fm_i_m1;
  logic signed [    ERR_W-1:0] fm_q_m1;
  logic signed [    ERR_W-1:0] filt_i_m1;
  logic signed [    ERR_W-1:0] filt_q_m1;
  logic        [ METRIC_W-1:0] metric_m1;
  logic        [ METRIC_W-1:0] fmetric_m1;
  logic                        held_i_m1;
  logic                        held_q_m1;
  logic        [COUNTER_W-1:0] settle_i_m1;
  logic        [COUNTER_W-1:0] settle_q_m1;
  logic        [          1:0] last_i_m1;
  logic        [          1:0] last_q_m1;
  logic        [COUNTER_W-1:0] still_i_m1;
  logic        [COUNTER_W-1:0] still_q_m1;
  logic                        good_m1;
  logic                        above_m1;
  logic                        growth_m1;
  logic                        bound_i_m1;
  logic                        bound_q_m1;

  nsd_ctrl_move u_ctrl_move (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg                     (cfg),
      .upd_move_done           (upd_done),
      .upd_move_err_i          (upd_err_i),
      .upd_move_err_q          (upd_err_q),
      .upd_move_acc_i          (upd_acc_i),
      .upd_move_acc_q          (upd_acc_q),
      .upd_move_filt_i         (upd_filt_i),
      .upd_move_filt_q         (upd_filt_q),
      .upd_move_metric         (upd_metric),
      .upd_move_fmetric        (upd_fmetric),
      .upd_move_floor          (upd_floor),
      .upd_move_keff           (upd_keff_q),
      .bank_move_track         (upd_track_q),
      .bank_move_code_i        (upd_bank.code_i),
      .bank_move_code_q        (upd_bank.code_q),
      .bank_move_ref           (upd_bank.adapt_ref),
      .bank_move_ref_valid     (upd_bank.adapt_ref_valid),
      .bank_move_good_metric   (upd_bank.good_metric),
      .bank_move_armed         (upd_bank.wd_armed),
      .bank_move_centre_err_i  (upd_bank.centre_err_i),
      .bank_move_centre_err_q  (upd_bank.centre_err_q),
      .bank_move_centre_fmetric(upd_bank.centre_fmetric),
      .bank_move_good_fmetric  (upd_bank.good_fmetric),
      .bank_move_settle_i      (upd_bank.settle_i),
      .bank_move_settle_q      (upd_bank.settle_q),
      .bank_move_last_i        (upd_bank.last_move_i),
      .bank_move_last_q        (upd_bank.last_move_q),
      .bank_move_still_i       (upd_bank.still_i),
      .bank_move_still_q       (upd_bank.still_q),
      .move_bank_valid         (move_valid_m1),
      .move_bank_code_i        (move_code_i),
      .move_bank_code_q        (move_code_q),
      .move_bank_res_i         (move_res_i),
      .move_bank_res_q         (move_res_q),
      .move_bank_err_i         (err_i_m1),
      .move_bank_err_q         (err_q_m1),
      .move_bank_fm_i          (fm_i_m1),
      .move_bank_fm_q          (fm_q_m1),
      .move_bank_filt_i        (filt_i_m1),
      .move_bank_filt_q        (filt_q_m1),
      .move_bank_metric        (metric_m1),
      .move_bank_fmetric       (fmetric_m1),
      .move_bank_held_i        (held_i_m1),
      .move_bank_held_q        (held_q_m1),
      .move_bank_settle_i      (settle_i_m1),
      .move_bank_settle_q      (settle_q_m1),
      .move_bank_last_i        (last_i_m1),
      .move_bank_last_q        (last_q_m1),
      .move_bank_still_i       (still_i_m1),
      .move_bank_still_q       (still_q_m1),
      .move_bank_good          (good_m1),
      .move_bank_above         (above_m1),
      .move_bank_growth        (growth_m1),
      .move_bank_bound_i       (bound_i_m1),
      .move_bank_bound_q       (bound_q_m1)
  );

  assign move_write = move_valid_m1 && !upd_kill_q;

  // ---------------------------------------------------------------------------
  // Last good and watchdog
  // ---------------------------------------------------------------------------
  logic        [COUNTER_W-1:0] wd_good_run;
  logic        [COUNTER_W-1:0] wd_run;
  logic        [COUNTER_W-1:0] wd_growth_run;
  logic        [COUNTER_W-1:0] wd_bound_run_i;
  logic        [COUNTER_W-1:0] wd_bound_run_q;
  trip_cause_e                 wd_cause;
  logic        [  ADAPT_W-1:0] wd_adapt_count;
  logic        [   TRIP_W-1:0] wd_trip_count;
  logic                        wd_converge;
  logic                        wd_save;
  logic                        wd_trip_any;
  logic                        wd_park;

  nsd_ctrl_watchdog #(
      .COUNTER_W(COUNTER_W),
      .ADAPT_W  (ADAPT_W),
      .TRIP_W   (TRIP_W)
  ) u_ctrl_watchdog (
      .cfg                (cfg),
      .move_wd_track      (upd_track_q),
      .move_wd_good       (good_m1),
      .move_wd_above      (above_m1),
      .move_wd_growth     (growth_m1),
      .move_wd_bound_i    (bound_i_m1),
      .move_wd_bound_q    (bound_q_m1),
      .upd_wd_keff        (upd_keff_q),
      .bank_wd_good_run   (upd_bank.good_run),
      .bank_wd_run        (upd_bank.wd_run),
      .bank_wd_growth_run (upd_bank.growth_run),
      .bank_wd_bound_run_i(upd_bank.bound_run_i),
      .bank_wd_bound_run_q(upd_bank.bound_run_q),
      .bank_wd_adapt_count(upd_bank.adapt_count),
      .bank_wd_trip_count (upd_bank.trip_count),
      .wd_bank_good_run   (wd_good_run),
      .wd_bank_run        (wd_run),
      .wd_bank_growth_run (wd_growth_run),
      .wd_bank_bound_run_i(wd_bound_run_i),
      .wd_bank_bound_run_q(wd_bound_run_q),
      .wd_bank_adapt_count(wd_adapt_count),
      .wd_bank_trip_count (wd_trip_count),
      .wd_bank_cause      (wd_cause),
      .wd_bank_converge   (wd_converge),
      .wd_bank_save       (wd_save),
      .wd_bank_trip       (wd_trip_any),
      .wd_bank_park       (wd_park)
  );

  // ---------------------------------------------------------------------------
  // Jacobian job slot
  // ---------------------------------------------------------------------------
  logic  [NUM_ELEMENTS-1:0] job_wanted;
  jmat_t [NUM_ELEMENTS-1:0] job_jac;
  logic  [NUM_ELEMENTS-1:0] job_apply;
  logic                     job_ok;
  logic                     job_pending;

  for (genvar e = 0; e < NUM_ELEMENTS; e++) begin : g_job
    assign job_wanted[e] = bank_q[e].ident_step == IDENT_JOB;
    assign job_jac[e]    = bank_q[e].jac;
  end

  logic jac_result;

  assign jac_result = solver_result.valid && solver_result.jacobian;
  assign job_ok     = solver_result.status == RES_JAC_OK;

  nsd_ctrl_job #(
      .NUM_ELEMENTS(NUM_ELEMENTS)
  ) u_ctrl_job (
      .clk                 (clk),
      .rst_n               (rst_n),
      .bank_job_wanted     (job_wanted),
      .bank_job_jac        (job_jac),
      .bank_job_cancel     (elem_kill),
      .solver_job_valid    (jac_result),
      .solver_jac_ready    (solver_jac_ready),
      .seq_ctrl_obs_elem   (seq_ctrl_obs_elem),
      .seq_ctrl_obs_settled(seq_ctrl_obs_settled),
      .ctrl_jac_req        (ctrl_jac_req),
      .ctrl_seq_jac_pending(job_pending),
      .job_bank_apply      (job_apply)
  );

  // The job stays pending until its centre error is written
  assign ctrl_seq_jac_pending = job_pending || centre_held_any;

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  logic [NUM_ELEMENTS-1:0] done_d;
  logic [NUM_ELEMENTS-1:0] fail_d;
  logic [NUM_ELEMENTS-1:0] converge_d;
  logic [NUM_ELEMENTS-1:0] rollback_d;
  logic [NUM_ELEMENTS-1:0] park_d;
  logic [NUM_ELEMENTS-1:0] bank_update;
  logic [NUM_ELEMENTS-1:0] wd_trip;
  logic [NUM_ELEMENTS-1:0] ref_clear_d;

  nsd_ctrl_bank #(
      .NUM_ELEMENTS(NUM_ELEMENTS)
  ) u_ctrl_bank (
      .cfg                 (cfg),
      .solver_result       (solver_result),
      .seq_ctrl_enable     (seq_ctrl_enable),
      .seq_ctrl_ident_start(seq_ctrl_ident_start),
      .seq_ctrl_abandon    (seq_ctrl_abandon),
      .delta               (delta),
      .centre_low_i        (centre_low_i),
      .centre_high_i       (centre_high_i),
      .centre_low_q        (centre_low_q),
      .centre_high_q       (centre_high_q),
      .mu_adapt            (mu_adapt),
      .mu_track            (mu_track),
      .dac_pending         (dac_pending),
      .centre_wait         (centre_wait),
      .centre_done         (centre_done),
      .job_apply           (job_apply),
      .job_ok              (job_ok),
      .in_ident_a          (in_ident_a),
      .in_holdoff_a        (in_holdoff_a),
      .in_elem_a           (in_elem_a),
      .ident_minus         (ident_minus),
      .ident_point_done    (ident_point_done),
      .ident_sum_re        (ident_sum_re),
      .ident_sum_im        (ident_sum_im),
      .centre_sum_re       (centre_sum_re),
      .centre_sum_im       (centre_sum_im),
      .ident_col_re        (ident_col_re),
      .ident_col_im        (ident_col_im),
      .move_write          (move_write),
      .upd_centre_q        (upd_centre_q),
      .upd_elem_q          (upd_elem_q),
      .upd_track_q         (upd_track_q),
      .move_code_i         (move_code_i),
      .move_code_q         (move_code_q),
      .move_res_i          (move_res_i),
      .move_res_q          (move_res_q),
      .err_i_m1            (err_i_m1),
      .err_q_m1            (err_q_m1),
      .filt_i_m1           (filt_i_m1),
      .filt_q_m1           (filt_q_m1),
      .fm_i_m1             (fm_i_m1),
      .fm_q_m1             (fm_q_m1),
      .metric_m1           (metric_m1),
      .fmetric_m1          (fmetric_m1),
      .held_i_m1           (held_i_m1),
      .held_q_m1           (held_q_m1),
      .good_m1             (good_m1),
      .settle_i_m1         (settle_i_m1),
      .settle_q_m1         (settle_q_m1),
      .last_i_m1           (move_dir_e'(last_i_m1)),
      .last_q_m1           (move_dir_e'(last_q_m1)),
      .still_i_m1          (still_i_m1),
      .still_q_m1          (still_q_m1),
      .wd_good_run         (wd_good_run),
      .wd_run              (wd_run),
      .wd_growth_run       (wd_growth_run),
      .wd_bound_run_i      (wd_bound_run_i),
      .wd_bound_run_q      (wd_bound_run_q),
      .wd_cause            (wd_cause),
      .wd_adapt_count      (wd_adapt_count),
      .wd_trip_count       (wd_trip_count),
      .wd_converge         (wd_converge),
      .wd_save             (wd_save),
      .wd_trip_any         (wd_trip_any),
      .wd_park             (wd_park),
      .bank_q              (bank_q),
      .bank_d              (bank_d),
      .bank_we             (bank_we),
      .bank_force          (bank_force),
      .bank_restore_set    (bank_restore_set),
      .bank_restore_clear  (bank_restore_clear),
      .bank_centre_set     (bank_centre_set),
      .done_d              (done_d),
      .fail_d              (fail_d),
      .converge_d          (converge_d),
      .rollback_d          (rollback_d),
      .park_d              (park_d),
      .bank_update         (bank_update),
      .wd_trip             (wd_trip),
      .ref_clear_d         (ref_clear_d)
  );

  for (genvar e = 0; e < NUM_ELEMENTS; e++) begin : g_bank
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_q[e]            <= '0;
        bank_q[e].code_i     <= CODE_MID;
        bank_q[e].code_q     <= CODE_MID;
        bank_q[e].centre_i   <= CODE_MID;
        bank_q[e].centre_q   <= CODE_MID;
        bank_q[e].ident_step <= IDENT_IDLE;
        bank_q[e].good_i     <= CODE_MID;
        bank_q[e].good_q     <= CODE_MID;
      end else if (bank_we[e]) begin
        bank_q[e] <= bank_d[e];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pulses, events and bank status
  // ---------------------------------------------------------------------------
  nsd_ctrl_status #(
      .NUM_ELEMENTS(NUM_ELEMENTS)
  ) u_ctrl_status (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .bank_status_q         (bank_q),
      .dac_status_pending    (dac_pending),
      .dac_status_centre_wait(centre_wait),
      .dac_status_load       (dac_fire),
      .bank_status_done      (done_d),
      .bank_status_fail      (fail_d),
      .bank_status_converge  (converge_d),
      .bank_status_rollback  (rollback_d),
      .bank_status_park      (park_d),
      .bank_status_update    (bank_update),
      .bank_status_trip      (wd_trip),
      .bank_status_ref_clear (ref_clear_d),
      .in_status_stale       (in_stale_a),
      .in_status_elem        (in_elem_a),
      .move_status_write     (move_write && !upd_centre_q),
      .upd_status_elem       (upd_elem_q),
      .ctrl_seq_ident_done   (ctrl_seq_ident_done),
      .ctrl_seq_ident_fail   (ctrl_seq_ident_fail),
      .ctrl_seq_converge     (ctrl_seq_converge),
      .ctrl_seq_rollback     (ctrl_seq_rollback),
      .ctrl_seq_park         (ctrl_seq_park),
      .ctrl_solver_ref_clear (ctrl_solver_ref_clear),
      .ctrl_bank_status      (ctrl_bank_status),
      .ctrl_event            (ctrl_event)
  );

  assign ctrl_seq_busy = in_valid_a || upd_busy_q;

endmodule
