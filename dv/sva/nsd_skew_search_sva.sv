// =============================================================================
// nsd_skew_search_sva.sv
// Bound assertions of the skew search
// =============================================================================

module nsd_skew_search_sva
  import nsd_pkg::*;
  import nsd_reg_pkg::RESET_SKEW_START;
#(
    parameter int NUM_ELEMENTS = 1
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    input mode_e   [NUM_ELEMENTS-1:0] seq_ctrl_mode,
    input logic    [NUM_ELEMENTS-1:0] seq_skew_start,
    input logic    [      ELEM_W-1:0] seq_ctrl_obs_elem,
    input logic                       seq_ctrl_obs_settled,
    input result_t                    solver_result,

    input logic [NUM_ELEMENTS-1:0][SKEW_W-1:0] skew_seq_code,
    input logic [NUM_ELEMENTS-1:0]             skew_seq_done
);

  logic first_cycle_q;
  logic usable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_cycle_q <= 1'b1;
    end else begin
      first_cycle_q <= 1'b0;
    end
  end

  // Freshness is left out here, so this is the superset of taken results
  assign usable = solver_result.valid && !solver_result.jacobian
               && (solver_result.status inside {RES_OK, RES_RESIDUAL, RES_BLOCK_STEP})
               && seq_ctrl_obs_settled && (solver_result.tag.elem == seq_ctrl_obs_elem);

  for (genvar e = 0; e < NUM_ELEMENTS; e++) begin : g_element
    logic  [SKEW_W-1:0] code_q;
    mode_e              mode_q;
    logic               start_q;
    logic  [SKEW_W-1:0] start_code_q;
    logic               result_q;
    logic               result_qq;
    logic               usable_e;
    int                 change;

    assign usable_e = usable && (solver_result.tag.elem == ELEM_W'(unsigned'(e)));
    assign change   = int'(skew_seq_code[e]) - int'(code_q);

    // Explicit flops, because the simulator shares one $past history between
    // the iterations of a generate loop.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        code_q    <= SKEW_W'(RESET_SKEW_START);
        mode_q    <= MODE_DISABLED;
        start_q   <= 1'b0;
        start_code_q <= '0;
        result_q  <= 1'b0;
        result_qq <= 1'b0;
      end else begin
        code_q    <= skew_seq_code[e];
        mode_q    <= seq_ctrl_mode[e];
        start_q   <= seq_skew_start[e];
        start_code_q <= cfg.skew_start[e];
        result_q  <= usable_e;
        result_qq <= result_q;
      end
    end

    // Outside a search the code is the start register's
    a_disabled_follows_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        (mode_q == MODE_DISABLED) && (seq_ctrl_mode[e] == MODE_DISABLED)
        |-> skew_seq_code[e] == cfg.skew_start[e]);

    a_start_code :
    assert property (@(posedge clk) disable iff (!rst_n)
        start_q |-> skew_seq_code[e] == start_code_q);

    // In a search the code moves only after a result of its element, by at
    // most two codes (lower neighbour to upper neighbour)
    a_search_moves_on_result :
    assert property (@(posedge clk) disable iff (!rst_n)
        !first_cycle_q && (seq_ctrl_mode[e] == MODE_SKEW) && (mode_q == MODE_SKEW) && !start_q
        && (skew_seq_code[e] != code_q) |-> result_q || result_qq);

    a_search_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        !first_cycle_q && (seq_ctrl_mode[e] == MODE_SKEW) && (mode_q == MODE_SKEW) && !start_q
        |-> (change >= -2) && (change <= 2));

    a_done_in_skew :
    assert property (@(posedge clk) disable iff (!rst_n)
        skew_seq_done[e] |-> (mode_q == MODE_SKEW) || start_q);

    a_done_once :
    assert property (@(posedge clk) disable iff (!rst_n) skew_seq_done[e] |=> !skew_seq_done[e]);

    c_search_done :
    cover property (@(posedge clk) disable iff (!rst_n) skew_seq_done[e] && !start_q);

    c_search_moved :
    cover property (@(posedge clk) disable iff (!rst_n)
        (seq_ctrl_mode[e] == MODE_SKEW) && (mode_q == MODE_SKEW) && (skew_seq_code[e] != code_q));
  end

endmodule

bind nsd_core nsd_skew_search_sva #(
    .NUM_ELEMENTS(NUM_ELEMENTS)
) u_skew_search_sva (
    .clk                 (clk),
    .rst_n               (rst_n_sync),
    .cfg                 (regs_cfg),
    .seq_ctrl_mode       (seq_ctrl_mode),
    .seq_skew_start      (seq_skew_start),
    .seq_ctrl_obs_elem   (seq_ctrl_obs_elem),
    .seq_ctrl_obs_settled(seq_ctrl_obs_settled),
    .solver_result       (solver_result),
    .skew_seq_code       (skew_seq_code),
    .skew_seq_done       (skew_seq_done)
);
