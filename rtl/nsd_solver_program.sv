// =============================================================================
// nsd_solver_program.sv
// Fixed product sequence of the solver passes
// =============================================================================

module nsd_solver_program
  import nsd_solver_pkg::*;
(
    input  pass_e                   pass,
    input  logic      [INDEX_W-1:0] index,
    output micro_op_t               micro_op
);

  function automatic micro_op_t product(input operand_e a, input operand_e b, input sum_e dst,
                                        input logic sub, input logic load);
    return
    '{
        issue: 1'b1,
        a: a,
        b: b,
        tag: '{
            dst: dst,
            sub: sub,
            load: load,
            copy: 1'b0,
            copy_dst: SUM_AC,
            wide: 1'b0,
            whole: 1'b0,
            last: 1'b0
        }
    }
    ;
  endfunction

  // One term of a wide product into a numerator accumulator
  function automatic micro_op_t wide_term(input operand_e a, input operand_e b, input sum_e dst,
                                          input logic sub, input logic load, input logic whole);
    micro_op_t op;
    op           = product(a, b, dst, sub, load);
    op.tag.wide  = 1'b1;
    op.tag.whole = whole;
    return op;
  endfunction

  localparam micro_op_t EMPTY = '{
      issue: 1'b0,
      a: OP_ZERO,
      b: OP_ZERO,
      tag: '{
          dst: SUM_AC,
          sub: 1'b0,
          load: 1'b0,
          copy: 1'b0,
          copy_dst: SUM_AC,
          wide: 1'b0,
          whole: 1'b0,
          last: 1'b0
      }
  };

  // ---------------------------------------------------------------------------
  // Pass tables
  // ---------------------------------------------------------------------------
  micro_op_t window_first;
  micro_op_t window_second;
  micro_op_t jacobian_first;
  micro_op_t jacobian_second;

  // Each numerator term takes three issues, high by high, high by low and
  // low by high.
  always_comb begin
    case (index)
      5'd0:    window_first = product(OP_A, OP_C, SUM_AC, 1'b0, 1'b1);
      5'd1:    window_first = product(OP_B_RE, OP_B_RE, SUM_DET, 1'b1, 1'b0);
      5'd2:    window_first = product(OP_B_IM, OP_B_IM, SUM_DET, 1'b1, 1'b0);
      5'd3:    window_first = wide_term(OP_A, OP_C2_RE, SUM_NUM_RE, 1'b0, 1'b1, 1'b1);
      5'd4:    window_first = wide_term(OP_A, OP_C2_RE_LO, SUM_NUM_RE, 1'b0, 1'b0, 1'b0);
      5'd5:    window_first = wide_term(OP_A_LO, OP_C2_RE, SUM_NUM_RE, 1'b0, 1'b0, 1'b0);
      5'd6:    window_first = wide_term(OP_B_RE, OP_C1_RE, SUM_NUM_RE, 1'b1, 1'b0, 1'b1);
      5'd7:    window_first = wide_term(OP_B_RE, OP_C1_RE_LO, SUM_NUM_RE, 1'b1, 1'b0, 1'b0);
      5'd8:    window_first = wide_term(OP_B_RE_LO, OP_C1_RE, SUM_NUM_RE, 1'b1, 1'b0, 1'b0);
      5'd9:    window_first = wide_term(OP_B_IM, OP_C1_IM, SUM_NUM_RE, 1'b1, 1'b0, 1'b1);
      5'd10:   window_first = wide_term(OP_B_IM, OP_C1_IM_LO, SUM_NUM_RE, 1'b1, 1'b0, 1'b0);
      5'd11:   window_first = wide_term(OP_B_IM_LO, OP_C1_IM, SUM_NUM_RE, 1'b1, 1'b0, 1'b0);
      5'd12:   window_first = wide_term(OP_A, OP_C2_IM, SUM_NUM_IM, 1'b0, 1'b1, 1'b1);
      5'd13:   window_first = wide_term(OP_A, OP_C2_IM_LO, SUM_NUM_IM, 1'b0, 1'b0, 1'b0);
      5'd14:   window_first = wide_term(OP_A_LO, OP_C2_IM, SUM_NUM_IM, 1'b0, 1'b0, 1'b0);
      5'd15:   window_first = wide_term(OP_B_RE, OP_C1_IM, SUM_NUM_IM, 1'b1, 1'b0, 1'b1);
      5'd16:   window_first = wide_term(OP_B_RE, OP_C1_IM_LO, SUM_NUM_IM, 1'b1, 1'b0, 1'b0);
      5'd17:   window_first = wide_term(OP_B_RE_LO, OP_C1_IM, SUM_NUM_IM, 1'b1, 1'b0, 1'b0);
      5'd18:   window_first = wide_term(OP_B_IM, OP_C1_RE, SUM_NUM_IM, 1'b0, 1'b0, 1'b1);
      5'd19:   window_first = wide_term(OP_B_IM, OP_C1_RE_LO, SUM_NUM_IM, 1'b0, 1'b0, 1'b0);
      5'd20:   window_first = wide_term(OP_B_IM_LO, OP_C1_RE, SUM_NUM_IM, 1'b0, 1'b0, 1'b0);
      5'd21:   window_first = product(OP_C, OP_C1_RE, SUM_DEN_RE, 1'b0, 1'b1);
      5'd22:   window_first = product(OP_B_RE, OP_C2_RE, SUM_DEN_RE, 1'b1, 1'b0);
      5'd23:   window_first = product(OP_B_IM, OP_C2_IM, SUM_DEN_RE, 1'b0, 1'b0);
      5'd24:   window_first = product(OP_C, OP_C1_IM, SUM_DEN_IM, 1'b0, 1'b1);
      5'd25:   window_first = product(OP_B_RE, OP_C2_IM, SUM_DEN_IM, 1'b1, 1'b0);
      5'd26:   window_first = product(OP_B_IM, OP_C2_RE, SUM_DEN_IM, 1'b1, 1'b0);
      5'd27:   window_first = product(OP_C1_RE, OP_C1_RE, SUM_N1, 1'b0, 1'b1);
      5'd28:   window_first = product(OP_C1_IM, OP_C1_IM, SUM_N1, 1'b0, 1'b0);
      5'd29:   window_first = product(OP_A, OP_PY, SUM_APY, 1'b0, 1'b1);
      5'd30:   window_first = product(OP_DET_TAU, OP_SUM_AC, SUM_TAC, 1'b0, 1'b1);
      default: window_first = EMPTY;
    endcase
    window_first.tag.copy     = (index == 5'd0);
    window_first.tag.copy_dst = SUM_DET;
    window_first.tag.last     = (index == 5'd30);
  end

  always_comb begin
    case (index)
      5'd0:    window_second = product(OP_DET, OP_PY, SUM_DP, 1'b0, 1'b1);
      5'd1:    window_second = product(OP_NUM_RE, OP_DEN_RE, SUM_P_RE, 1'b0, 1'b1);
      5'd2:    window_second = product(OP_NUM_IM, OP_DEN_IM, SUM_P_RE, 1'b0, 1'b0);
      5'd3:    window_second = product(OP_NUM_IM, OP_DEN_RE, SUM_P_IM, 1'b0, 1'b1);
      5'd4:    window_second = product(OP_NUM_RE, OP_DEN_IM, SUM_P_IM, 1'b1, 1'b0);
      5'd5:    window_second = product(OP_DEN_RE, OP_DEN_RE, SUM_DD, 1'b0, 1'b1);
      5'd6:    window_second = product(OP_DEN_IM, OP_DEN_IM, SUM_DD, 1'b0, 1'b0);
      5'd7:    window_second = product(OP_C1_RE, OP_DEN_RE, SUM_Q, 1'b0, 1'b1);
      5'd8:    window_second = product(OP_C1_IM, OP_DEN_IM, SUM_Q, 1'b0, 1'b0);
      5'd9:    window_second = product(OP_C2_RE, OP_NUM_SHARED_RE, SUM_Q, 1'b0, 1'b0);
      5'd10:   window_second = product(OP_C2_IM, OP_NUM_SHARED_IM, SUM_Q, 1'b0, 1'b0);
      5'd11:   window_second = product(OP_RESID_MAX, OP_SUM_DP, SUM_LM, 1'b1, 1'b0);
      default: window_second = EMPTY;
    endcase
    window_second.tag.copy     = (index == 5'd0);
    window_second.tag.copy_dst = SUM_LM;
    window_second.tag.last     = (index == 5'd11);
  end

  // Slot 6 stays empty so that the threshold product reads the finished norm.
  always_comb begin
    case (index)
      5'd0:    jacobian_first = product(OP_A, OP_A, SUM_AC, 1'b0, 1'b1);
      5'd1:    jacobian_first = product(OP_B_RE, OP_B_RE, SUM_AC, 1'b0, 1'b0);
      5'd2:    jacobian_first = product(OP_B_IM, OP_B_IM, SUM_AC, 1'b0, 1'b0);
      5'd3:    jacobian_first = product(OP_C, OP_C, SUM_AC, 1'b0, 1'b0);
      5'd4:    jacobian_first = product(OP_A, OP_C, SUM_DET, 1'b0, 1'b1);
      5'd5:    jacobian_first = product(OP_B_RE, OP_B_IM, SUM_DET, 1'b1, 1'b0);
      5'd7:    jacobian_first = product(OP_JAC_TAU, OP_SUM_AC, SUM_TAC, 1'b0, 1'b1);
      default: jacobian_first = EMPTY;
    endcase
    jacobian_first.tag.last = (index == 5'd7);
  end

  always_comb begin
    case (index)
      5'd0:    jacobian_second = product(OP_C, OP_RECIP, SUM_NUM_RE, 1'b0, 1'b1);
      5'd1:    jacobian_second = product(OP_B_RE, OP_RECIP_NEG, SUM_NUM_IM, 1'b0, 1'b1);
      5'd2:    jacobian_second = product(OP_B_IM, OP_RECIP_NEG, SUM_DEN_RE, 1'b0, 1'b1);
      5'd3:    jacobian_second = product(OP_A, OP_RECIP, SUM_DEN_IM, 1'b0, 1'b1);
      default: jacobian_second = EMPTY;
    endcase
    jacobian_second.tag.last = (index == 5'd3);
  end

  // ---------------------------------------------------------------------------
  // Pass select
  // ---------------------------------------------------------------------------
  always_comb begin
    case (pass)
      PASS_W1: micro_op = window_first;
      PASS_W2: micro_op = window_second;
      PASS_J1: micro_op = jacobian_first;
      PASS_J2: micro_op = jacobian_second;
      default: micro_op = EMPTY;
    endcase
  end

endmodule
