// =============================================================================
// nsd_steps_harness.sv
// Proof harness for code steps and bounds
// =============================================================================

module nsd_steps_harness
  import nsd_pkg::*;
#(
    parameter int NUM_ELEMENTS = 2
) (
    input logic clk,

    input cfg_t                       cfg,
    input result_t                    solver_result,
    input logic                       solver_jac_ready,
    input logic    [       SEQ_W-1:0] fe_next_seq,
    input mode_e   [NUM_ELEMENTS-1:0] seq_ctrl_mode,
    input logic    [NUM_ELEMENTS-1:0] seq_ctrl_enable,
    input logic    [NUM_ELEMENTS-1:0] seq_ctrl_ident_start,
    input logic    [NUM_ELEMENTS-1:0] seq_ctrl_abandon,
    input logic    [NUM_ELEMENTS-1:0] seq_ctrl_grant,
    input logic    [      ELEM_W-1:0] seq_ctrl_obs_elem,
    input logic                       seq_ctrl_obs_settled
);

  localparam int HALF_CODE = 2 ** (CODE_FRAC - 1);
  localparam int DELTA_MAX = 4;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  logic started = 1'b0;
  logic rst_n;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // ---------------------------------------------------------------------------
  // Controller
  // ---------------------------------------------------------------------------
  jac_req_t                                         ctrl_jac_req;
  logic         [NUM_ELEMENTS-1:0]                  ctrl_seq_ident_done;
  logic         [NUM_ELEMENTS-1:0]                  ctrl_seq_ident_fail;
  logic         [NUM_ELEMENTS-1:0]                  ctrl_seq_converge;
  logic         [NUM_ELEMENTS-1:0]                  ctrl_seq_rollback;
  logic         [NUM_ELEMENTS-1:0]                  ctrl_seq_park;
  logic         [NUM_ELEMENTS-1:0]                  ctrl_seq_load_pending;
  logic         [NUM_ELEMENTS-1:0]                  ctrl_seq_restore_pending;
  logic                                             ctrl_seq_busy;
  logic                                             ctrl_seq_jac_pending;
  logic         [NUM_ELEMENTS-1:0][     CODE_W-1:0] dac_i;
  logic         [NUM_ELEMENTS-1:0][     CODE_W-1:0] dac_q;
  logic         [NUM_ELEMENTS-1:0]                  dac_load;
  bank_status_t [NUM_ELEMENTS-1:0]                  ctrl_bank_status;
  logic         [NUM_ELEMENTS-1:0][EVENT_CNT_W-1:0] ctrl_load_count;
  ctrl_event_t                                      ctrl_event;

  nsd_coef_ctrl #(
      .NUM_ELEMENTS(NUM_ELEMENTS)
  ) u_coef_ctrl (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg                     (cfg),
      .solver_result           (solver_result),
      .ctrl_jac_req            (ctrl_jac_req),
      .solver_jac_ready        (solver_jac_ready),
      .fe_next_seq             (fe_next_seq),
      .seq_ctrl_mode           (seq_ctrl_mode),
      .seq_ctrl_enable         (seq_ctrl_enable),
      .seq_ctrl_ident_start    (seq_ctrl_ident_start),
      .seq_ctrl_abandon        (seq_ctrl_abandon),
      .seq_ctrl_grant          (seq_ctrl_grant),
      .seq_ctrl_obs_elem       (seq_ctrl_obs_elem),
      .seq_ctrl_obs_settled    (seq_ctrl_obs_settled),
      .ctrl_seq_ident_done     (ctrl_seq_ident_done),
      .ctrl_seq_ident_fail     (ctrl_seq_ident_fail),
      .ctrl_seq_converge       (ctrl_seq_converge),
      .ctrl_seq_rollback       (ctrl_seq_rollback),
      .ctrl_seq_park           (ctrl_seq_park),
      .ctrl_seq_load_pending   (ctrl_seq_load_pending),
      .ctrl_seq_restore_pending(ctrl_seq_restore_pending),
      .ctrl_seq_busy           (ctrl_seq_busy),
      .ctrl_seq_jac_pending    (ctrl_seq_jac_pending),
      .dac_i                   (dac_i),
      .dac_q                   (dac_q),
      .dac_load                (dac_load),
      .ctrl_bank_status        (ctrl_bank_status),
      .ctrl_load_count         (ctrl_load_count),
      .ctrl_event              (ctrl_event)
  );

  // ---------------------------------------------------------------------------
  // Register rules
  // ---------------------------------------------------------------------------
  // Bounds, step limit, delta, start codes and the track hysteresis change
  // only while no element is enabled. Enable is issued only for a start code
  // inside the bounds and bounds at least 2 delta apart.
  logic [NUM_ELEMENTS-1:0] active;
  logic [NUM_ELEMENTS-1:0] active_prev;
  cfg_t                    cfg_prev;

  always @(posedge clk) begin
    if (!rst_n) begin
      active <= '0;
    end else begin
      for (int e = 0; e < NUM_ELEMENTS; e++) begin
        if (seq_ctrl_enable[e]) begin
          active[e] <= 1'b1;
        end else if (seq_ctrl_mode[e] == MODE_DISABLED) begin
          active[e] <= 1'b0;
        end
      end
    end
    active_prev <= active;
    cfg_prev    <= cfg;
  end

  int delta;

  assign delta = 1 << ((cfg.delta_log2 > 3'(unsigned'(DELTA_MAX))) ? DELTA_MAX : int'(cfg.delta_log2));

  always_comb begin
    if (rst_n && |active) begin
      assume (cfg.code_min_i == cfg_prev.code_min_i);
      assume (cfg.code_max_i == cfg_prev.code_max_i);
      assume (cfg.code_min_q == cfg_prev.code_min_q);
      assume (cfg.code_max_q == cfg_prev.code_max_q);
      assume (cfg.step_max == cfg_prev.step_max);
      assume (cfg.delta_log2 == cfg_prev.delta_log2);
      assume (cfg.track_hyst == cfg_prev.track_hyst);
      assume (cfg.start_i == cfg_prev.start_i);
      assume (cfg.start_q == cfg_prev.start_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  for (genvar e = 0; e < NUM_ELEMENTS; e++) begin : g_elem
    logic [CODE_W-1:0] code_i_prev;
    logic [CODE_W-1:0] code_q_prev;
    int                step_i;
    int                step_q;
    int                res_limit;
    int                res_i;
    int                res_q;

    always @(posedge clk) begin
      code_i_prev <= ctrl_bank_status[e].code_i;
      code_q_prev <= ctrl_bank_status[e].code_q;
    end

    assign step_i    = int'(ctrl_bank_status[e].code_i) - int'(code_i_prev);
    assign step_q    = int'(ctrl_bank_status[e].code_q) - int'(code_q_prev);
    assign res_limit = HALF_CODE + int'(cfg.track_hyst);
    assign res_i     = int'(ctrl_bank_status[e].res_i);
    assign res_q     = int'(ctrl_bank_status[e].res_q);

    always_comb begin
      if (seq_ctrl_enable[e]) begin
        assume (cfg.start_i[e] >= cfg.code_min_i && cfg.start_i[e] <= cfg.code_max_i);
        assume (cfg.start_q[e] >= cfg.code_min_q && cfg.start_q[e] <= cfg.code_max_q);
        assume (int'(cfg.code_max_i) - int'(cfg.code_min_i) >= 2 * delta);
        assume (int'(cfg.code_max_q) - int'(cfg.code_min_q) >= 2 * delta);
      end
    end

    always_comb begin
      if (rst_n) begin
        // Committed codes within bounds
        if (active[e]) begin
          assert (ctrl_bank_status[e].code_i >= cfg.code_min_i);
          assert (ctrl_bank_status[e].code_i <= cfg.code_max_i);
          assert (ctrl_bank_status[e].code_q >= cfg.code_min_q);
          assert (ctrl_bank_status[e].code_q <= cfg.code_max_q);
        end

        // Last-good codes within bounds
        if (active[e]) begin
          assert (ctrl_bank_status[e].good_i >= cfg.code_min_i);
          assert (ctrl_bank_status[e].good_i <= cfg.code_max_i);
          assert (ctrl_bank_status[e].good_q >= cfg.code_min_q);
          assert (ctrl_bank_status[e].good_q <= cfg.code_max_q);
        end

        // Update steps within step_max, rollback excepted
        if (active[e] && ctrl_event.update && !ctrl_event.rollback
            && ctrl_event.elem == ELEM_W'(unsigned'(e))) begin
          assert (step_i <= int'(cfg.step_max) && step_i >= -int'(cfg.step_max));
          assert (step_q <= int'(cfg.step_max) && step_q >= -int'(cfg.step_max));
        end

        // Residuals within 0.5 + h
        if (active[e]) begin
          assert (res_i <= res_limit && res_i >= -res_limit);
          assert (res_q <= res_limit && res_q >= -res_limit);
        end

        // Loaded DAC codes within bounds
        if (active[e] && active_prev[e] && dac_load[e]) begin
          assert (dac_i[e] >= cfg.code_min_i && dac_i[e] <= cfg.code_max_i);
          assert (dac_q[e] >= cfg.code_min_q && dac_q[e] <= cfg.code_max_q);
        end
      end
    end
  end

endmodule
