// =============================================================================
// nsd_sequencer.sv
// Run and hold, element modes, load grants, window enable
// =============================================================================

module nsd_sequencer
  import nsd_pkg::*;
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
    input logic [NUM_ELEMENTS-1:0] ctrl_seq_load_pending,
    input logic [NUM_ELEMENTS-1:0] ctrl_seq_restore_pending,
    input logic                    ctrl_seq_busy,
    input logic                    ctrl_seq_jac_pending,

    output mode_e [NUM_ELEMENTS-1:0] seq_ctrl_mode,
    output logic  [NUM_ELEMENTS-1:0] seq_ctrl_enable,
    output logic  [NUM_ELEMENTS-1:0] seq_ctrl_ident_start,
    output logic  [NUM_ELEMENTS-1:0] seq_ctrl_abandon,
    output logic                     seq_ctrl_run,
    output logic  [NUM_ELEMENTS-1:0] seq_ctrl_grant,
    output logic  [      ELEM_W-1:0] seq_ctrl_obs_elem,
    output logic                     seq_ctrl_obs_settled,

    output logic              seq_fe_win_en,
    output logic [ELEM_W-1:0] seq_fe_elem,
    output logic              seq_fe_blank_start,

    output logic [ELEM_W-1:0] obs_sel,
    output logic [SKEW_W-1:0] obs_skew,

    output seq_status_t                    seq_status,
    output logic        [NUM_ELEMENTS-1:0] seq_enable_refused
);

  localparam int IDLE_CONFIRM = 4;
  localparam int IDLE_CNT_W = $clog2(IDLE_CONFIRM);
  localparam int TX_LOW_CNT_W = 8;
  localparam int SPAN_W = CODE_W + 1;

  localparam logic [IDLE_CNT_W-1:0] IDLE_LAST = IDLE_CNT_W'(IDLE_CONFIRM - 1);
  localparam logic [ELEM_W-1:0] OBS_ELEM = '0;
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
  logic                        run_q;
  logic                        hold_entry_q;

  assign hold_request = tx_low_q || cfg.freeze;

  // A unit can raise its busy output a cycle or two after the pulse it takes
  // over from, so DRAIN ends only after IDLE_CONFIRM idle cycles in a row.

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

  always_comb begin
    run_state_d = run_state_q;
    case (run_state_q)
      RUN_RUN: begin
        if (hold_request) begin
          run_state_d = RUN_DRAIN;
        end
      end
      RUN_DRAIN: begin
        if (engine_idle && (idle_count_q == IDLE_LAST)) begin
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
      run_q        <= 1'b0;
      hold_entry_q <= 1'b0;
    end else begin
      run_state_q  <= run_state_d;
      run_q        <= (run_state_d == RUN_RUN);
      hold_entry_q <= (run_state_q == RUN_DRAIN) && (run_state_d == RUN_HOLD);
    end
  end

  // Idle run in DRAIN
  assign idle_count_en = (run_state_q == RUN_DRAIN) || (idle_count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_count_q <= '0;
    end else if (idle_count_en) begin
      if ((run_state_q == RUN_DRAIN) && engine_idle && (idle_count_q != IDLE_LAST)) begin
        idle_count_q <= idle_count_q + 1'b1;
      end else begin
        idle_count_q <= '0;
      end
    end
  end

  assign seq_fe_win_en = run_q;
  assign seq_ctrl_run  = run_q;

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
  // Element modes and grants
  // ---------------------------------------------------------------------------
  for (genvar e = 0; e < NUM_ELEMENTS; e++) begin : g_element
    mode_e mode_q;
    mode_e mode_d;
    logic  enable_seen_q;
    logic  ident_wait_q;
    logic  ident_wait_d;
    logic  ident_active_q;
    logic  ident_active_d;
    logic  refused_q;
    logic  refused_d;
    logic  enable_cmd;
    logic  ident_start_cmd;
    logic  abandon_cmd;
    logic  start_ok;
    logic  load_allowed;
    logic  grant_d;
    logic  enable_cmd_q;
    logic  ident_start_cmd_q;
    logic  abandon_cmd_q;
    logic  grant_q;

    assign start_ok = range_ok_i
                   && range_ok_q
                   && (cfg.start_i[e] >= cfg.code_min_i)
                   && (cfg.start_i[e] <= cfg.code_max_i)
                   && (cfg.start_q[e] >= cfg.code_min_q)
                   && (cfg.start_q[e] <= cfg.code_max_q);

    // Mode transitions, highest priority first
    always_comb begin
      mode_d          = mode_q;
      ident_wait_d    = ident_wait_q;
      ident_active_d  = ident_active_q;
      refused_d       = refused_q && cfg.enable[e];
      enable_cmd      = 1'b0;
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
            mode_d         = MODE_IDENTIFY;
            enable_cmd     = 1'b1;
            ident_wait_d   = 1'b1;
            ident_active_d = 1'b0;
          end else begin
            refused_d = 1'b1;
          end
        end
      end else if ((mode_q == MODE_IDENTIFY) && ctrl_seq_ident_done[e]) begin
        mode_d         = MODE_ADAPT;
        ident_wait_d   = 1'b0;
        ident_active_d = 1'b0;
      end else if (((mode_q == MODE_ADAPT) || (mode_q == MODE_TRACK)) && ctrl_seq_rollback[e]) begin
        mode_d       = MODE_IDENTIFY;
        ident_wait_d = 1'b1;
      end else if ((mode_q == MODE_ADAPT) && ctrl_seq_converge[e]) begin
        mode_d = MODE_TRACK;
      end else if (cfg.freeze && ident_active_q) begin
        abandon_cmd    = 1'b1;
        ident_wait_d   = 1'b1;
        ident_active_d = 1'b0;
      end else if ((mode_q == MODE_IDENTIFY) && ident_wait_q && !cfg.freeze) begin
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
        ident_start_cmd_q <= 1'b0;
        abandon_cmd_q     <= 1'b0;
      end else begin
        mode_q            <= mode_d;
        enable_seen_q     <= cfg.enable[e];
        ident_wait_q      <= ident_wait_d;
        ident_active_q    <= ident_active_d;
        refused_q         <= refused_d;
        enable_cmd_q      <= enable_cmd;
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

    assign seq_ctrl_mode[e]        = mode_q;
    assign seq_ctrl_enable[e]      = enable_cmd_q;
    assign seq_ctrl_ident_start[e] = ident_start_cmd_q;
    assign seq_ctrl_abandon[e]     = abandon_cmd_q;
    assign seq_ctrl_grant[e]       = grant_q;
    assign seq_enable_refused[e]   = refused_q;
  end

  // ---------------------------------------------------------------------------
  // Observation select and skew
  // ---------------------------------------------------------------------------
  logic [SKEW_W-1:0] obs_skew_q;
  logic [SKEW_W-1:0] obs_skew_d;
  logic              blank_start_q;
  logic              settled_q;

  assign obs_skew_d = cfg.skew_start[OBS_ELEM];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      obs_skew_q    <= '0;
      blank_start_q <= 1'b0;
      settled_q     <= 1'b0;
    end else begin
      obs_skew_q    <= obs_skew_d;
      blank_start_q <= (obs_skew_d != obs_skew_q);
      settled_q     <= 1'b1;
    end
  end

  assign obs_sel              = OBS_ELEM;
  assign obs_skew             = obs_skew_q;
  assign seq_fe_elem          = OBS_ELEM;
  assign seq_fe_blank_start   = blank_start_q;
  assign seq_ctrl_obs_elem    = OBS_ELEM;
  assign seq_ctrl_obs_settled = settled_q;

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  // A rejected Jacobian changes no mode. The alarm priority of the round robin
  // is the first user of this input.
  wire unused_ident_fail;

  assign unused_ident_fail = |ctrl_seq_ident_fail;

  assign seq_status.run_state   = run_state_q;
  assign seq_status.obs_elem    = OBS_ELEM;
  assign seq_status.obs_settled = settled_q;
  assign seq_status.hold_entry  = hold_entry_q;
  assign seq_status.switched    = 1'b0;

endmodule
