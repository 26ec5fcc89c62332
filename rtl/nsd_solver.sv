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

    // The join needs the sequence number and the accept flag only.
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

    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [NUM_ELEMENTS-1:0]              ctrl_solver_ref_clear,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [NUM_ELEMENTS-1:0][RHO2_W-1:0] solver_resid_ref,
    output logic [NUM_ELEMENTS-1:0]              solver_ref_valid
);

  assign solver_resid_ref = '0;
  assign solver_ref_valid = '0;

  typedef enum logic [4:0] {
    ST_IDLE         = 5'd0,
    ST_W_LENGTH     = 5'd1,
    ST_W_EXPONENT   = 5'd2,
    ST_W_MANTISSA   = 5'd3,
    ST_PASS         = 5'd4,
    ST_W_DET_TEST   = 5'd5,
    ST_GROUP_LENGTH = 5'd6,
    ST_GROUP_SHIFT  = 5'd7,
    ST_W_TEST       = 5'd8,
    ST_W_JUDGE      = 5'd9,
    ST_DIV_PREPARE  = 5'd10,
    ST_DIV_CHECK    = 5'd11,
    ST_DIV_WAIT     = 5'd12,
    ST_DIV_FINISH   = 5'd13,
    ST_J_TEST       = 5'd14,
    ST_J_EXPONENT   = 5'd15,
    ST_RESULT       = 5'd16
  } state_e;

  typedef enum logic [2:0] {
    GROUP_DET     = 3'd0,
    GROUP_NUM_DEN = 3'd1,
    GROUP_JAC     = 3'd2,
    GROUP_JAC_DET = 3'd3,
    GROUP_KINV    = 3'd4
  } group_e;

  state_e               state_q;
  pass_e                pass_q;
  group_e               group_q;
  div_e                 div_kind_q;
  logic   [INDEX_W-1:0] index_q;
  logic                 issue_done_q;

  // ---------------------------------------------------------------------------
  // Verdict and snapshot join
  // ---------------------------------------------------------------------------
  logic                 solver_idle;
  logic                 snap_in_use;
  logic                 start_window;
  logic                 start_job;
  logic                 accept_pending;

  assign solver_idle = (state_q == ST_IDLE);
  assign snap_in_use = (state_q == ST_W_LENGTH) || (state_q == ST_W_EXPONENT) ||
                       (state_q == ST_W_MANTISSA);

  nsd_solver_join u_join (
      .clk                (clk),
      .rst_n              (rst_n),
      .verdict_valid      (qual_verdict.valid),
      .verdict_accept     (qual_verdict.accept),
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
      .join_accept_pending(accept_pending)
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
  logic signed [ EXP_W-1:0] phi_shift;
  logic signed [ EXP_W-1:0] gram_exp;
  logic signed [ EXP_W-1:0] cross_exp;
  logic signed [ EXP_W-1:0] py_exp;
  logic                     gram_zero;

  nsd_solver_norm u_norm (
      .clk           (clk),
      .length_en     (state_q == ST_W_LENGTH),
      .exponent_en   (state_q == ST_W_EXPONENT),
      .corr_snap     (corr_snap),
      .norm_a        (norm_a),
      .norm_b_re     (norm_b_re),
      .norm_b_im     (norm_b_im),
      .norm_c        (norm_c),
      .norm_c1_re    (norm_c1_re),
      .norm_c1_im    (norm_c1_im),
      .norm_c2_re    (norm_c2_re),
      .norm_c2_im    (norm_c2_im),
      .norm_py       (norm_py),
      .norm_phi_shift(phi_shift),
      .norm_gram_exp (gram_exp),
      .norm_cross_exp(cross_exp),
      .norm_py_exp   (py_exp),
      .norm_gram_zero(gram_zero)
  );

  // ---------------------------------------------------------------------------
  // Mantissas and thresholds
  // ---------------------------------------------------------------------------
  // A, B and C hold j00, j01, j10 and j11 during a Jacobian job.
  logic signed [MANT_W-1:0] mant_a_q;
  logic signed [MANT_W-1:0] mant_b_re_q;
  logic signed [MANT_W-1:0] mant_b_im_q;
  logic signed [MANT_W-1:0] mant_c_q;
  logic signed [MANT_W-1:0] mant_c1_re_q;
  logic signed [MANT_W-1:0] mant_c1_im_q;
  logic signed [MANT_W-1:0] mant_c2_re_q;
  logic signed [MANT_W-1:0] mant_c2_im_q;
  logic signed [MANT_W-1:0] mant_py_q;
  logic signed [MANT_W-1:0] mant_det_q;
  logic signed [MANT_W-1:0] mant_num_re_q;
  logic signed [MANT_W-1:0] mant_num_im_q;
  logic signed [MANT_W-1:0] mant_den_re_q;
  logic signed [MANT_W-1:0] mant_den_im_q;
  logic signed [MANT_W-1:0] mant_recip_q;
  logic signed [MANT_W-1:0] mant_recip_neg_q;
  logic        [      15:0] det_tau_q;
  logic        [      15:0] resid_max_q;
  logic        [      15:0] jac_tau_q;

  logic signed [ SUM_W-1:0] sum_q            [SUMS];
  logic signed [MANT_W-1:0] group_out        [   4];
  logic        [MANT_W-1:0] quotient;

  always_ff @(posedge clk) begin
    if (start_window || start_job) begin
      det_tau_q   <= cfg.det_tau;
      resid_max_q <= cfg.resid_max;
      jac_tau_q   <= cfg.jac_tau;
    end

    if (state_q == ST_W_MANTISSA) begin
      mant_a_q     <= norm_a;
      mant_b_re_q  <= norm_b_re;
      mant_b_im_q  <= norm_b_im;
      mant_c_q     <= norm_c;
      mant_c1_re_q <= norm_c1_re;
      mant_c1_im_q <= norm_c1_im;
      mant_c2_re_q <= norm_c2_re;
      mant_c2_im_q <= norm_c2_im;
      mant_py_q    <= norm_py;
    end else if (start_job) begin
      mant_a_q    <= ctrl_jac_req.jac.j00;
      mant_b_re_q <= ctrl_jac_req.jac.j01;
      mant_b_im_q <= ctrl_jac_req.jac.j10;
      mant_c_q    <= ctrl_jac_req.jac.j11;
    end else if ((state_q == ST_GROUP_SHIFT) && (group_q == GROUP_JAC)) begin
      mant_a_q    <= group_out[0];
      mant_b_re_q <= group_out[1];
      mant_b_im_q <= group_out[2];
      mant_c_q    <= group_out[3];
    end

    if ((state_q == ST_GROUP_SHIFT) && ((group_q == GROUP_DET) || (group_q == GROUP_JAC_DET))) begin
      mant_det_q <= group_out[0];
    end

    if ((state_q == ST_GROUP_SHIFT) && (group_q == GROUP_NUM_DEN)) begin
      mant_num_re_q <= group_out[0];
      mant_num_im_q <= group_out[1];
      mant_den_re_q <= group_out[2];
      mant_den_im_q <= group_out[3];
    end

    if ((state_q == ST_DIV_FINISH) && (div_kind_q == DIV_RECIP)) begin
      mant_recip_q     <= sum_q[SUM_DET][SUM_W-1] ? -signed'(quotient) : signed'(quotient);
      mant_recip_neg_q <= sum_q[SUM_DET][SUM_W-1] ? signed'(quotient) : -signed'(quotient);
    end
  end

  // ---------------------------------------------------------------------------
  // Multiplier and product accumulation
  // ---------------------------------------------------------------------------
  micro_op_t                current_op;
  logic                     mul_in_valid;
  logic signed [MANT_W-1:0] mul_in_a;
  logic signed [MANT_W-1:0] mul_in_b;
  logic                     mul_out_valid;
  op_tag_t                  mul_out_tag;
  // Bits below the product shift are dropped by the truncation rule.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [      47:0] mul_out_product;
  /* verilator lint_on UNUSEDSIGNAL */

  nsd_solver_program u_program (
      .pass    (pass_q),
      .index   (index_q),
      .micro_op(current_op)
  );

  assign mul_in_valid = (state_q == ST_PASS) && !issue_done_q && current_op.issue;

  function automatic logic signed [MANT_W-1:0] operand(input operand_e select);
    case (select)
      OP_ZERO:      return '0;
      OP_A:         return mant_a_q;
      OP_B_RE:      return mant_b_re_q;
      OP_B_IM:      return mant_b_im_q;
      OP_C:         return mant_c_q;
      OP_C1_RE:     return mant_c1_re_q;
      OP_C1_IM:     return mant_c1_im_q;
      OP_C2_RE:     return mant_c2_re_q;
      OP_C2_IM:     return mant_c2_im_q;
      OP_PY:        return mant_py_q;
      OP_DET:       return mant_det_q;
      OP_NUM_RE:    return mant_num_re_q;
      OP_NUM_IM:    return mant_num_im_q;
      OP_DEN_RE:    return mant_den_re_q;
      OP_DEN_IM:    return mant_den_im_q;
      OP_RECIP:     return mant_recip_q;
      OP_RECIP_NEG: return mant_recip_neg_q;
      OP_DET_TAU:   return signed'({1'b0, det_tau_q, 7'b0});
      OP_RESID_MAX: return signed'({1'b0, resid_max_q, 7'b0});
      OP_JAC_TAU:   return signed'({1'b0, jac_tau_q, 7'b0});
      OP_SUM_AC:    return MANT_W'(sum_q[SUM_AC]);
      OP_SUM_DP:    return MANT_W'(sum_q[SUM_DP]);
      default:      return '0;
    endcase
  endfunction

  assign mul_in_a = operand(current_op.a);
  assign mul_in_b = operand(current_op.b);

  nsd_mul24 #(
      .TAG_W(TAG_W)
  ) u_mul24 (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (mul_in_valid),
      .in_a       (mul_in_a),
      .in_b       (mul_in_b),
      .in_tag     (current_op.tag),
      .out_valid  (mul_out_valid),
      .out_product(mul_out_product),
      .out_tag    (mul_out_tag)
  );

  // Operands stay within 2^23 in magnitude. The one product that reaches
  // 2^46, a square of -2^23, saturates so that every product fits 24 bits.
  logic signed [SUM_W-1:0] product_term;
  logic signed [SUM_W-1:0] signed_term;
  logic                    pass_finished;
  logic                    product_full;

  assign product_full = !mul_out_product[47] && mul_out_product[46];
  assign product_term  = product_full ? SUM_W'(24'sh7fffff)
                                      : SUM_W'(signed'(mul_out_product[47:PROD_SHIFT]));
  assign signed_term = mul_out_tag.sub ? -product_term : product_term;
  assign pass_finished = mul_out_valid && mul_out_tag.last;

  always_ff @(posedge clk) begin
    if (mul_out_valid) begin
      if (mul_out_tag.load) begin
        sum_q[mul_out_tag.dst] <= signed_term;
      end else begin
        sum_q[mul_out_tag.dst] <= sum_q[mul_out_tag.dst] + signed_term;
      end
      if (mul_out_tag.copy) begin
        sum_q[mul_out_tag.copy_dst] <= signed_term;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Group normalizer
  // ---------------------------------------------------------------------------
  logic signed [SUM_W-1:0] group_in  [4];
  logic signed [EXP_W-1:0] group_top;
  logic signed [EXP_W-1:0] group_exp;

  always_comb begin
    group_in[0] = sum_q[SUM_NUM_RE];
    group_in[1] = sum_q[SUM_NUM_IM];
    group_in[2] = sum_q[SUM_DEN_RE];
    group_in[3] = sum_q[SUM_DEN_IM];
    group_top   = EXP_W'(MANT_TOP);
    case (group_q)
      GROUP_DET: begin
        group_in[0] = sum_q[SUM_DET];
        group_in[1] = '0;
        group_in[2] = '0;
        group_in[3] = '0;
      end
      GROUP_NUM_DEN: ;
      GROUP_JAC: begin
        group_in[0] = SUM_W'(mant_a_q);
        group_in[1] = SUM_W'(mant_b_re_q);
        group_in[2] = SUM_W'(mant_b_im_q);
        group_in[3] = SUM_W'(mant_c_q);
        group_top   = EXP_W'(JAC_TOP);
      end
      GROUP_JAC_DET: begin
        group_in[0] = signed'(sum_magnitude(sum_q[SUM_DET]));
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
  logic signed [EXP_W-1:0] jac_exp_q;
  logic signed [EXP_W-1:0] jac_det_exp_q;
  logic signed [EXP_W-1:0] kinv_shift_q;
  logic signed [EXP_W-1:0] fit_exp_q;
  logic signed [EXP_W-1:0] fit_exp;
  logic signed [EXP_W-1:0] kinv_exp;

  assign fit_exp  = gram_exp + det_exp_q + py_exp - (cross_exp <<< 1) - num_den_exp_q;
  assign kinv_exp = kinv_shift_q - EXP_W'(KINV_BIAS) - jac_det_exp_q - jac_exp_q;

  always_ff @(posedge clk) begin
    if (state_q == ST_GROUP_SHIFT) begin
      case (group_q)
        GROUP_DET:     det_exp_q <= group_exp;
        GROUP_NUM_DEN: num_den_exp_q <= group_exp;
        GROUP_JAC:     jac_exp_q <= group_exp;
        GROUP_JAC_DET: jac_det_exp_q <= group_exp;
        GROUP_KINV:    kinv_shift_q <= group_exp;
        default:       ;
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
      .fit_q       (sum_q[SUM_Q]),
      .fit_lm      (unsigned'(sum_q[SUM_LM][SUM_W-2:0])),
      .fit_exp     (fit_exp),
      .p_re        (sum_q[SUM_P_RE]),
      .p_im        (sum_q[SUM_P_IM]),
      .den_power   (unsigned'(sum_q[SUM_DD][SUM_W-2:0])),
      .phi_shift   (phi_shift),
      .fit_none    (fit_none),
      .poor_fit    (poor_fit),
      .out_of_range(out_of_range)
  );

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  logic        singular;
  logic        jac_ill;
  logic        kinv_exp_bad;
  res_status_e window_status;

  assign singular = (sum_q[SUM_DET] <= 0) || (sum_q[SUM_DET] < sum_q[SUM_TAC]);
  assign jac_ill = (sum_q[SUM_DET] == 0) || (sum_magnitude(
      sum_q[SUM_DET]
  ) < unsigned'(sum_q[SUM_TAC]));
  assign kinv_exp_bad = (kinv_exp < -EXP_W'(32)) || (kinv_exp > EXP_W'(31));
  assign window_status = poor_fit ? RES_RESIDUAL : (out_of_range ? RES_RANGE : RES_OK);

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
        div_numer = unsigned'(sum_q[SUM_N1]);
        div_shift = EXP_W'(16) + (cross_exp <<< 1) - gram_exp - py_exp;
        div_denom = MANT_W'(unsigned'(sum_q[SUM_APY]));
      end
      DIV_RESID: begin
        div_numer = fit_none ? '0 : unsigned'(sum_q[SUM_Q]);
        div_shift = EXP_W'(16) - fit_exp_q;
        div_denom = MANT_W'(unsigned'(sum_q[SUM_DP]));
      end
      DIV_R3_RE: begin
        div_numer = sum_magnitude(sum_q[SUM_P_RE]);
        div_shift = EXP_W'(26) + phi_shift;
        div_denom = MANT_W'(unsigned'(sum_q[SUM_DD]));
      end
      DIV_R3_IM: begin
        div_numer = sum_magnitude(sum_q[SUM_P_IM]);
        div_shift = EXP_W'(26) + phi_shift;
        div_denom = MANT_W'(unsigned'(sum_q[SUM_DD]));
      end
      DIV_RECIP: begin
        div_numer = SUM_W'(unsigned'(1));
        div_shift = EXP_W'(RECIP_EXP);
        div_denom = unsigned'(mant_det_q);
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
  res_status_e status_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_IDLE;
      pass_q       <= PASS_W1;
      group_q      <= GROUP_DET;
      div_kind_q   <= DIV_RHO2;
      index_q      <= '0;
      issue_done_q <= 1'b0;
    end else begin
      if ((state_q == ST_PASS) && !issue_done_q) begin
        index_q      <= index_q + INDEX_W'(unsigned'(1));
        issue_done_q <= current_op.tag.last;
      end

      case (state_q)
        ST_IDLE: begin
          if (start_job) begin
            state_q <= ST_GROUP_LENGTH;
            group_q <= GROUP_JAC;
          end else if (start_window) begin
            state_q <= ST_W_LENGTH;
          end
        end
        ST_W_LENGTH:     state_q <= ST_W_EXPONENT;
        ST_W_EXPONENT:   state_q <= ST_W_MANTISSA;
        ST_W_MANTISSA: begin
          if (gram_zero) begin
            state_q <= ST_RESULT;
          end else begin
            state_q      <= ST_PASS;
            pass_q       <= PASS_W1;
            index_q      <= '0;
            issue_done_q <= 1'b0;
          end
        end
        ST_PASS: begin
          if (pass_finished) begin
            case (pass_q)
              PASS_W1: state_q <= ST_W_DET_TEST;
              PASS_W2: state_q <= ST_W_TEST;
              PASS_J1: state_q <= ST_J_TEST;
              PASS_J2: begin
                state_q <= ST_GROUP_LENGTH;
                group_q <= GROUP_KINV;
              end
              default: state_q <= ST_IDLE;
            endcase
          end
        end
        ST_W_DET_TEST: begin
          if (singular) begin
            state_q <= ST_RESULT;
          end else begin
            state_q <= ST_GROUP_LENGTH;
            group_q <= GROUP_DET;
          end
        end
        ST_GROUP_LENGTH: state_q <= ST_GROUP_SHIFT;
        ST_GROUP_SHIFT: begin
          case (group_q)
            GROUP_DET: begin
              state_q <= ST_GROUP_LENGTH;
              group_q <= GROUP_NUM_DEN;
            end
            GROUP_NUM_DEN: begin
              state_q      <= ST_PASS;
              pass_q       <= PASS_W2;
              index_q      <= '0;
              issue_done_q <= 1'b0;
            end
            GROUP_JAC: begin
              state_q      <= ST_PASS;
              pass_q       <= PASS_J1;
              index_q      <= '0;
              issue_done_q <= 1'b0;
            end
            GROUP_JAC_DET: begin
              state_q    <= ST_DIV_PREPARE;
              div_kind_q <= DIV_RECIP;
            end
            GROUP_KINV: state_q <= ST_J_EXPONENT;
            default: state_q <= ST_IDLE;
          endcase
        end
        ST_W_TEST:       state_q <= ST_W_JUDGE;
        ST_W_JUDGE: begin
          state_q    <= ST_DIV_PREPARE;
          div_kind_q <= DIV_RHO2;
        end
        ST_DIV_PREPARE:  state_q <= ST_DIV_CHECK;
        ST_DIV_CHECK:    state_q <= ST_DIV_WAIT;
        ST_DIV_WAIT: begin
          if (div_done) begin
            state_q <= ST_DIV_FINISH;
          end
        end
        ST_DIV_FINISH: begin
          case (div_kind_q)
            DIV_RHO2: begin
              state_q    <= ST_DIV_PREPARE;
              div_kind_q <= DIV_RESID;
            end
            DIV_RESID: begin
              state_q    <= (status_q == RES_OK) ? ST_DIV_PREPARE : ST_RESULT;
              div_kind_q <= DIV_R3_RE;
            end
            DIV_R3_RE: begin
              state_q    <= ST_DIV_PREPARE;
              div_kind_q <= DIV_R3_IM;
            end
            DIV_R3_IM: state_q <= ST_RESULT;
            DIV_RECIP: begin
              state_q      <= ST_PASS;
              pass_q       <= PASS_J2;
              index_q      <= '0;
              issue_done_q <= 1'b0;
            end
            default:   state_q <= ST_IDLE;
          endcase
        end
        ST_J_TEST: begin
          if (jac_ill) begin
            state_q <= ST_RESULT;
          end else begin
            state_q <= ST_GROUP_LENGTH;
            group_q <= GROUP_JAC_DET;
          end
        end
        ST_J_EXPONENT:   state_q <= ST_RESULT;
        ST_RESULT:       state_q <= ST_IDLE;
        default:         state_q <= ST_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  win_tag_t                 tag_q;
  logic                     jacobian_q;
  logic signed [  R3_W-1:0] r3_re_q;
  logic signed [  R3_W-1:0] r3_im_q;
  logic        [RHO2_W-1:0] rho2_q;
  logic        [RHO2_W-1:0] resid_q;
  kmat_t                    kinv_q;
  logic        [  MANT_W:0] rounded;
  logic signed [  R3_W-1:0] r3_value;
  logic        [RHO2_W-1:0] resid_value;

  localparam logic [MANT_W:0] R3_MAX = 25'h07fffff;
  localparam logic [MANT_W-1:0] FRAC_ONE = 24'h010000;
  localparam logic [MANT_W-1:0] FRAC_LAST = 24'h00ffff;

  assign rounded     = ({1'b0, quotient} + (MANT_W + 1)'(unsigned'(1))) >> 1;
  assign r3_value    = (rounded > R3_MAX) ? signed'(R3_W'(R3_MAX)) : signed'(R3_W'(rounded));
  assign resid_value = RHO2_W'(FRAC_ONE - quotient);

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
        status_q   <= start_job ? RES_JAC_OK : RES_OK;
        tag_q      <= start_job ? '{seq: '0, elem: ctrl_jac_req.elem, log2n: '0, phi_shift: '0} : corr_snap.tag;
        jacobian_q <= start_job;
        r3_re_q    <= '0;
        r3_im_q    <= '0;
        rho2_q     <= '0;
        resid_q    <= '0;
        kinv_q     <= '0;
      end

      if (((state_q == ST_W_MANTISSA) && gram_zero) || ((state_q == ST_W_DET_TEST) && singular)) begin
        status_q <= RES_SINGULAR;
      end
      if (state_q == ST_W_JUDGE) begin
        status_q <= window_status;
      end
      if (((state_q == ST_J_TEST) && jac_ill) || ((state_q == ST_J_EXPONENT) && kinv_exp_bad)) begin
        status_q <= RES_JAC_ILL;
      end

      if (state_q == ST_DIV_FINISH) begin
        case (div_kind_q)
          DIV_RHO2:  rho2_q <= (quotient > FRAC_LAST) ? RHO2_W'(FRAC_LAST) : RHO2_W'(quotient);
          DIV_RESID: begin
            if (quotient > FRAC_ONE) begin
              resid_q <= '0;
            end else if (quotient == '0) begin
              resid_q <= RHO2_W'(FRAC_LAST);
            end else begin
              resid_q <= resid_value;
            end
          end
          DIV_R3_RE: r3_re_q <= sum_q[SUM_P_RE][SUM_W-1] ? -r3_value : r3_value;
          DIV_R3_IM: r3_im_q <= sum_q[SUM_P_IM][SUM_W-1] ? -r3_value : r3_value;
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
    solver_result.status   = status_q;
    solver_result.tag      = tag_q;
    solver_result.r3_re    = r3_re_q;
    solver_result.r3_im    = r3_im_q;
    solver_result.rho2     = rho2_q;
    solver_result.resid    = resid_q;
    solver_result.kinv     = kinv_q;
  end

endmodule
