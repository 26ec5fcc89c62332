// =============================================================================
// nsd_solver_pkg.sv
// Solver formats, micro-operations and shift helpers
// =============================================================================

package nsd_solver_pkg;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int MANT_W = 24;
  localparam int SUM_W = 27;
  localparam int EXP_W = 10;
  localparam int LEN_W = 6;
  localparam int PROD_SHIFT = 23;
  localparam int MANT_TOP = 23;
  localparam int JAC_TOP = 22;
  localparam int K_TOP = 17;
  localparam int KINV_BIAS = 23;
  localparam int RECIP_EXP = 44;
  localparam int INDEX_W = 5;
  localparam int WIDE_W = 48;
  localparam int FRAC_LIMIT = 17;
  localparam int NUM_W = 50;
  localparam int LOW_W = 23;
  localparam int NUM_LEN_W = 6;
  localparam int REF_LIMIT_W = 23;

  // ---------------------------------------------------------------------------
  // Micro-operations
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    PASS_W1 = 2'd0,
    PASS_W2 = 2'd1,
    PASS_J1 = 2'd2,
    PASS_J2 = 2'd3
  } pass_e;

  typedef enum logic [4:0] {
    OP_ZERO          = 5'd0,
    OP_A             = 5'd1,
    OP_B_RE          = 5'd2,
    OP_B_IM          = 5'd3,
    OP_C             = 5'd4,
    OP_C1_RE         = 5'd5,
    OP_C1_IM         = 5'd6,
    OP_C2_RE         = 5'd7,
    OP_C2_IM         = 5'd8,
    OP_PY            = 5'd9,
    OP_DET           = 5'd10,
    OP_NUM_SHARED_RE = 5'd11,
    OP_NUM_SHARED_IM = 5'd12,
    OP_DEN_RE        = 5'd13,
    OP_DEN_IM        = 5'd14,
    OP_RECIP         = 5'd15,
    OP_RECIP_NEG     = 5'd16,
    OP_DET_TAU       = 5'd17,
    OP_RESID_MAX     = 5'd18,
    OP_JAC_TAU       = 5'd19,
    OP_SUM_AC        = 5'd20,
    OP_SUM_DP        = 5'd21,
    OP_A_LO          = 5'd22,
    OP_B_RE_LO       = 5'd23,
    OP_B_IM_LO       = 5'd24,
    OP_C1_RE_LO      = 5'd25,
    OP_C1_IM_LO      = 5'd26,
    OP_C2_RE_LO      = 5'd27,
    OP_C2_IM_LO      = 5'd28,
    OP_NUM_RE        = 5'd29,
    OP_NUM_IM        = 5'd30
  } operand_e;

  localparam int OPERANDS = 32;

  // The Jacobian job reuses AC for the Frobenius norm, DET for det(J), TAC
  // for its threshold and the NUM and DEN sums for the scaled adjugate.
  typedef enum logic [3:0] {
    SUM_AC     = 4'd0,
    SUM_DET    = 4'd1,
    SUM_TAC    = 4'd2,
    SUM_NUM_RE = 4'd3,
    SUM_NUM_IM = 4'd4,
    SUM_DEN_RE = 4'd5,
    SUM_DEN_IM = 4'd6,
    SUM_N1     = 4'd7,
    SUM_APY    = 4'd8,
    SUM_DP     = 4'd9,
    SUM_P_RE   = 4'd10,
    SUM_P_IM   = 4'd11,
    SUM_DD     = 4'd12,
    SUM_Q      = 4'd13,
    SUM_LM     = 4'd14
  } sum_e;

  localparam int SUMS = 15;

  typedef logic signed [SUM_W-1:0] sum_t;

  // copy also loads the product into copy_dst, which starts a second sum.
  // wide sends the product to the numerator accumulator that dst names
  // (SUM_NUM_RE or SUM_NUM_IM), whole for the full product and otherwise
  // its upper bits.
  typedef struct packed {
    sum_e dst;
    logic sub;
    logic load;
    logic copy;
    sum_e copy_dst;
    logic wide;
    logic whole;
    logic last;
  } op_tag_t;

  localparam int TAG_W = $bits(op_tag_t);

  typedef struct packed {
    logic     issue;
    operand_e a;
    operand_e b;
    op_tag_t  tag;
  } micro_op_t;

  typedef enum logic [2:0] {
    DIV_RHO2  = 3'd0,
    DIV_RESID = 3'd1,
    DIV_R3_RE = 3'd2,
    DIV_R3_IM = 3'd3,
    DIV_RECIP = 3'd4
  } div_e;

  // ---------------------------------------------------------------------------
  // Control states
  // ---------------------------------------------------------------------------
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
    GROUP_DET       = 3'd0,
    GROUP_NUM_DEN   = 3'd1,
    GROUP_NUM_ALONE = 3'd2,
    GROUP_JAC       = 3'd3,
    GROUP_JAC_DET   = 3'd4,
    GROUP_KINV      = 3'd5
  } group_e;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [LEN_W-1:0] sum_length(input logic signed [SUM_W-1:0] value);
    logic [SUM_W-1:0] magnitude;
    magnitude  = unsigned'(value) ^ {SUM_W{value[SUM_W-1]}};
    sum_length = '0;
    for (int i = 0; i < SUM_W; i++) begin
      if (magnitude[i]) begin
        sum_length = LEN_W'(unsigned'(i + 1));
      end
    end
  endfunction

  function automatic logic [NUM_LEN_W-1:0] num_length(input logic signed [NUM_W-1:0] value);
    logic [NUM_W-1:0] magnitude;
    magnitude  = unsigned'(value) ^ {NUM_W{value[NUM_W-1]}};
    num_length = '0;
    for (int i = 0; i < NUM_W; i++) begin
      if (magnitude[i]) begin
        num_length = NUM_LEN_W'(unsigned'(i + 1));
      end
    end
  endfunction

  function automatic logic signed [MANT_W-1:0] num_shift(input logic signed [NUM_W-1:0] value,
                                                         input logic signed [EXP_W-1:0] amount);
    // Only the low mantissa bits are kept, the caller has bounded the rest.
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [NUM_W-1:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    if (amount >= 0) begin
      shifted = (amount >= EXP_W'(NUM_W)) ? signed'({NUM_W{value[NUM_W-1]}}) : value >>> amount;
    end else begin
      shifted = (-amount >= EXP_W'(MANT_W)) ? signed'(NUM_W'(0)) : value <<< (-amount);
    end
    return MANT_W'(shifted);
  endfunction

  function automatic logic [SUM_W-1:0] sum_magnitude(input logic signed [SUM_W-1:0] value);
    return unsigned'(value[SUM_W-1] ? -value : value);
  endfunction

  function automatic logic signed [EXP_W-1:0] to_exp(input logic [LEN_W-1:0] length);
    return signed'(EXP_W'(length));
  endfunction

  function automatic logic signed [NUM_W-1:0] widen_sum(input logic signed [SUM_W-1:0] value);
    return NUM_W'(value);
  endfunction

endpackage
