// =============================================================================
// nsd_skew_search.sv
// Per-element skew codes and coherence hill climb
// =============================================================================

module nsd_skew_search
  import nsd_pkg::*;
  import nsd_reg_pkg::RESET_SKEW_START;
#(
    parameter int NUM_ELEMENTS = 1
) (
    input logic clk,
    input logic rst_n,
    // Every unit takes the whole configuration and reads only its own fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input mode_e   [NUM_ELEMENTS-1:0] seq_ctrl_mode,
    input logic    [NUM_ELEMENTS-1:0] seq_skew_start,
    input logic    [      ELEM_W-1:0] seq_ctrl_obs_elem,
    input logic                       seq_ctrl_obs_settled,
    input logic                       seq_fe_blank_start,
    input logic    [       SEQ_W-1:0] fe_next_seq,
    // Only the window result fields are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input result_t                    solver_result,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [NUM_ELEMENTS-1:0][SKEW_W-1:0] skew_seq_code,
    output logic [NUM_ELEMENTS-1:0]             skew_seq_done
);

  localparam int AVG_LOG2_MAX = 7;
  localparam int SUM_W = RHO2_W + AVG_LOG2_MAX;
  localparam int AVG_COUNT_W = AVG_LOG2_MAX;
  localparam int STEP_W = SKEW_W + 1;
  localparam logic [SEQ_W-1:0] SEQ_HALF = SEQ_W'(1 << (SEQ_W - 1));
  localparam logic [SEQ_W-1:0] SEQ_ARM = SEQ_W'(127);

  localparam logic [SKEW_W-1:0] CODE_LOW = '0;
  localparam logic [SKEW_W-1:0] CODE_HIGH = '1;

  typedef struct packed {
    logic                   held;
    logic                   active;
    logic [SKEW_W-1:0]      centre;
    logic                   have_centre;
    logic                   have_lower;
    logic                   have_upper;
    logic [SUM_W-1:0]       sum_centre;
    logic [SUM_W-1:0]       sum_lower;
    logic [SUM_W-1:0]       sum_upper;
    logic [AVG_COUNT_W-1:0] count;
    logic [SKEW_W-1:0]      steps;
    logic [SKEW_W-1:0]      code;
  } search_t;

  // Code on the receiver: the first point still to measure, else the centre
  function automatic logic [SKEW_W-1:0] drive_code(
      input logic active, input logic [SKEW_W-1:0] centre, input logic have_centre,
      input logic have_lower, input logic have_upper);
    logic [SKEW_W-1:0] code;
    code = centre;
    if (active && have_centre) begin
      if ((centre != CODE_LOW) && !have_lower) begin
        code = centre - 1'b1;
      end else if ((centre != CODE_HIGH) && !have_upper) begin
        code = centre + 1'b1;
      end
    end
    return code;
  endfunction

  // ---------------------------------------------------------------------------
  // Window freshness
  // ---------------------------------------------------------------------------
  logic [SEQ_W-1:0] base_seq_q;
  logic             seq_check_q;
  logic [SEQ_W-1:0] opened_since;
  logic [SEQ_W-1:0] result_age;
  logic             result_stale;

  assign opened_since = fe_next_seq - base_seq_q;
  assign result_age   = solver_result.tag.seq - base_seq_q;
  assign result_stale = seq_check_q && (result_age >= SEQ_HALF);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_seq_q <= '0;
    end else if (seq_fe_blank_start) begin
      base_seq_q <= fe_next_seq;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_check_q <= 1'b0;
    end else if (seq_fe_blank_start) begin
      seq_check_q <= 1'b1;
    end else if (opened_since >= SEQ_ARM) begin
      seq_check_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Result intake
  // ---------------------------------------------------------------------------
  logic                   result_usable;
  logic [AVG_COUNT_W-1:0] count_last;
  logic [    SUM_W+1-1:0] margin;

  assign result_usable = solver_result.valid
                      && !solver_result.jacobian
                      && (solver_result.status inside {RES_OK, RES_RESIDUAL, RES_BLOCK_STEP})
                      && seq_ctrl_obs_settled
                      && (solver_result.tag.elem == seq_ctrl_obs_elem)
                      && !result_stale;

  assign count_last = ~(AVG_COUNT_W'('1) << cfg.skew_avg_log2);
  assign margin = (SUM_W + 1)'(cfg.skew_margin);

  // ---------------------------------------------------------------------------
  // Elements
  // ---------------------------------------------------------------------------
  for (genvar e = 0; e < NUM_ELEMENTS; e++) begin : g_element
    search_t                search_q;
    search_t                search_d;
    logic                   search_we;
    logic                   done_d;
    logic                   done_q;
    logic                   lower_exists;
    logic                   upper_exists;
    logic                   need_centre;
    logic                   need_lower;
    logic                   need_upper;
    logic                   measuring;
    logic                   take;
    logic                   decide;
    logic    [   SUM_W-1:0] sum_point;
    logic    [   SUM_W-1:0] sum_next;
    logic                   point_full;
    logic    [   SUM_W-1:0] avg_centre;
    logic    [   SUM_W-1:0] avg_lower;
    logic    [   SUM_W-1:0] avg_upper;
    logic    [ SUM_W+1-1:0] threshold;
    logic                   lower_wins;
    logic                   upper_wins;
    logic                   move_up;
    logic                   budget_spent;

    assign lower_exists = (search_q.centre != CODE_LOW);
    assign upper_exists = (search_q.centre != CODE_HIGH);
    assign need_centre  = !search_q.have_centre;
    assign need_lower   = lower_exists && !search_q.have_lower;
    assign need_upper   = upper_exists && !search_q.have_upper;
    assign measuring    = need_centre || need_lower || need_upper;

    // Sum of the point under measurement, centre first
    always_comb begin
      if (need_centre) begin
        sum_point = search_q.sum_centre;
      end else if (need_lower) begin
        sum_point = search_q.sum_lower;
      end else begin
        sum_point = search_q.sum_upper;
      end
    end

    assign take = search_q.active
               && measuring
               && result_usable
               && (solver_result.tag.elem == ELEM_W'(unsigned'(e)));

    assign decide = search_q.active && !measuring;
    assign sum_next = sum_point + SUM_W'(solver_result.rho2);
    assign point_full = (search_q.count >= count_last);

    // Averages and comparison
    // The averages keep the width of the sums, because SKEW_AVG_LOG2 may be
    // lowered after a point was summed over more results than it now names.
    assign avg_centre = search_q.sum_centre >> cfg.skew_avg_log2;
    assign avg_lower = search_q.sum_lower >> cfg.skew_avg_log2;
    assign avg_upper = search_q.sum_upper >> cfg.skew_avg_log2;
    assign threshold = {1'b0, avg_centre} + margin;

    assign lower_wins = lower_exists && ({1'b0, avg_lower} > threshold);
    assign upper_wins = upper_exists && ({1'b0, avg_upper} > threshold);
    assign move_up = upper_wins && (!lower_wins || (avg_upper > avg_lower));
    assign budget_spent = (STEP_W'(search_q.steps) + 1'b1) >= STEP_W'(cfg.skew_budget);

    // Next state
    always_comb begin
      search_d  = search_q;
      search_we = 1'b0;
      done_d    = 1'b0;

      if (seq_skew_start[e]) begin
        search_d        = '0;
        search_d.held   = 1'b1;
        search_d.active = (cfg.skew_budget != '0);
        search_d.centre = cfg.skew_start[e];
        search_we       = 1'b1;
        done_d          = (cfg.skew_budget == '0);

      end else if (seq_ctrl_mode[e] != MODE_SKEW) begin
        // Stopped by a disable
        search_d.active = 1'b0;
        search_d.held   = search_q.held && (seq_ctrl_mode[e] != MODE_DISABLED);
        search_we       = search_q.active || (search_q.held && !search_d.held);

      end else if (take) begin
        search_d.count = point_full ? '0 : search_q.count + 1'b1;
        if (need_centre) begin
          search_d.sum_centre  = sum_next;
          search_d.have_centre = point_full;
        end else if (need_lower) begin
          search_d.sum_lower  = sum_next;
          search_d.have_lower = point_full;
        end else begin
          search_d.sum_upper  = sum_next;
          search_d.have_upper = point_full;
        end
        search_we = 1'b1;

      end else if (decide) begin
        if (!(lower_wins || upper_wins)) begin
          search_d.active = 1'b0;
          done_d          = 1'b1;
        end else begin
          // The old centre becomes the neighbour behind the move
          if (move_up) begin
            search_d.centre     = search_q.centre + 1'b1;
            search_d.sum_lower  = search_q.sum_centre;
            search_d.sum_centre = search_q.sum_upper;
            search_d.sum_upper  = '0;
            search_d.have_lower = 1'b1;
            search_d.have_upper = 1'b0;
          end else begin
            search_d.centre     = search_q.centre - 1'b1;
            search_d.sum_upper  = search_q.sum_centre;
            search_d.sum_centre = search_q.sum_lower;
            search_d.sum_lower  = '0;
            search_d.have_upper = 1'b1;
            search_d.have_lower = 1'b0;
          end
          search_d.have_centre = 1'b1;
          search_d.steps       = search_q.steps + 1'b1;
          search_d.active      = !budget_spent;
          done_d               = budget_spent;
        end
        search_we = 1'b1;
      end

      search_d.code = drive_code(
        search_d.active,
        search_d.centre,
        search_d.have_centre,
        search_d.have_lower,
        search_d.have_upper
      );
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        search_q        <= '0;
        search_q.centre <= SKEW_W'(RESET_SKEW_START);
        search_q.code   <= SKEW_W'(RESET_SKEW_START);
      end else if (search_we) begin
        search_q <= search_d;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        done_q <= 1'b0;
      end else begin
        done_q <= done_d;
      end
    end

    // A code not set by a search follows the start register
    assign skew_seq_code[e] = search_q.held ? search_q.code : cfg.skew_start[e];

    assign skew_seq_done[e] = done_q;
  end

endmodule
