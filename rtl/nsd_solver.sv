// =============================================================================
// nsd_solver.sv
// Window solve for r3 and rho squared, Jacobian inversion
// =============================================================================

module nsd_solver
  import nsd_pkg::*;
  import nsd_solver_pkg::*;
#(
    parameter int NUM_ELEMENTS = 1
) (
    input logic clk,
    input logic rst_n,
    // Every unit takes the whole configuration and reads only its own fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // The join needs the sequence number, accept and block_step only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  verdict_t  qual_verdict,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      corr_snap_valid,
    input  snapshot_t corr_snap,
    output logic      solver_corr_release,

    input  jac_req_t ctrl_jac_req,
    output logic     solver_jac_ready,

    output result_t solver_result,
    output logic    solver_busy,

    input  logic [NUM_ELEMENTS-1:0]             ctrl_solver_ref_clear,
    output logic [NUM_ELEMENTS-1:0][RHO2_W-1:0] solver_resid_ref,
    output logic [NUM_ELEMENTS-1:0]             solver_ref_valid
);

  state_e               state_q;
  pass_e                pass_q;
  group_e               group_q;
  div_e                 div_kind_q;
  logic   [INDEX_W-1:0] index_q;
  logic                 issue_done_q;
  logic                 group_shift;

  assign group_shift = (state_q == ST_GROUP_SHIFT);

  // ---------------------------------------------------------------------------
  // Verdict and snapshot join
  // ---------------------------------------------------------------------------
  logic solver_idle;
  logic snap_in_use;
  logic start_window;
  logic start_job;
  logic accept_pending;
  logic pending_block_step;

  assign solver_idle = (state_q == ST_IDLE);
  assign snap_in_use = (state_q == ST_W_LENGTH) || (state_q == ST_W_EXPONENT) ||
                       (state_q == ST_W_MANTISSA);

  nsd_solver_join u_join (
      .clk                (clk),
      .rst_n              (rst_n),
      .verdict_valid      (qual_verdict.valid),
      .verdict_accept     (qual_verdict.accept),
      .verdict_block_step (qual_verdict.block_step),
      .verdict_seq        (qual_verdict.tag.seq),
      .snap_valid         (corr_snap_valid),
      .snap_seq           (corr_snap.tag.seq),
      .snap_in_use        (snap_in_use),
      .snap_done          (state_q == ST_W_MANTISSA),
      .solver_idle        (solver_idle),
      .job_valid          (ctrl_jac_req.valid),
      .join_start_window  (start_window),
      .join_start_job     (start_job),
      .join_release       (solver_corr_release),
      .join_accept_pending(accept_pending),
      .join_block_step    (pending_block_step)
  );

  assign solver_jac_ready = start_job;
  assign solver_busy      = !solver_idle || accept_pending;

  // ---------------------------------------------------------------------------
  // Window sum normalization
  // ---------------------------------------------------------------------------
  logic signed [MANT_W-1:0] norm_a;
  logic signed [MANT_W-1:0] norm_b_re;
  logic signed [MANT_W-1:0] norm_b_im;
  logic signed [MANT_W-1:0] norm_c;
  logic signed [MANT_W-1:0] norm_c1_re;
  logic signed [MANT_W-1:0] norm_c1_im;
  logic signed [MANT_W-1:0] norm_c2_re;
  logic signed [MANT_W-1:0] norm_c2_im;
  logic signed [MANT_W-1:0] norm_py;
  logic signed [MANT_W-1:0] norm_a_low;
  logic signed [MANT_W-1:0] norm_b_re_low;
  logic signed [MANT_W-1:0] norm_b_im_low;
  logic signed [MANT_W-1:0] norm_c1_re_low;
  logic signed [MANT_W-1:0] norm_c1_im_low;
  logic signed [MANT_W-1:0] norm_c2_re_low;
  logic signed [MANT_W-1:0] norm_c2_im_low;
  logic signed [ EXP_W-1:0] column_shift;
  logic signed [ EXP_W-1:0] gram_exp;
  logic signed [ EXP_W-1:0] cross_exp;
  logic signed [ EXP_W-1:0] py_exp;
  logic                     gram_zero;

  nsd_solver_norm u_norm (
      .clk              (clk),
      .length_en        (state_q == ST_W_LENGTH),
      .exponent_en      (state_q == ST_W_EXPONENT),
      .corr_snap        (corr_snap),
      .norm_a           (norm_a),
      .norm_b_re        (norm_b_re),
      .norm_b_im        (norm_b_im),
      .norm_c           (norm_c),
      .norm_c1_re       (norm_c1_re),
      .norm_c1_im       (norm_c1_im),
      .norm_c2_re       (norm_c2_re),
      .norm_c2_im       (norm_c2_im),
      .norm_py          (norm_py),
      .norm_a_low       (norm_a_low),
      .norm_b_re_low    (norm_b_re_low),
      .norm_b_im_low    (norm_b_im_low),
      .norm_c1_re_low   (norm_c1_re_low),
      .norm_c1_im_low   (norm_c1_im_low),
      .norm_c2_re_low   (norm_c2_re_low),
      .norm_c2_im_low   (norm_c2_im_low),
      .norm_column_shift(column_shift),
      .norm_gram_exp    (gram_exp),
      .norm_cross_exp   (cross_exp),
      .norm_py_exp      (py_exp),
      .norm_gram_zero   (gram_zero)
  );

  // ---------------------------------------------------------------------------
  // Operands and products
  // ---------------------------------------------------------------------------
  micro_op_t                current_op;
  logic signed [MANT_W-1:0] operand_a;
  logic signed [MANT_W-1:0] operand_b;
  logic                     pass_finished;
  sum_t        [  SUMS-1:0] sums;
  logic signed [ NUM_W-1:0] num_wide_re;
  logic signed [ NUM_W-1:0] num_wide_im;
  logic signed [MANT_W-1:0] group_out     [4];
  logic signed [MANT_W-1:0] jac_j00;
  logic signed [MANT_W-1:0] jac_j01;
  logic signed [MANT_W-1:0] jac_j10;
  logic signed [MANT_W-1:0] jac_j11;
  logic        [MANT_W-1:0] det_mantissa;
  logic        [MANT_W-1:0] quotient;

  nsd_solver_program u_program (
      .pass    (pass_q),
      .index   (index_q),
      .micro_op(current_op)
  );

  nsd_solver_operands u_operands (
      .clk           (clk),
      .sample_cfg    (start_window || start_job),
      .cfg_det_tau   (cfg.det_tau),
      .cfg_resid_max (cfg.resid_max),
      .cfg_jac_tau   (cfg.jac_tau),
      .load_window   (state_q == ST_W_MANTISSA),
      .norm_a        (norm_a),
      .norm_b_re     (norm_b_re),
      .norm_b_im     (norm_b_im),
      .norm_c        (norm_c),
      .norm_c1_re    (norm_c1_re),
      .norm_c1_im    (norm_c1_im),
      .norm_c2_re    (norm_c2_re),
      .norm_c2_im    (norm_c2_im),
      .norm_py       (norm_py),
      .norm_a_low    (norm_a_low),
      .norm_b_re_low (norm_b_re_low),
      .norm_b_im_low (norm_b_im_low),
      .norm_c1_re_low(norm_c1_re_low),
      .norm_c1_im_low(norm_c1_im_low),
      .norm_c2_re_low(norm_c2_re_low),
      .norm_c2_im_low(norm_c2_im_low),
      .load_job      (start_job),
      .job_jac       (ctrl_jac_req.jac),
      .load_jac      (group_shift && (group_q == GROUP_JAC)),
      .load_det      (group_shift && ((group_q == GROUP_DET) || (group_q == GROUP_JAC_DET))),
      .load_num_den  (group_shift && (group_q == GROUP_NUM_DEN)),
      .load_num_alone(group_shift && (group_q == GROUP_NUM_ALONE)),
      .group_out0    (group_out[0]),
      .group_out1    (group_out[1]),
      .group_out2    (group_out[2]),
      .group_out3    (group_out[3]),
      .load_recip    ((state_q == ST_DIV_FINISH) && (div_kind_q == DIV_RECIP)),
      .recip_negative(sums[SUM_DET] < 0),
      .recip         (quotient),
      .sum_ac        (MANT_W'(sums[SUM_AC])),
      .sum_dp        (MANT_W'(sums[SUM_DP])),
      .select_a      (current_op.a),
      .select_b      (current_op.b),
      .operand_a     (operand_a),
      .operand_b     (operand_b),
      .operands_j00  (jac_j00),
      .operands_j01  (jac_j01),
      .operands_j10  (jac_j10),
      .operands_j11  (jac_j11),
      .operands_det  (det_mantissa)
  );

  nsd_solver_accumulate u_accumulate (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue        ((state_q == ST_PASS) && !issue_done_q && current_op.issue),
      .operand_a    (operand_a),
      .operand_b    (operand_b),
      .issue_tag    (current_op.tag),
      .pass_finished(pass_finished),
      .sums         (sums),
      .num_wide_re  (num_wide_re),
      .num_wide_im  (num_wide_im)
  );

  // ---------------------------------------------------------------------------
  // Group normalizer
  // ---------------------------------------------------------------------------
  // The denominator joins the wide numerator 23 bits up, where the numerator's
  // extra fraction bits sit.
  logic signed [NUM_W-1:0] group_in  [4];
  logic signed [EXP_W-1:0] group_top;
  logic signed [EXP_W-1:0] group_exp;

  always_comb begin
    group_in[0] = widen_sum(sums[SUM_NUM_RE]);
    group_in[1] = widen_sum(sums[SUM_NUM_IM]);
    group_in[2] = widen_sum(sums[SUM_DEN_RE]);
    group_in[3] = widen_sum(sums[SUM_DEN_IM]);
    group_top   = EXP_W'(MANT_TOP);
    case (group_q)
      GROUP_DET: begin
        group_in[0] = widen_sum(sums[SUM_DET]);
        group_in[1] = '0;
        group_in[2] = '0;
        group_in[3] = '0;
      end
      GROUP_NUM_DEN: begin
        group_in[0] = num_wide_re;
        group_in[1] = num_wide_im;
        group_in[2] = widen_sum(sums[SUM_DEN_RE]) <<< LOW_W;
        group_in[3] = widen_sum(sums[SUM_DEN_IM]) <<< LOW_W;
      end
      GROUP_NUM_ALONE: begin
        group_in[0] = num_wide_re;
        group_in[1] = num_wide_im;
        group_in[2] = '0;
        group_in[3] = '0;
      end
      GROUP_JAC: begin
        group_in[0] = NUM_W'(jac_j00);
        group_in[1] = NUM_W'(jac_j01);
        group_in[2] = NUM_W'(jac_j10);
        group_in[3] = NUM_W'(jac_j11);
        group_top   = EXP_W'(JAC_TOP);
      end
      GROUP_JAC_DET: begin
        group_in[0] = signed'(NUM_W'(sum_magnitude(sums[SUM_DET])));
        group_in[1] = '0;
        group_in[2] = '0;
        group_in[3] = '0;
      end
      GROUP_KINV: group_top = EXP_W'(K_TOP);
      default: ;
    endcase
  end

  nsd_solver_group u_group (
      .clk      (clk),
      .length_en(state_q == ST_GROUP_LENGTH),
      .top      (group_top),
      .in0      (group_in[0]),
      .in1      (group_in[1]),
      .in2      (group_in[2]),
      .in3      (group_in[3]),
      .out0     (group_out[0]),
      .out1     (group_out[1]),
      .out2     (group_out[2]),
      .out3     (group_out[3]),
      .group_exp(group_exp)
  );

  // ---------------------------------------------------------------------------
  // Exponents
  // ---------------------------------------------------------------------------
  logic signed [EXP_W-1:0] det_exp_q;
  logic signed [EXP_W-1:0] num_den_exp_q;
  logic signed [EXP_W-1:0] num_alone_exp_q;
  logic signed [EXP_W-1:0] jac_exp_q;
  logic signed [EXP_W-1:0] jac_det_exp_q;
  logic signed [EXP_W-1:0] kinv_shift_q;
  logic signed [EXP_W-1:0] fit_exp_q;
  logic signed [EXP_W-1:0] fit_exp;
  logic signed [EXP_W-1:0] r3_exp;
  logic signed [EXP_W-1:0] kinv_exp;
  win_tag_t                tag_q;
  logic                    jacobian_q;

  assign fit_exp = gram_exp + det_exp_q + py_exp - (cross_exp <<< 1) - num_den_exp_q +
                   EXP_W'(LOW_W);
  assign r3_exp = column_shift + signed'(EXP_W'(tag_q.phi_shift)) + num_alone_exp_q - num_den_exp_q;
  assign kinv_exp = kinv_shift_q - EXP_W'(KINV_BIAS) - jac_det_exp_q - jac_exp_q;

  always_ff @(posedge clk) begin
    if (group_shift) begin
      case (group_q)
        GROUP_DET:       det_exp_q <= group_exp;
        GROUP_NUM_DEN:   num_den_exp_q <= group_exp;
        GROUP_NUM_ALONE: num_alone_exp_q <= group_exp;
        GROUP_JAC:       jac_exp_q <= group_exp;
        GROUP_JAC_DET:   jac_det_exp_q <= group_exp;
        GROUP_KINV:      kinv_shift_q <= group_exp;
        default:         ;
      endcase
    end
    if (state_q == ST_W_TEST) begin
      fit_exp_q <= fit_exp;
    end
  end

  // ---------------------------------------------------------------------------
  // Poor-fit and range tests
  // ---------------------------------------------------------------------------
  logic fit_none;
  logic poor_fit;
  logic out_of_range;

  nsd_solver_fit u_fit (
      .clk         (clk),
      .test_en     (state_q == ST_W_TEST),
      .fit_q       (sums[SUM_Q]),
      .fit_lm      (unsigned'(sums[SUM_LM][SUM_W-2:0])),
      .fit_exp     (fit_exp),
      .p_re        (sums[SUM_P_RE]),
      .p_im        (sums[SUM_P_IM]),
      .den_power   (unsigned'(sums[SUM_DD][SUM_W-2:0])),
      .r3_exp      (r3_exp),
      .fit_none    (fit_none),
      .poor_fit    (poor_fit),
      .out_of_range(out_of_range)
  );

  // ---------------------------------------------------------------------------
  // Poor-fit reference
  // ---------------------------------------------------------------------------
  logic                          ref_valid;
  logic        [REF_LIMIT_W-1:0] ref_limit;
  logic                          ref_reseed_due;
  logic                          ref_valid_q;
  logic        [REF_LIMIT_W-1:0] ref_limit_q;
  logic                          reseed_due_q;
  logic                          block_step_q;
  logic        [            2:0] filter_log2_q;
  logic        [            7:0] reseed_count_q;
  res_status_e                   status_q;
  logic        [     RHO2_W-1:0] resid_q;

  nsd_solver_reference #(
      .NUM_ELEMENTS(NUM_ELEMENTS)
  ) u_reference (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctrl_solver_ref_clear(ctrl_solver_ref_clear),
      .solve_start          (start_window),
      .solve_elem           (corr_snap.tag.elem),
      .solve_gain_log2      (cfg.resid_ref_gain_log2),
      .solve_reseed         (cfg.poor_fit_reseed),
      .start_valid          (ref_valid),
      .start_limit          (ref_limit),
      .start_reseed_due     (ref_reseed_due),
      .result_write         ((state_q == ST_RESULT) && !jacobian_q),
      .result_status        (status_q),
      .result_resid         (resid_q),
      .result_filter_log2   (filter_log2_q),
      .result_reseed        (reseed_count_q),
      .solver_resid_ref     (solver_resid_ref),
      .solver_ref_valid     (solver_ref_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid_q    <= 1'b0;
      ref_limit_q    <= '0;
      reseed_due_q   <= 1'b0;
      block_step_q   <= 1'b0;
      filter_log2_q  <= '0;
      reseed_count_q <= '0;
    end else if (start_window) begin
      ref_valid_q    <= ref_valid;
      ref_limit_q    <= ref_limit;
      reseed_due_q   <= ref_reseed_due;
      block_step_q   <= pending_block_step;
      filter_log2_q  <= cfg.resid_ref_log2;
      reseed_count_q <= cfg.poor_fit_reseed;
    end
  end

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  localparam logic [MANT_W-1:0] FRAC_ONE = 24'h010000;
  localparam logic [MANT_W-1:0] FRAC_LAST = 24'h00ffff;

  logic                     singular;
  logic                     jac_ill;
  logic                     kinv_exp_bad;
  res_status_e              judged_status;
  logic        [RHO2_W-1:0] resid_value;
  logic                     resid_poor;
  res_status_e              resid_status;

  assign singular = (sums[SUM_DET] <= 0) || (sums[SUM_DET] < sums[SUM_TAC]);
  assign jac_ill = (sums[SUM_DET] == 0) || (sum_magnitude(
      sums[SUM_DET]
  ) < unsigned'(sums[SUM_TAC]));
  assign kinv_exp_bad = (kinv_exp < -EXP_W'(32)) || (kinv_exp > EXP_W'(31));

  always_comb begin
    judged_status = RES_OK;
    if (out_of_range) begin
      judged_status = RES_RANGE;
    end else if (block_step_q) begin
      judged_status = RES_BLOCK_STEP;
    end else if (poor_fit) begin
      judged_status = RES_RESIDUAL;
    end
  end

  // The reference test needs the 16-bit residual, so it is made as the
  // residual quotient finishes and before any r3 quotient starts.
  always_comb begin
    if (quotient > FRAC_ONE) begin
      resid_value = '0;
    end else if (quotient == '0) begin
      resid_value = RHO2_W'(FRAC_LAST);
    end else begin
      resid_value = RHO2_W'(FRAC_ONE - quotient);
    end
  end

  assign resid_poor   = ref_valid_q && (REF_LIMIT_W'(resid_value) > ref_limit_q);
  assign resid_status = ((status_q == RES_OK) && resid_poor) ? RES_RESIDUAL : status_q;

  // ---------------------------------------------------------------------------
  // Quotients
  // ---------------------------------------------------------------------------
  logic        [ SUM_W-1:0] div_numer;
  logic signed [ EXP_W-1:0] div_shift;
  logic        [MANT_W-1:0] div_denom;
  logic                     div_done;

  always_comb begin
    div_numer = '0;
    div_shift = '0;
    div_denom = '0;
    case (div_kind_q)
      DIV_RHO2: begin
        div_numer = unsigned'(sums[SUM_N1]);
        div_shift = EXP_W'(16) + (cross_exp <<< 1) - gram_exp - py_exp;
        div_denom = MANT_W'(unsigned'(sums[SUM_APY]));
      end
      DIV_RESID: begin
        div_numer = fit_none ? '0 : unsigned'(sums[SUM_Q]);
        div_shift = EXP_W'(16) - fit_exp_q;
        div_denom = MANT_W'(unsigned'(sums[SUM_DP]));
      end
      DIV_R3_RE: begin
        div_numer = sum_magnitude(sums[SUM_P_RE]);
        div_shift = EXP_W'(26) + r3_exp;
        div_denom = MANT_W'(unsigned'(sums[SUM_DD]));
      end
      DIV_R3_IM: begin
        div_numer = sum_magnitude(sums[SUM_P_IM]);
        div_shift = EXP_W'(26) + r3_exp;
        div_denom = MANT_W'(unsigned'(sums[SUM_DD]));
      end
      DIV_RECIP: begin
        div_numer = SUM_W'(unsigned'(1));
        div_shift = EXP_W'(RECIP_EXP);
        div_denom = det_mantissa;
      end
      default: ;
    endcase
  end

  nsd_solver_divide u_divide (
      .clk            (clk),
      .rst_n          (rst_n),
      .prepare        (state_q == ST_DIV_PREPARE),
      .check          (state_q == ST_DIV_CHECK),
      .fraction       ((div_kind_q == DIV_RHO2) || (div_kind_q == DIV_RESID)),
      .numer          (div_numer),
      .shift          (div_shift),
      .denom          (div_denom),
      .divide_done    (div_done),
      .divide_quotient(quotient)
  );

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  nsd_solver_control u_control (
      .clk          (clk),
      .rst_n        (rst_n),
      .start_window (start_window),
      .start_job    (start_job),
      .gram_zero    (gram_zero),
      .op_last      (current_op.tag.last),
      .pass_finished(pass_finished),
      .singular     (singular),
      .jac_ill      (jac_ill),
      .div_done     (div_done),
      .solved       (resid_status == RES_OK),
      .state        (state_q),
      .pass         (pass_q),
      .group        (group_q),
      .div_kind     (div_kind_q),
      .index        (index_q),
      .issue_done   (issue_done_q)
  );

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  localparam logic [MANT_W:0] R3_MAX = 25'h07fffff;

  logic signed [  R3_W-1:0] r3_re_q;
  logic signed [  R3_W-1:0] r3_im_q;
  logic        [RHO2_W-1:0] rho2_q;
  kmat_t                    kinv_q;
  logic        [  MANT_W:0] rounded;
  logic signed [  R3_W-1:0] r3_value;

  assign rounded  = ({1'b0, quotient} + (MANT_W + 1)'(unsigned'(1))) >> 1;
  assign r3_value = (rounded > R3_MAX) ? signed'(R3_W'(R3_MAX)) : signed'(R3_W'(rounded));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q   <= RES_OK;
      tag_q      <= '0;
      jacobian_q <= 1'b0;
      r3_re_q    <= '0;
      r3_im_q    <= '0;
      rho2_q     <= '0;
      resid_q    <= '0;
      kinv_q     <= '0;
    end else begin
      if (start_window || start_job) begin
        status_q <= start_job ? RES_JAC_OK : RES_OK;
        tag_q <= start_job ?
        '{seq: '0, elem: ctrl_jac_req.elem, log2n: '0, phi_shift: '0}
        : corr_snap.tag;
        jacobian_q <= start_job;
        r3_re_q <= '0;
        r3_im_q <= '0;
        rho2_q <= '0;
        resid_q <= '0;
        kinv_q <= '0;
      end

      if (((state_q == ST_W_MANTISSA) && gram_zero) || ((state_q == ST_W_DET_TEST) && singular)) begin
        status_q <= RES_SINGULAR;
      end
      if (state_q == ST_W_JUDGE) begin
        status_q <= judged_status;
      end
      if ((state_q == ST_DIV_FINISH) && (div_kind_q == DIV_RESID)) begin
        status_q <= resid_status;
      end
      if (((state_q == ST_J_TEST) && jac_ill) || ((state_q == ST_J_EXPONENT) && kinv_exp_bad)) begin
        status_q <= RES_JAC_ILL;
      end

      if (state_q == ST_DIV_FINISH) begin
        case (div_kind_q)
          DIV_RHO2:  rho2_q <= (quotient > FRAC_LAST) ? RHO2_W'(FRAC_LAST) : RHO2_W'(quotient);
          DIV_RESID: resid_q <= resid_value;
          DIV_R3_RE: r3_re_q <= sums[SUM_P_RE][SUM_W-1] ? -r3_value : r3_value;
          DIV_R3_IM: r3_im_q <= sums[SUM_P_IM][SUM_W-1] ? -r3_value : r3_value;
          DIV_RECIP: ;
          default:   ;
        endcase
      end

      if ((state_q == ST_GROUP_SHIFT) && (group_q == GROUP_KINV)) begin
        kinv_q.k00 <= K_W'(group_out[0]);
        kinv_q.k01 <= K_W'(group_out[1]);
        kinv_q.k10 <= K_W'(group_out[2]);
        kinv_q.k11 <= K_W'(group_out[3]);
      end
      if (state_q == ST_J_EXPONENT) begin
        if (kinv_exp_bad) begin
          kinv_q <= '0;
        end else begin
          kinv_q.k_exp <= K_EXP_W'(kinv_exp);
        end
      end
    end
  end

  always_comb begin
    solver_result          = '0;
    solver_result.valid    = (state_q == ST_RESULT);
    solver_result.jacobian = jacobian_q;
    solver_result.seeding  = !jacobian_q && !ref_valid_q;
    solver_result.reseed   = !jacobian_q && reseed_due_q && (status_q == RES_RESIDUAL);
    solver_result.status   = status_q;
    solver_result.tag      = tag_q;
    solver_result.r3_re    = r3_re_q;
    solver_result.r3_im    = r3_im_q;
    solver_result.rho2     = rho2_q;
    solver_result.resid    = resid_q;
    solver_result.kinv     = kinv_q;
  end

endmodule
