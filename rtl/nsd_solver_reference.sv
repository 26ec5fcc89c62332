// =============================================================================
// nsd_solver_reference.sv
// Per-element poor-fit reference of the window residual
// =============================================================================

module nsd_solver_reference
  import nsd_pkg::*;
  import nsd_solver_pkg::*;
#(
    parameter int NUM_ELEMENTS = 1
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_ELEMENTS-1:0] ctrl_solver_ref_clear,

    // Read at the start of a window solve
    input  logic                   solve_start,
    input  logic [     ELEM_W-1:0] solve_elem,
    input  logic [            2:0] solve_gain_log2,
    input  logic [            7:0] solve_reseed,
    output logic                   start_valid,
    output logic [REF_LIMIT_W-1:0] start_limit,
    output logic                   start_reseed_due,

    // Written in the result cycle of that solve
    input logic                     result_write,
    input res_status_e              result_status,
    input logic        [RHO2_W-1:0] result_resid,
    input logic        [       2:0] result_filter_log2,
    input logic        [       7:0] result_reseed,

    output logic [NUM_ELEMENTS-1:0][RHO2_W-1:0] solver_resid_ref,
    output logic [NUM_ELEMENTS-1:0]             solver_ref_valid
);

  localparam int TALLY_W = 8;
  localparam int REF_SUM_W = RHO2_W + 7;
  localparam logic [ELEM_W-1:0] ELEM_MASK = ELEM_W'(NUM_ELEMENTS - 1);

  // ---------------------------------------------------------------------------
  // Element state
  // ---------------------------------------------------------------------------
  logic [NUM_ELEMENTS-1:0]                valid_q;
  logic [NUM_ELEMENTS-1:0][  TALLY_W-1:0] count_q;
  logic [NUM_ELEMENTS-1:0][REF_SUM_W-1:0] sum_q;
  logic [NUM_ELEMENTS-1:0][   RHO2_W-1:0] ref_q;
  logic [NUM_ELEMENTS-1:0][  TALLY_W-1:0] poor_run_q;

  // ---------------------------------------------------------------------------
  // Element of the solve in progress
  // ---------------------------------------------------------------------------
  // A clear of that element at any time from the start to the result cycle
  // cancels the write, so a result never lands in a reference cleared after
  // its solve began.
  logic [NUM_ELEMENTS-1:0]                start_hit;
  logic [NUM_ELEMENTS-1:0]                solve_hit_q;
  logic                                   cancel_q;
  logic                                   cancel;

  always_comb begin
    for (int e = 0; e < NUM_ELEMENTS; e++) begin
      start_hit[e] = ((solve_elem & ELEM_MASK) == ELEM_W'(unsigned'(e)));
    end
  end

  assign cancel = cancel_q || ((ctrl_solver_ref_clear & solve_hit_q) != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solve_hit_q <= '0;
      cancel_q    <= 1'b0;
    end else if (solve_start) begin
      solve_hit_q <= start_hit;
      cancel_q    <= (ctrl_solver_ref_clear & start_hit) != '0;
    end else begin
      cancel_q <= cancel;
    end
  end

  // The decay term of the filter, floor(sum * 2^-r), is registered ahead of
  // the result cycle to keep one shift off the write path. The solve's sum and
  // r hold from the cycle after its start, and a clear that changes the sum
  // also cancels the write.
  logic [REF_SUM_W-1:0] solve_sum;
  logic [REF_SUM_W-1:0] decay_q;

  always_comb begin
    solve_sum = '0;
    for (int e = 0; e < NUM_ELEMENTS; e++) begin
      if (solve_hit_q[e]) begin
        solve_sum = sum_q[e];
      end
    end
  end

  always_ff @(posedge clk) begin
    decay_q <= solve_sum >> result_filter_log2;
  end

  // ---------------------------------------------------------------------------
  // Start read
  // ---------------------------------------------------------------------------
  always_comb begin
    start_valid      = 1'b0;
    start_limit      = '0;
    start_reseed_due = 1'b0;
    for (int e = 0; e < NUM_ELEMENTS; e++) begin
      if (start_hit[e]) begin
        start_valid = valid_q[e];
        start_limit = REF_LIMIT_W'(ref_q[e]) << solve_gain_log2;
        start_reseed_due = valid_q[e] && (solve_reseed != '0) &&
                           ((TALLY_W + 1)'(poor_run_q[e]) + 1'b1 >= (TALLY_W + 1)'(solve_reseed));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result write
  // ---------------------------------------------------------------------------
  localparam logic [RHO2_W-1:0] RHO2_MAX = '1;

  function automatic logic [RHO2_W-1:0] scaled_ref(input logic [REF_SUM_W-1:0] sum,
                                                   input logic [2:0] filter_log2);
    logic [REF_SUM_W-1:0] shifted;
    shifted = sum >> filter_log2;
    return (shifted > REF_SUM_W'(RHO2_MAX)) ? RHO2_MAX : RHO2_W'(shifted);
  endfunction

  logic [NUM_ELEMENTS-1:0]                write;
  logic [NUM_ELEMENTS-1:0]                clear;
  logic [NUM_ELEMENTS-1:0]                valid_next;
  logic [NUM_ELEMENTS-1:0][  TALLY_W-1:0] count_next;
  logic [NUM_ELEMENTS-1:0][REF_SUM_W-1:0] sum_next;
  logic [NUM_ELEMENTS-1:0][   RHO2_W-1:0] ref_next;
  logic [NUM_ELEMENTS-1:0][  TALLY_W-1:0] poor_run_next;
  logic [     TALLY_W-1:0]                seed_target;

  assign seed_target = TALLY_W'(unsigned'(1)) << result_filter_log2;

  always_comb begin
    for (int e = 0; e < NUM_ELEMENTS; e++) begin
      logic [REF_SUM_W-1:0] seed_sum;
      logic [REF_SUM_W-1:0] filter_sum;
      logic [  TALLY_W-1:0] seed_count;
      logic [  TALLY_W-1:0] poor_run;

      seed_sum         = sum_q[e] + REF_SUM_W'(result_resid);
      filter_sum       = sum_q[e] - decay_q + REF_SUM_W'(result_resid);
      seed_count       = count_q[e] + 1'b1;
      poor_run         = (poor_run_q[e] == '1) ? poor_run_q[e] : poor_run_q[e] + 1'b1;

      write[e]         = result_write && solve_hit_q[e] && !cancel;
      clear[e]         = ctrl_solver_ref_clear[e];
      valid_next[e]    = valid_q[e];
      count_next[e]    = count_q[e];
      sum_next[e]      = sum_q[e];
      ref_next[e]      = ref_q[e];
      poor_run_next[e] = poor_run_q[e];

      if ((result_status == RES_OK) && !valid_q[e]) begin
        sum_next[e]   = seed_sum;
        count_next[e] = seed_count;
        if (seed_count >= seed_target) begin
          valid_next[e] = 1'b1;
          ref_next[e]   = scaled_ref(seed_sum, result_filter_log2);
        end
      end else if (result_status == RES_OK) begin
        sum_next[e]      = filter_sum;
        ref_next[e]      = scaled_ref(filter_sum, result_filter_log2);
        poor_run_next[e] = '0;
      end else if ((result_status == RES_RESIDUAL) && valid_q[e]) begin
        poor_run_next[e] = poor_run;
        if ((result_reseed != '0) && (poor_run >= result_reseed)) begin
          clear[e] = clear[e] || write[e];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q    <= '0;
      count_q    <= '0;
      sum_q      <= '0;
      ref_q      <= '0;
      poor_run_q <= '0;
    end else begin
      for (int e = 0; e < NUM_ELEMENTS; e++) begin
        if (clear[e]) begin
          valid_q[e]    <= 1'b0;
          count_q[e]    <= '0;
          sum_q[e]      <= '0;
          ref_q[e]      <= '0;
          poor_run_q[e] <= '0;
        end else if (write[e]) begin
          valid_q[e]    <= valid_next[e];
          count_q[e]    <= count_next[e];
          sum_q[e]      <= sum_next[e];
          ref_q[e]      <= ref_next[e];
          poor_run_q[e] <= poor_run_next[e];
        end
      end
    end
  end

  assign solver_resid_ref = ref_q;
  assign solver_ref_valid = valid_q;

endmodule
