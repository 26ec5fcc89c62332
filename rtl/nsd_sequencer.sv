// =============================================================================
// nsd_sequencer.sv
// Run and hold, element modes, load grants, window enable
// =============================================================================

module nsd_sequencer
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

    input logic tx_en,
    input logic load_strobe,

    input logic     fe_seq_busy,
    input logic     qual_seq_busy,
    input logic     corr_seq_busy,
    input logic     solver_busy,
    input logic     solver_seq_solve_start,
    input logic     solver_seq_job_start,
    // Only the valid bits count, as activity during a drain.
    /* verilator lint_off UNUSEDSIGNAL */
    input verdict_t qual_verdict,
    input result_t  solver_result,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [NUM_ELEMENTS-1:0] ctrl_seq_ident_done,
    input logic [NUM_ELEMENTS-1:0] ctrl_seq_ident_fail,
    input logic [NUM_ELEMENTS-1:0] ctrl_seq_converge,
    input logic [NUM_ELEMENTS-1:0] ctrl_seq_rollback,
    input logic [NUM_ELEMENTS-1:0] ctrl_seq_park,
    input logic [NUM_ELEMENTS-1:0] ctrl_seq_load_pending,
    input logic [NUM_ELEMENTS-1:0] ctrl_seq_restore_pending,
    input logic                    ctrl_seq_busy,
    input logic                    ctrl_seq_jac_pending,

    input logic [NUM_ELEMENTS-1:0][SKEW_W-1:0] skew_seq_code,
    input logic [NUM_ELEMENTS-1:0]             skew_seq_done,

    output mode_e [NUM_ELEMENTS-1:0] seq_ctrl_mode,
    output logic  [NUM_ELEMENTS-1:0] seq_ctrl_enable,
    output logic  [NUM_ELEMENTS-1:0] seq_ctrl_ident_start,
    output logic  [NUM_ELEMENTS-1:0] seq_ctrl_abandon,
    output logic  [NUM_ELEMENTS-1:0] seq_ctrl_grant,
    output logic  [      ELEM_W-1:0] seq_ctrl_obs_elem,
    output logic                     seq_ctrl_obs_settled,
    output logic  [NUM_ELEMENTS-1:0] seq_skew_start,

    output logic              seq_fe_win_en,
    output logic [ELEM_W-1:0] seq_fe_elem,
    output logic              seq_fe_blank_start,
    output logic              seq_fe_look_en,

    output logic [ELEM_W-1:0] obs_sel,
    output logic [SKEW_W-1:0] obs_skew,

    output seq_status_t                    seq_status,
    output logic        [NUM_ELEMENTS-1:0] seq_enable_refused
);

  localparam int IDLE_CONFIRM = 4;
  localparam int IDLE_CNT_W = $clog2(IDLE_CONFIRM);
  localparam int TX_LOW_CNT_W = 8;
  localparam int SPAN_W = CODE_W + 1;
  localparam int DWELL_W = 8;
  localparam int SETTLE_W = 10;

  localparam logic [IDLE_CNT_W-1:0] IDLE_LAST = IDLE_CNT_W'(IDLE_CONFIRM - 1);
  localparam logic [SPAN_W-1:0] SPAN_TWO = SPAN_W'(2);

  // ---------------------------------------------------------------------------
  // TX-off sampling
  // ---------------------------------------------------------------------------
  logic                    tx_low_q;
  logic [TX_LOW_CNT_W-1:0] tx_low_count_q;
  logic                    tx_low_count_en;
  logic                    load_opportunity;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_low_q <= 1'b1;
    end else begin
      tx_low_q <= ~tx_en;
    end
  end

  assign tx_low_count_en = tx_en || (tx_low_count_q != '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_low_count_q <= '0;
    end else if (tx_low_count_en) begin
      tx_low_count_q <= tx_en ? '0 : tx_low_count_q + 1'b1;
    end
  end

  assign load_opportunity = (!tx_en && (tx_low_count_q >= cfg.load_guard))
                         || (load_strobe && cfg.boundary_load_en);

  // ---------------------------------------------------------------------------
  // Global state
  // ---------------------------------------------------------------------------
  run_state_e                  run_state_q;
  run_state_e                  run_state_d;
  logic                        hold_request;
  logic                        engine_idle;
  logic       [IDLE_CNT_W-1:0] idle_count_q;
  logic                        idle_count_en;
  logic                        idle_counting;
  logic                        idle_confirmed;
  logic                        win_en_q;
  logic                        look_en_q;
  logic                        hold_entry_q;
  logic                        switch_pending_q;
  logic                        switch_pending_d;

  assign hold_request = tx_low_q || cfg.freeze;

  // A unit can raise its busy output a cycle or two after the pulse it takes
  // over from, so a drain ends only after IDLE_CONFIRM idle cycles in a row.

  assign engine_idle = !(fe_seq_busy
                      || qual_seq_busy
                      || corr_seq_busy
                      || qual_verdict.valid
                      || solver_busy
                      || solver_seq_solve_start
                      || solver_seq_job_start
                      || solver_result.valid
                      || ctrl_seq_busy
                      || ctrl_seq_jac_pending);

  assign idle_counting = (run_state_q == RUN_DRAIN) || switch_pending_q;
  assign idle_confirmed = engine_idle && (idle_count_q == IDLE_LAST);

  always_comb begin
    run_state_d = run_state_q;
    case (run_state_q)
      RUN_RUN: begin
        if (hold_request) begin
          run_state_d = RUN_DRAIN;
        end
      end
      RUN_DRAIN: begin
        if (idle_confirmed) begin
          run_state_d = RUN_HOLD;
        end
      end
      RUN_HOLD: begin
        if (!hold_request) begin
          run_state_d = RUN_RUN;
        end
      end
      default: begin
        run_state_d = RUN_HOLD;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_state_q  <= RUN_HOLD;
      win_en_q     <= 1'b0;
      look_en_q    <= 1'b0;
      hold_entry_q <= 1'b0;
    end else begin
      run_state_q  <= run_state_d;
      win_en_q     <= (run_state_d == RUN_RUN) && !switch_pending_d;
      look_en_q    <= (run_state_d == RUN_RUN);
      hold_entry_q <= (run_state_q == RUN_DRAIN) && (run_state_d == RUN_HOLD);
    end
  end

  // Idle run in a drain or before a switch
  assign idle_count_en = idle_counting || (idle_count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_count_q <= '0;
    end else if (idle_count_en) begin
      if (idle_counting && engine_idle && (idle_count_q != IDLE_LAST)) begin
        idle_count_q <= idle_count_q + 1'b1;
      end else begin
        idle_count_q <= '0;
      end
    end
  end

  assign seq_fe_win_en = win_en_q;
  assign seq_fe_look_en = look_en_q;

  // ---------------------------------------------------------------------------
  // Enable checks
  // ---------------------------------------------------------------------------
  logic [SPAN_W-1:0] twice_delta;
  logic              range_ok_i;
  logic              range_ok_q;

  assign twice_delta = SPAN_TWO << cfg.delta_log2;

  assign range_ok_i = (cfg.code_max_i >= cfg.code_min_i)
                   && ({1'b0, cfg.code_max_i - cfg.code_min_i} >= twice_delta);
  assign range_ok_q = (cfg.code_max_q >= cfg.code_min_q)
                   && ({1'b0, cfg.code_max_q - cfg.code_min_q} >= twice_delta);

  // ---------------------------------------------------------------------------
  // Observation state
  // ---------------------------------------------------------------------------
  logic [      ELEM_W-1:0] obs_sel_q;
  logic [      ELEM_W-1:0] obs_sel_d;
  logic [      SKEW_W-1:0] obs_skew_q;
  logic [      SKEW_W-1:0] obs_skew_d;
  logic                    blank_start_q;
  logic                    settled_q;
  logic [    SETTLE_W-1:0] settle_left_q;
  logic [    SETTLE_W-1:0] settle_left_d;
  logic                    switched_q;
  logic                    switch_exec;

  // ---------------------------------------------------------------------------
  // Element modes and grants
  // ---------------------------------------------------------------------------
  logic [NUM_ELEMENTS-1:0] elem_active;
  logic [NUM_ELEMENTS-1:0] alarm_event;
  logic [NUM_ELEMENTS-1:0] elem_observed;

  for (genvar e = 0; e < NUM_ELEMENTS; e++) begin : g_element
    localparam logic [ELEM_W-1:0] ELEM = ELEM_W'(e);

    mode_e mode_q;
    mode_e mode_d;
    logic  enable_seen_q;
    logic  ident_wait_q;
    logic  ident_wait_d;
    logic  ident_active_q;
    logic  ident_active_d;
    logic  refused_q;
    logic  refused_d;
    logic  observed;
    logic  working;
    logic  enable_cmd;
    logic  skew_start_cmd;
    logic  ident_start_cmd;
    logic  abandon_cmd;
    logic  start_ok;
    logic  load_allowed;
    logic  grant_d;
    logic  enable_cmd_q;
    logic  skew_start_cmd_q;
    logic  ident_start_cmd_q;
    logic  abandon_cmd_q;
    logic  grant_q;

    assign start_ok = range_ok_i
                   && range_ok_q
                   && (cfg.start_i[e] >= cfg.code_min_i)
                   && (cfg.start_i[e] <= cfg.code_max_i)
                   && (cfg.start_q[e] >= cfg.code_min_q)
                   && (cfg.start_q[e] <= cfg.code_max_q);

    assign observed = elem_observed[e] && settled_q && !switch_pending_q;
    assign working = (mode_q == MODE_IDENTIFY) || (mode_q == MODE_ADAPT) || (mode_q == MODE_TRACK);

    // Mode transitions, highest priority first
    always_comb begin
      mode_d          = mode_q;
      ident_wait_d    = ident_wait_q;
      ident_active_d  = ident_active_q;
      refused_d       = refused_q && cfg.enable[e];
      enable_cmd      = 1'b0;
      skew_start_cmd  = 1'b0;
      ident_start_cmd = 1'b0;
      abandon_cmd     = 1'b0;

      if (!cfg.enable[e]) begin
        if (mode_q != MODE_DISABLED) begin
          mode_d         = MODE_DISABLED;
          abandon_cmd    = ident_active_q && !ctrl_seq_ident_done[e];
          ident_wait_d   = 1'b0;
          ident_active_d = 1'b0;
        end
      end else if (mode_q == MODE_DISABLED) begin
        if (!enable_seen_q) begin
          if (start_ok) begin
            mode_d         = cfg.skew_en ? MODE_SKEW : MODE_IDENTIFY;
            enable_cmd     = 1'b1;
            skew_start_cmd = cfg.skew_en;
            ident_wait_d   = !cfg.skew_en;
            ident_active_d = 1'b0;
          end else begin
            refused_d = 1'b1;
          end
        end
      end else if (((mode_q == MODE_ADAPT) || (mode_q == MODE_TRACK)) && ctrl_seq_park[e]) begin
        mode_d         = MODE_PARKED;
        ident_wait_d   = 1'b0;
        ident_active_d = 1'b0;
      end else if ((mode_q == MODE_IDENTIFY) && ctrl_seq_ident_done[e]) begin
        mode_d         = MODE_ADAPT;
        ident_wait_d   = 1'b0;
        ident_active_d = 1'b0;
      end else if (((mode_q == MODE_ADAPT) || (mode_q == MODE_TRACK)) && ctrl_seq_rollback[e]) begin
        mode_d       = MODE_IDENTIFY;
        ident_wait_d = 1'b1;
      end else if ((mode_q == MODE_ADAPT) && ctrl_seq_converge[e]) begin
        mode_d = MODE_TRACK;
      end else if ((mode_q == MODE_SKEW) && skew_seq_done[e]) begin
        mode_d       = MODE_IDENTIFY;
        ident_wait_d = 1'b1;
      end else if (working && cfg.skew_cmd[e]) begin
        mode_d         = MODE_SKEW;
        skew_start_cmd = 1'b1;
        abandon_cmd    = ident_active_q;
        ident_wait_d   = 1'b0;
        ident_active_d = 1'b0;
      end else if (cfg.freeze && ident_active_q) begin
        abandon_cmd    = 1'b1;
        ident_wait_d   = 1'b1;
        ident_active_d = 1'b0;
      end else if ((mode_q == MODE_IDENTIFY) && ident_wait_q && !cfg.freeze && observed) begin
        ident_start_cmd = 1'b1;
        ident_wait_d    = 1'b0;
        ident_active_d  = 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mode_q            <= MODE_DISABLED;
        enable_seen_q     <= 1'b0;
        ident_wait_q      <= 1'b0;
        ident_active_q    <= 1'b0;
        refused_q         <= 1'b0;
        enable_cmd_q      <= 1'b0;
        skew_start_cmd_q  <= 1'b0;
        ident_start_cmd_q <= 1'b0;
        abandon_cmd_q     <= 1'b0;
      end else begin
        mode_q            <= mode_d;
        enable_seen_q     <= cfg.enable[e];
        ident_wait_q      <= ident_wait_d;
        ident_active_q    <= ident_active_d;
        refused_q         <= refused_d;
        enable_cmd_q      <= enable_cmd;
        skew_start_cmd_q  <= skew_start_cmd;
        ident_start_cmd_q <= ident_start_cmd;
        abandon_cmd_q     <= abandon_cmd;
      end
    end

    // Load grant
    assign load_allowed = ctrl_seq_restore_pending[e]
                       || !(cfg.freeze || (mode_q == MODE_DISABLED) || (mode_q == MODE_PARKED));

    // load_pending falls only in the cycle after a grant, so a grant is never
    // repeated in the next cycle.
    assign grant_d = load_opportunity && ctrl_seq_load_pending[e] && load_allowed && !grant_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        grant_q <= 1'b0;
      end else begin
        grant_q <= grant_d;
      end
    end

    assign elem_observed[e] = (obs_sel_q == ELEM);
    assign elem_active[e] = working || (mode_q == MODE_SKEW);
    assign alarm_event[e] = ctrl_seq_ident_fail[e] || ctrl_seq_rollback[e] || ctrl_seq_park[e];

    assign seq_ctrl_mode[e] = mode_q;
    assign seq_ctrl_enable[e] = enable_cmd_q;
    assign seq_skew_start[e] = skew_start_cmd_q;
    assign seq_ctrl_ident_start[e] = ident_start_cmd_q;
    assign seq_ctrl_abandon[e] = abandon_cmd_q;
    assign seq_ctrl_grant[e] = grant_q;
    assign seq_enable_refused[e] = refused_q;
  end

  // ---------------------------------------------------------------------------
  // Dwell
  // ---------------------------------------------------------------------------
  logic [     DWELL_W-1:0] dwell_results_q;
  logic [     DWELL_W-1:0] dwell_windows_q;
  logic [     DWELL_W-1:0] results_limit;
  logic [     DWELL_W-1:0] windows_limit;
  logic                    obs_result;
  logic                    obs_verdict;
  logic                    dwell_end;
  logic                    dwell_clear;
  logic [NUM_ELEMENTS-1:0] elem_ready;

  assign elem_ready = elem_active & ~ctrl_seq_load_pending;

  assign obs_result = solver_result.valid && !solver_result.jacobian
                   && (solver_result.tag.elem == obs_sel_q);
  assign obs_verdict = qual_verdict.valid && (qual_verdict.tag.elem == obs_sel_q);

  // A zero limit acts as one
  assign results_limit = (cfg.dwell_results == '0) ? DWELL_W'(1) : cfg.dwell_results;
  assign windows_limit = (cfg.dwell_windows == '0) ? DWELL_W'(1) : cfg.dwell_windows;

  assign dwell_end = (run_state_q == RUN_RUN)
                  && !switch_pending_q
                  && ((dwell_results_q >= results_limit)
                   || (dwell_windows_q >= windows_limit)
                   || (|(ctrl_seq_load_pending & elem_observed) && |(elem_ready & ~elem_observed))
                   || !(|(elem_active & elem_observed)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dwell_results_q <= '0;
      dwell_windows_q <= '0;
    end else if (dwell_clear) begin
      dwell_results_q <= '0;
      dwell_windows_q <= '0;
    end else begin
      if (obs_result && (dwell_results_q != '1)) begin
        dwell_results_q <= dwell_results_q + 1'b1;
      end
      if (obs_verdict && (dwell_windows_q != '1)) begin
        dwell_windows_q <= dwell_windows_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Next element
  // ---------------------------------------------------------------------------
  logic [NUM_ELEMENTS-1:0] pick_q;
  logic [NUM_ELEMENTS-1:0] pick_ready;
  logic [NUM_ELEMENTS-1:0] candidate;
  logic [NUM_ELEMENTS-1:0] pick_served;
  logic [      ELEM_W-1:0] rr_q;
  logic [      ELEM_W-1:0] target_q;
  logic [      ELEM_W-1:0] target;
  logic                    target_found;
  logic                    target_by_pick;
  logic                    last_pick_q;
  logic                    dwell_take;

  // Elements waiting for a load are taken only when no other is ready
  assign candidate  = (|elem_ready) ? elem_ready : elem_active;
  assign pick_ready = pick_q & candidate;

  // Round robin after its last element, overridden by a priority pick. A
  // pick never follows a pick, so repeated alarms cannot stop the rotation.
  always_comb begin
    target         = obs_sel_q;
    target_found   = 1'b0;
    target_by_pick = 1'b0;
    for (int element = NUM_ELEMENTS - 1; element >= 0; element--) begin
      if (candidate[element]) begin
        target       = ELEM_W'(unsigned'(element));
        target_found = 1'b1;
      end
    end
    for (int element = NUM_ELEMENTS - 1; element >= 0; element--) begin
      if (candidate[element] && (ELEM_W'(unsigned'(element)) > rr_q)) begin
        target = ELEM_W'(unsigned'(element));
      end
    end
    for (int element = NUM_ELEMENTS - 1; element >= 0; element--) begin
      if (pick_ready[element] && !last_pick_q) begin
        target         = ELEM_W'(unsigned'(element));
        target_found   = 1'b1;
        target_by_pick = 1'b1;
      end
    end
  end

  assign dwell_take  = dwell_end && target_found;
  assign dwell_clear = dwell_take || switch_exec;

  for (genvar e = 0; e < NUM_ELEMENTS; e++) begin : g_pick
    assign pick_served[e] = dwell_take && target_by_pick && (target == ELEM_W'(unsigned'(e)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pick_q[e] <= 1'b0;
      end else begin
        pick_q[e] <= alarm_event[e] || (pick_q[e] && elem_active[e] && !pick_served[e]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pick_q <= 1'b0;
    end else if (dwell_take) begin
      last_pick_q <= target_by_pick;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_q <= '0;
    end else if (dwell_take && !target_by_pick) begin
      rr_q <= target;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_q <= '0;
    end else if (dwell_take) begin
      target_q <= target;
    end
  end

  // ---------------------------------------------------------------------------
  // Switch
  // ---------------------------------------------------------------------------
  assign switch_exec = switch_pending_q && idle_confirmed;
  assign switch_pending_d = (switch_pending_q && !switch_exec)
                         || (dwell_take && (target != obs_sel_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      switch_pending_q <= 1'b0;
    end else begin
      switch_pending_q <= switch_pending_d;
    end
  end

  assign obs_sel_d = switch_exec ? target_q : obs_sel_q;

  always_comb begin
    obs_skew_d = skew_seq_code[0];
    for (int element = 1; element < NUM_ELEMENTS; element++) begin
      if (obs_sel_d == ELEM_W'(unsigned'(element))) begin
        obs_skew_d = skew_seq_code[element];
      end
    end
  end

  // The switch settles for settle_cycles, at least one cycle
  always_comb begin
    settle_left_d = settle_left_q;
    if (switch_exec) begin
      settle_left_d = (cfg.settle_cycles == '0) ? SETTLE_W'(1) : cfg.settle_cycles;
    end else if (settle_left_q != '0) begin
      settle_left_d = settle_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      obs_sel_q     <= '0;
      obs_skew_q    <= SKEW_W'(RESET_SKEW_START);
      blank_start_q <= 1'b0;
      settle_left_q <= '0;
      settled_q     <= 1'b0;
      switched_q    <= 1'b0;
    end else begin
      obs_sel_q     <= obs_sel_d;
      obs_skew_q    <= obs_skew_d;
      blank_start_q <= switch_exec || (obs_skew_d != obs_skew_q);
      settle_left_q <= settle_left_d;
      settled_q     <= (settle_left_d == '0);
      switched_q    <= switch_exec;
    end
  end

  assign obs_sel                = obs_sel_q;
  assign obs_skew               = obs_skew_q;
  assign seq_fe_elem            = obs_sel_q;
  assign seq_fe_blank_start     = blank_start_q;
  assign seq_ctrl_obs_elem      = obs_sel_q;
  assign seq_ctrl_obs_settled   = settled_q;

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  assign seq_status.run_state   = run_state_q;
  assign seq_status.obs_elem    = obs_sel_q;
  assign seq_status.obs_settled = settled_q;
  assign seq_status.hold_entry  = hold_entry_q;
  assign seq_status.switched    = switched_q;

endmodule
