// =============================================================================
// nsd_steps_harness.sv
// Proof harness for code steps and bounds
// =============================================================================

module nsd_steps_harness
  import nsd_pkg::*;
#(
    parameter int NUM_ELEMENTS = 2
) (
    input logic clk
);

  localparam int HALF_CODE = 2 ** (CODE_FRAC - 1);
  localparam int DELTA_MAX = 4;

  // ---------------------------------------------------------------------------
  // Controller with free inputs
  // ---------------------------------------------------------------------------
  logic                                        rst_n;
  cfg_t                                        cfg;
  mode_e        [NUM_ELEMENTS-1:0]             seq_ctrl_mode;
  logic         [NUM_ELEMENTS-1:0]             seq_ctrl_enable;
  logic         [NUM_ELEMENTS-1:0][CODE_W-1:0] dac_i;
  logic         [NUM_ELEMENTS-1:0][CODE_W-1:0] dac_q;
  logic         [NUM_ELEMENTS-1:0]             dac_load;
  bank_status_t [NUM_ELEMENTS-1:0]             ctrl_bank_status;
  ctrl_event_t                                 ctrl_event;

  nsd_ctrl_formal #(
      .NUM_ELEMENTS(NUM_ELEMENTS)
  ) u_ctrl (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .seq_ctrl_mode    (seq_ctrl_mode),
      .seq_ctrl_enable  (seq_ctrl_enable),
      .dac_i            (dac_i),
      .dac_q            (dac_q),
      .dac_load         (dac_load),
      .ctrl_bank_status (ctrl_bank_status),
      .ctrl_event       (ctrl_event)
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
