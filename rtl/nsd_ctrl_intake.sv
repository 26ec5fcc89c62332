// =============================================================================
// nsd_ctrl_intake.sv
// Result intake and identification sums of the controller
// =============================================================================

module nsd_ctrl_intake
  import nsd_pkg::*;
  import nsd_ctrl_pkg::*;
#(
    parameter int NUM_ELEMENTS = 1
) (
    input logic                       clk,
    input logic                       rst_n,
    // Every unit takes the whole configuration and the whole result, and reads
    // only the fields it needs.
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t                       cfg,
    input result_t                    solver_result,
    input bank_t   [NUM_ELEMENTS-1:0] bank_intake_q,
    /* verilator lint_on UNUSEDSIGNAL */

    input mode_e [NUM_ELEMENTS-1:0] seq_ctrl_mode,
    input logic  [      ELEM_W-1:0] seq_ctrl_obs_elem,
    input logic                     seq_ctrl_obs_settled,
    input logic  [NUM_ELEMENTS-1:0] dac_intake_stale,
    input logic                     upd_intake_busy,

    input logic [2:0] ctrl_intake_delta_log2,

    output logic [NUM_ELEMENTS-1:0] intake_ident,
    output logic [NUM_ELEMENTS-1:0] intake_update,

    output logic                     in_valid_a,
    output logic                     in_update_a,
    output logic                     in_holdoff_a,
    output logic                     in_stale_a,
    output logic        [ELEM_W-1:0] in_elem_a,
    output logic                     in_track_a,
    output logic        [KEFF_W-1:0] in_keff_a,
    output logic        [KEFF_W-1:0] in_floor_shift_a,
    output logic signed [  R3_W-1:0] in_r3_re_a,
    output logic signed [  R3_W-1:0] in_r3_im_a,

    output kmat_t                   in_kinv_a,
    output logic signed [RES_W-1:0] in_res_i_a,
    output logic signed [RES_W-1:0] in_res_q_a,
    output logic signed [ERR_W-1:0] in_filt_i_a,
    output logic signed [ERR_W-1:0] in_filt_q_a,
    output logic                    in_filt_load_a,
    output logic        [      2:0] in_mu_log2_a,

    output logic                     ident_minus,
    output logic                     ident_point_done,
    output logic signed [ SUM_W-1:0] ident_sum_re,
    output logic signed [ SUM_W-1:0] ident_sum_im,
    output logic signed [CSUM_W-1:0] centre_sum_re,
    output logic signed [CSUM_W-1:0] centre_sum_im,
    output logic signed [ JAC_W-1:0] ident_col_re,
    output logic signed [ JAC_W-1:0] ident_col_im
);

  function automatic logic signed [JAC_W-1:0] jac_column(input logic signed [SUM_W-1:0] sum,
                                                         input logic signed [SHIFT_W-1:0] shift);
    logic signed [SUM_W+3:0] wide;
    if (shift >= 0) begin
      wide = (SUM_W + 4)'(sum) <<< shift;
    end else begin
      wide = ((SUM_W + 4)'(sum) + ((SUM_W + 4)'(1) <<< (-shift - 1))) >>> (-shift);
    end
    if (wide > (SUM_W + 4)'((2 ** (JAC_W - 1)) - 1)) begin
      return $signed({1'b0, {(JAC_W - 1) {1'b1}}});
    end else if (wide < -(SUM_W + 4)'(2 ** (JAC_W - 1))) begin
      return $signed({1'b1, {(JAC_W - 1) {1'b0}}});
    end
    return JAC_W'(wide);
  endfunction

  // ---------------------------------------------------------------------------
  // Intake decisions
  // ---------------------------------------------------------------------------
  logic [NUM_ELEMENTS-1:0] intake_holdoff;
  logic [NUM_ELEMENTS-1:0] intake_stale;
  logic [NUM_ELEMENTS-1:0] intake_track;
  logic                    window_result;
  logic                    bank_rule;

  assign window_result = solver_result.valid && !solver_result.jacobian;
  assign bank_rule     = solver_result.tag.elem == seq_ctrl_obs_elem && seq_ctrl_obs_settled;

  // A seeding result never becomes an update. It is not counted as stale
  // either, because the solver reports it by its own flag.
  always_comb begin
    for (int e = 0; e < NUM_ELEMENTS; e++) begin
      logic hit;
      logic solved;
      logic measuring;
      logic adapting;

      hit    = window_result && bank_rule && solver_result.tag.elem == ELEM_W'(unsigned'(e));
      solved = hit && solver_result.status == RES_OK;
      measuring = seq_ctrl_mode[e] == MODE_IDENTIFY
               && bank_intake_q[e].ident_step inside {IDENT_PLUS_I, IDENT_MINUS_I,
                                                      IDENT_PLUS_Q, IDENT_MINUS_Q};
      adapting  = (seq_ctrl_mode[e] == MODE_ADAPT || seq_ctrl_mode[e] == MODE_TRACK)
               && bank_intake_q[e].ident_step == IDENT_IDLE && !solver_result.seeding;

      intake_ident[e] = solved && measuring && !dac_intake_stale[e];
      intake_update[e] = solved && adapting && !dac_intake_stale[e] && !upd_intake_busy;
      intake_holdoff[e] = hit && bank_intake_q[e].ident_step == IDENT_HOLDOFF;
      intake_stale[e] = solved && (measuring || adapting) && !intake_ident[e] && !intake_update[e];
      intake_track[e] = intake_update[e] && seq_ctrl_mode[e] == MODE_TRACK;
    end
  end

  // ---------------------------------------------------------------------------
  // Registered result
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_a   <= 1'b0;
      in_update_a  <= 1'b0;
      in_holdoff_a <= 1'b0;
      in_stale_a   <= 1'b0;
    end else begin
      in_valid_a   <= solver_result.valid;
      in_update_a  <= |intake_update;
      in_holdoff_a <= |intake_holdoff;
      in_stale_a   <= |intake_stale;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_elem_a        <= '0;
      in_track_a       <= 1'b0;
      in_keff_a        <= '0;
      in_floor_shift_a <= '0;
      in_r3_re_a       <= '0;
      in_r3_im_a       <= '0;
    end else if (window_result) begin
      in_elem_a        <= solver_result.tag.elem;
      in_track_a       <= |intake_track;
      in_keff_a        <= filter_exponent(cfg.conv_filt_log2, solver_result.tag.log2n);
      in_floor_shift_a <= floor_shift(cfg.conv_filt_log2, solver_result.tag.log2n);
      in_r3_re_a       <= solver_result.r3_re;
      in_r3_im_a       <= solver_result.r3_im;
    end
  end

  // ---------------------------------------------------------------------------
  // Bank fields of the result element
  // ---------------------------------------------------------------------------
  ident_step_e                 in_step_a;
  logic        [COUNTER_W-1:0] in_count_a;
  logic        [          2:0] in_avg_log2_a;
  logic signed [    SUM_W-1:0] in_sum_re_a;
  logic signed [    SUM_W-1:0] in_sum_im_a;
  logic signed [   CSUM_W-1:0] in_csum_re_a;
  logic signed [   CSUM_W-1:0] in_csum_im_a;

  always_comb begin
    in_step_a      = bank_intake_q[0].ident_step;
    in_count_a     = bank_intake_q[0].ident_count;
    in_avg_log2_a  = bank_intake_q[0].ident_avg_log2;
    in_sum_re_a    = bank_intake_q[0].ident_sum_re;
    in_sum_im_a    = bank_intake_q[0].ident_sum_im;
    in_csum_re_a   = bank_intake_q[0].centre_sum_re;
    in_csum_im_a   = bank_intake_q[0].centre_sum_im;
    in_kinv_a      = bank_intake_q[0].kinv;
    in_res_i_a     = bank_intake_q[0].res_i;
    in_res_q_a     = bank_intake_q[0].res_q;
    in_filt_i_a    = bank_intake_q[0].filt_i;
    in_filt_q_a    = bank_intake_q[0].filt_q;
    in_filt_load_a = !bank_intake_q[0].adapt_ref_valid;
    in_mu_log2_a   = bank_intake_q[0].mu_log2;
    for (int e = 1; e < NUM_ELEMENTS; e++) begin
      if (in_elem_a == ELEM_W'(unsigned'(e))) begin
        in_step_a      = bank_intake_q[e].ident_step;
        in_count_a     = bank_intake_q[e].ident_count;
        in_avg_log2_a  = bank_intake_q[e].ident_avg_log2;
        in_sum_re_a    = bank_intake_q[e].ident_sum_re;
        in_sum_im_a    = bank_intake_q[e].ident_sum_im;
        in_csum_re_a   = bank_intake_q[e].centre_sum_re;
        in_csum_im_a   = bank_intake_q[e].centre_sum_im;
        in_kinv_a      = bank_intake_q[e].kinv;
        in_res_i_a     = bank_intake_q[e].res_i;
        in_res_q_a     = bank_intake_q[e].res_q;
        in_filt_i_a    = bank_intake_q[e].filt_i;
        in_filt_q_a    = bank_intake_q[e].filt_q;
        in_filt_load_a = !bank_intake_q[e].adapt_ref_valid;
        in_mu_log2_a   = bank_intake_q[e].mu_log2;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Identification sums and Jacobian column
  // ---------------------------------------------------------------------------
  logic        [COUNTER_W-1:0] point_last;
  logic signed [  SHIFT_W-1:0] jac_shift;

  always_comb begin
    point_last = (COUNTER_W'(1'b1) << in_avg_log2_a) - 1'b1;
    jac_shift = SHIFT_W'(JAC_SHIFT_BASE) - $signed(SHIFT_W'(ctrl_intake_delta_log2)) -
        $signed(SHIFT_W'(in_avg_log2_a));

    ident_minus      = in_step_a inside {IDENT_MINUS_I, IDENT_MINUS_Q};
    ident_point_done = in_count_a == point_last;

    if (ident_minus) begin
      ident_sum_re = in_sum_re_a - SUM_W'(in_r3_re_a);
      ident_sum_im = in_sum_im_a - SUM_W'(in_r3_im_a);
    end else begin
      ident_sum_re = in_sum_re_a + SUM_W'(in_r3_re_a);
      ident_sum_im = in_sum_im_a + SUM_W'(in_r3_im_a);
    end

    // Every point adds to the centre sums, plus and minus alike
    centre_sum_re = in_csum_re_a + CSUM_W'(in_r3_re_a);
    centre_sum_im = in_csum_im_a + CSUM_W'(in_r3_im_a);

    ident_col_re = jac_column(ident_sum_re, jac_shift);
    ident_col_im = jac_column(ident_sum_im, jac_shift);
  end

endmodule
