// =============================================================================
// nsd_sequencer_sva.sv
// Bound assertions of the sequencer
// =============================================================================

module nsd_sequencer_sva
  import nsd_pkg::*;
  import nsd_reg_pkg::RESET_SKEW_START;
#(
    parameter int NUM_ELEMENTS  = 1,
    // Reduced builds can queue a second solve behind a running one, so the
    // hold bound and its conditions are switched off there.
    parameter bit HOLD_BOUND_EN = 1'b1,
    parameter int SOLVE_CYCLES  = 400,
    parameter int UPDATE_CYCLES = 64,
    parameter int JOB_CYCLES    = 200,
    parameter int PIPE_CYCLES   = 96,
    parameter int HOLD_FIXED    = 832
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    input logic       tx_en,
    input logic       load_strobe,
    input logic [5:0] fe_delay,

    input logic     fe_seq_busy,
    input logic     qual_seq_busy,
    input logic     corr_seq_busy,
    input logic     solver_busy,
    input logic     solver_seq_solve_start,
    input logic     solver_seq_job_start,
    input verdict_t qual_verdict,
    input result_t  solver_result,

    input logic [NUM_ELEMENTS-1:0] ctrl_seq_ident_done,
    input logic [NUM_ELEMENTS-1:0] ctrl_seq_ident_fail,
    input logic [NUM_ELEMENTS-1:0] ctrl_seq_converge,
    input logic [NUM_ELEMENTS-1:0] ctrl_seq_rollback,
    input logic [NUM_ELEMENTS-1:0] ctrl_seq_park,
    input logic [NUM_ELEMENTS-1:0] ctrl_seq_load_pending,
    input logic [NUM_ELEMENTS-1:0] ctrl_seq_restore_pending,
    input logic                    ctrl_seq_busy,
    input logic                    ctrl_seq_jac_pending,
    input logic [NUM_ELEMENTS-1:0] ctrl_bank_we,
    input logic [NUM_ELEMENTS-1:0] dac_load,

    input logic [NUM_ELEMENTS-1:0][SKEW_W-1:0] skew_seq_code,
    input logic [NUM_ELEMENTS-1:0]             skew_seq_done,

    input mode_e [NUM_ELEMENTS-1:0] seq_ctrl_mode,
    input logic  [NUM_ELEMENTS-1:0] seq_ctrl_enable,
    input logic  [NUM_ELEMENTS-1:0] seq_ctrl_ident_start,
    input logic  [NUM_ELEMENTS-1:0] seq_ctrl_abandon,
    input logic  [NUM_ELEMENTS-1:0] seq_ctrl_grant,
    input logic  [      ELEM_W-1:0] seq_ctrl_obs_elem,
    input logic                     seq_ctrl_obs_settled,
    input logic  [NUM_ELEMENTS-1:0] seq_skew_start,
    input logic                     switch_pending,
    input logic  [NUM_ELEMENTS-1:0] priority_pick,

    input logic              seq_fe_win_en,
    input logic [ELEM_W-1:0] seq_fe_elem,
    input logic              seq_fe_blank_start,
    input logic [ELEM_W-1:0] obs_sel,
    input logic [SKEW_W-1:0] obs_skew,

    input seq_status_t                    seq_status,
    input logic        [NUM_ELEMENTS-1:0] seq_enable_refused
);

  localparam int AGE_W = 11;
  localparam int AGE_MAX = (1 << AGE_W) - 1;
  localparam int SOLVE_CHAIN = SOLVE_CYCLES + UPDATE_CYCLES;
  localparam int JOB_CHAIN = JOB_CYCLES + UPDATE_CYCLES;

  run_state_e              state;
  logic                    in_drain;
  logic                    in_hold;
  logic                    in_drain_q;
  logic                    first_cycle_q;
  logic                    frozen_q;
  logic       [SKEW_W-1:0] obs_skew_q;

  assign state    = seq_status.run_state;
  assign in_drain = (state == RUN_DRAIN);
  assign in_hold  = (state == RUN_HOLD);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_cycle_q <= 1'b1;
      in_drain_q    <= 1'b0;
      frozen_q      <= 1'b0;
      obs_skew_q    <= '0;
    end else begin
      first_cycle_q <= 1'b0;
      in_drain_q    <= in_drain;
      frozen_q      <= cfg.freeze;
      obs_skew_q    <= obs_skew;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference request and load opportunity
  // ---------------------------------------------------------------------------
  logic       tx_was_low_q;
  logic [8:0] tx_low_run_q;
  logic       hold_req;
  logic       hold_req_q;
  logic       opportunity;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_was_low_q <= 1'b1;
      tx_low_run_q <= '0;
    end else begin
      tx_was_low_q <= !tx_en;
      tx_low_run_q <= tx_en ? 9'd0 : ((tx_low_run_q == 9'd511) ? tx_low_run_q : tx_low_run_q + 9'd1);
    end
  end

  assign hold_req = tx_was_low_q || cfg.freeze;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_req_q <= 1'b1;
    end else begin
      hold_req_q <= hold_req;
    end
  end

  // Low cycles before the current one, capped at 255 as in the design
  assign opportunity = (!tx_en && ((tx_low_run_q > 9'd255 ? 9'd255 : tx_low_run_q) >= {1'b0, cfg.load_guard}))
                    || (load_strobe && cfg.boundary_load_en);

  // ---------------------------------------------------------------------------
  // Global state
  // ---------------------------------------------------------------------------
  a_win_en_is_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_fe_win_en == ((state == RUN_RUN) && !switch_pending));

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) state inside {RUN_RUN, RUN_DRAIN, RUN_HOLD});

  a_run_stays :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == RUN_RUN) && !hold_req |=> (state == RUN_RUN));

  a_run_to_drain :
  assert property (@(posedge clk) disable iff (!rst_n) (state == RUN_RUN) && hold_req |=> in_drain);

  a_drain_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_drain |=> (state inside {RUN_DRAIN, RUN_HOLD}));

  a_hold_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_hold |=> (state == (hold_req_q ? RUN_HOLD : RUN_RUN)));

  a_hold_entry_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_status.hold_entry == (in_hold && in_drain_q));

  // Nothing of the engine may run in HOLD
  a_hold_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_hold |-> !(fe_seq_busy || qual_seq_busy || corr_seq_busy
                  || qual_verdict.valid || solver_busy
                  || solver_seq_solve_start || solver_seq_job_start
                  || solver_result.valid || ctrl_seq_busy || ctrl_seq_jac_pending));

  // ---------------------------------------------------------------------------
  // Hold bound
  // ---------------------------------------------------------------------------
  logic             bound_active_q;
  logic [AGE_W-1:0] bound_age_q;
  logic [      5:0] bound_delay_q;
  logic             bound_start;

  assign bound_start = (state == RUN_RUN) && !bound_active_q && (!tx_en || cfg.freeze);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_active_q <= 1'b0;
      bound_age_q    <= '0;
      bound_delay_q  <= '0;
    end else if (bound_start) begin
      bound_active_q <= 1'b1;
      bound_age_q    <= AGE_W'(1);
      bound_delay_q  <= fe_delay;
    end else if (bound_active_q) begin
      bound_active_q <= !in_hold;
      bound_age_q    <= (bound_age_q == AGE_W'(AGE_MAX)) ? bound_age_q : bound_age_q + 1'b1;
    end
  end

  // HOLD is reached no later than HOLD_FIXED cycles plus the front end's delay
  // in use after the first cycle of the request. That delay, not cfg.tx_delay,
  // sets the drain, because a tx_delay write waits until the window enable
  // has left the front end's delay line.
  a_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !HOLD_BOUND_EN)
      bound_active_q && !in_hold |-> (32'(bound_age_q) < 32'(bound_delay_q) + HOLD_FIXED));

  // ---------------------------------------------------------------------------
  // Conditions on the other units during a drain
  // ---------------------------------------------------------------------------
  logic [AGE_W-1:0] solve_age_q;
  logic [AGE_W-1:0] job_age_q;
  logic [AGE_W-1:0] drain_age_q;
  logic [      5:0] drain_delay_q;
  logic [      1:0] drain_solves_q;
  logic [      1:0] drain_jobs_q;
  logic             drain_entry;
  logic             solve_live;
  logic             solve_chain_live;
  logic             job_live;
  logic             job_chain_live;
  logic             accept_waiting_q;

  assign drain_entry = in_drain && !in_drain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solve_age_q <= AGE_W'(AGE_MAX);
      job_age_q   <= AGE_W'(AGE_MAX);
    end else begin
      solve_age_q <= solver_seq_solve_start ? '0
                   : (solve_age_q == AGE_W'(AGE_MAX)) ? solve_age_q : solve_age_q + 1'b1;
      job_age_q   <= solver_seq_job_start ? '0
                   : (job_age_q == AGE_W'(AGE_MAX)) ? job_age_q : job_age_q + 1'b1;
    end
  end

  // An accept verdict keeps the solver busy until its solve starts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_waiting_q <= 1'b0;
    end else if (solver_seq_solve_start) begin
      accept_waiting_q <= 1'b0;
    end else if (qual_verdict.valid && qual_verdict.accept) begin
      accept_waiting_q <= 1'b1;
    end
  end

  // Within N cycles of a start, counting the start cycle as the first
  assign solve_live       = solver_seq_solve_start || (32'(solve_age_q) < SOLVE_CYCLES - 1);
  assign solve_chain_live = solver_seq_solve_start || (32'(solve_age_q) < SOLVE_CHAIN - 1);
  assign job_live         = solver_seq_job_start || (32'(job_age_q) < JOB_CYCLES - 1);
  assign job_chain_live   = solver_seq_job_start || (32'(job_age_q) < JOB_CHAIN - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_age_q    <= '0;
      drain_delay_q  <= '0;
      drain_solves_q <= '0;
      drain_jobs_q   <= '0;
    end else if (in_drain) begin
      if (drain_entry) begin
        drain_age_q    <= AGE_W'(1);
        drain_delay_q  <= fe_delay;
        drain_solves_q <= 2'((!solver_seq_solve_start && solve_live) + solver_seq_solve_start);
        drain_jobs_q   <= 2'(solver_seq_job_start);
      end else begin
        drain_age_q <= (drain_age_q == AGE_W'(AGE_MAX)) ? drain_age_q : drain_age_q + 1'b1;
        drain_solves_q <= (drain_solves_q == 2'd3) ? drain_solves_q : drain_solves_q + 2'(solver_seq_solve_start);
        drain_jobs_q   <= (drain_jobs_q == 2'd3) ? drain_jobs_q : drain_jobs_q + 2'(solver_seq_job_start);
      end
    end
  end

  logic [AGE_W-1:0] drain_age_now;
  logic [      5:0] drain_delay_now;
  logic [      1:0] drain_solves_before;
  logic [      1:0] drain_jobs_before;

  assign drain_age_now = drain_entry ? '0 : drain_age_q;
  assign drain_delay_now = drain_entry ? fe_delay : drain_delay_q;
  assign drain_solves_before = drain_entry ? 2'(solve_live && !solver_seq_solve_start) : drain_solves_q;
  assign drain_jobs_before = drain_entry ? 2'd0 : drain_jobs_q;

  a_drain_pipe_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !HOLD_BOUND_EN)
      in_drain && (fe_seq_busy || qual_seq_busy || corr_seq_busy || qual_verdict.valid)
      |-> (32'(drain_age_now) < 32'(drain_delay_now) + PIPE_CYCLES));

  a_drain_one_solve :
  assert property (@(posedge clk) disable iff (!rst_n || !HOLD_BOUND_EN)
      in_drain && solver_seq_solve_start |-> (drain_solves_before == 2'd0)
                                         && (32'(drain_age_now) <= 32'(drain_delay_now) + PIPE_CYCLES));

  a_drain_one_job :
  assert property (@(posedge clk) disable iff (!rst_n || !HOLD_BOUND_EN)
      in_drain && solver_seq_job_start |-> (drain_jobs_before == 2'd0) && solve_chain_live);

  a_drain_solver_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !HOLD_BOUND_EN)
      in_drain && (solver_busy || solver_result.valid) |-> solve_live || job_live || accept_waiting_q);

  a_drain_ctrl_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !HOLD_BOUND_EN)
      in_drain && (ctrl_seq_busy || ctrl_seq_jac_pending) |-> solve_chain_live || job_chain_live);

  // ---------------------------------------------------------------------------
  // Enable checks
  // ---------------------------------------------------------------------------
  function automatic logic axis_ok(input int start, input int low, input int high,
                                   input int delta_log2);
    return (low <= start) && (start <= high) && ((high - low) >= (2 << delta_log2));
  endfunction

  // ---------------------------------------------------------------------------
  // Per-element rules
  // ---------------------------------------------------------------------------
  for (genvar e = 0; e < NUM_ELEMENTS; e++) begin : g_element
    mode_e mode;
    logic  start_ok;
    logic  may_load;
    logic  enable_q;
    logic  enable_rise;
    logic  enable_good;
    logic  enable_bad;
    mode_e mode_q;
    logic  grant_ok_q;
    logic  enable_good_q;
    logic  enable_skew_q;
    logic  enable_bad_q;
    logic  rollback_ok_q;
    logic  done_ok_q;
    logic  converge_ok_q;
    logic  start_allowed_q;
    logic  abandon_ok_q;
    logic  skew_entry_ok_q;
    logic  skew_done_ok_q;
    logic  park_ok_q;
    logic  observed_q;
    logic  working;
    logic  grant_q;
    logic  ident_running_q;
    logic  ident_running;

    assign mode = seq_ctrl_mode[e];
    assign working = mode inside {MODE_IDENTIFY, MODE_ADAPT, MODE_TRACK};

    assign start_ok = axis_ok(
        int'(cfg.start_i[e]), int'(cfg.code_min_i), int'(cfg.code_max_i), int'(cfg.delta_log2)
    ) && axis_ok(
        int'(cfg.start_q[e]), int'(cfg.code_min_q), int'(cfg.code_max_q), int'(cfg.delta_log2)
    );

    assign may_load = ctrl_seq_restore_pending[e]
                   || !(cfg.freeze || (mode == MODE_DISABLED) || (mode == MODE_PARKED));

    // Previous-cycle terms. These are explicit flops because the simulator
    // shares one $past history between the iterations of a generate loop.
    // An enable bit already set when reset ends counts as a rising edge.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        enable_q        <= 1'b0;
        mode_q          <= MODE_DISABLED;
        grant_ok_q      <= 1'b0;
        enable_good_q   <= 1'b0;
        enable_skew_q   <= 1'b0;
        enable_bad_q    <= 1'b0;
        rollback_ok_q   <= 1'b0;
        done_ok_q       <= 1'b0;
        converge_ok_q   <= 1'b0;
        start_allowed_q <= 1'b0;
        abandon_ok_q    <= 1'b0;
        skew_entry_ok_q <= 1'b0;
        skew_done_ok_q  <= 1'b0;
        park_ok_q       <= 1'b0;
        observed_q      <= 1'b0;
        grant_q         <= 1'b0;
      end else begin
        enable_q <= cfg.enable[e];
        mode_q <= mode;
        grant_ok_q <= opportunity && ctrl_seq_load_pending[e] && may_load;
        enable_good_q <= enable_good;
        enable_skew_q <= cfg.skew_en;
        enable_bad_q <= enable_bad;
        rollback_ok_q <= ctrl_seq_rollback[e] && (mode inside {MODE_ADAPT, MODE_TRACK});
        done_ok_q <= ctrl_seq_ident_done[e] && (mode == MODE_IDENTIFY);
        converge_ok_q <= ctrl_seq_converge[e] && (mode == MODE_ADAPT);
        start_allowed_q <= !cfg.freeze && cfg.enable[e];
        abandon_ok_q <= ident_running && (cfg.freeze || !cfg.enable[e] || cfg.skew_cmd[e]);
        skew_entry_ok_q <= (enable_good && cfg.skew_en) || (cfg.skew_cmd[e] && working);
        skew_done_ok_q <= skew_seq_done[e] && (mode == MODE_SKEW);
        park_ok_q <= ctrl_seq_park[e] && (mode inside {MODE_ADAPT, MODE_TRACK});
        observed_q      <= seq_ctrl_obs_settled && (seq_ctrl_obs_elem == ELEM_W'(unsigned'(e)))
                        && !switch_pending;
        grant_q <= seq_ctrl_grant[e];
      end
    end

    assign enable_rise = cfg.enable[e] && !enable_q;
    assign enable_good = enable_rise && (mode == MODE_DISABLED) && start_ok;
    assign enable_bad  = enable_rise && (mode == MODE_DISABLED) && !start_ok;

    // An identification runs from its start pulse until done, abandon or a
    // mode change
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ident_running_q <= 1'b0;
      end else if (seq_ctrl_abandon[e] || ctrl_seq_ident_done[e] || (mode != MODE_IDENTIFY)) begin
        ident_running_q <= 1'b0;
      end else if (seq_ctrl_ident_start[e]) begin
        ident_running_q <= 1'b1;
      end
    end

    assign ident_running = ident_running_q || seq_ctrl_ident_start[e];

    // Grants
    a_grant_rule :
    assert property (@(posedge clk) disable iff (!rst_n) seq_ctrl_grant[e] |-> grant_ok_q);

    a_grant_not_twice :
    assert property (@(posedge clk) disable iff (!rst_n) seq_ctrl_grant[e] |=> !seq_ctrl_grant[e]);

    a_grant_given :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant_ok_q && !grant_q |-> seq_ctrl_grant[e]);

    // Enable and refusal
    a_enable_checked :
    assert property (@(posedge clk) disable iff (!rst_n) seq_ctrl_enable[e] |-> enable_good_q);

    a_enable_refused :
    assert property (@(posedge clk) disable iff (!rst_n)
        enable_bad_q |-> seq_enable_refused[e] && !seq_ctrl_enable[e] && (mode == MODE_DISABLED));

    a_enable_accepted :
    assert property (@(posedge clk) disable iff (!rst_n)
        enable_good_q |-> seq_ctrl_enable[e]
                          && (mode == (enable_skew_q ? MODE_SKEW : MODE_IDENTIFY)));

    a_refused_needs_enable :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_enable_refused[e] |-> enable_q && (mode == MODE_DISABLED));

    // Mode transitions
    a_mode_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        mode inside {MODE_DISABLED, MODE_SKEW, MODE_IDENTIFY, MODE_ADAPT, MODE_TRACK, MODE_PARKED});

    a_disable :
    assert property (@(posedge clk) disable iff (!rst_n)
        !first_cycle_q && !enable_q |-> (mode == MODE_DISABLED));

    a_to_identify :
    assert property (@(posedge clk) disable iff (!rst_n)
        (mode == MODE_IDENTIFY) && (mode_q != MODE_IDENTIFY)
        |-> seq_ctrl_enable[e] || rollback_ok_q || skew_done_ok_q);

    a_to_skew :
    assert property (@(posedge clk) disable iff (!rst_n)
        (mode == MODE_SKEW) && (mode_q != MODE_SKEW) |-> skew_entry_ok_q);

    a_skew_start_on_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_skew_start[e] == ((mode == MODE_SKEW) && (mode_q != MODE_SKEW)));

    a_to_parked :
    assert property (@(posedge clk) disable iff (!rst_n)
        (mode == MODE_PARKED) && (mode_q != MODE_PARKED) |-> park_ok_q);

    a_parked_stays :
    assert property (@(posedge clk) disable iff (!rst_n)
        (mode_q == MODE_PARKED) |-> (mode inside {MODE_PARKED, MODE_DISABLED}));

    a_to_adapt :
    assert property (@(posedge clk) disable iff (!rst_n)
        (mode == MODE_ADAPT) && (mode_q != MODE_ADAPT) |-> done_ok_q);

    a_to_track :
    assert property (@(posedge clk) disable iff (!rst_n)
        (mode == MODE_TRACK) && (mode_q != MODE_TRACK) |-> converge_ok_q);

    a_to_disabled :
    assert property (@(posedge clk) disable iff (!rst_n)
        (mode == MODE_DISABLED) && (mode_q != MODE_DISABLED) |-> !enable_q);

    // Identification commands
    a_start_not_frozen :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_ctrl_ident_start[e] |-> start_allowed_q && observed_q && (mode == MODE_IDENTIFY));

    // A bank changes only while the switch has settled on its element. Enable
    // and abandon come from the host.
    a_bank_write_settled :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctrl_bank_we[e] && !seq_ctrl_enable[e] && !seq_ctrl_abandon[e]
        |-> seq_ctrl_obs_settled && (seq_ctrl_obs_elem == ELEM_W'(unsigned'(e))));

    // Round robin fairness. A ready element that is not observed gets the
    // receiver within 2 * NUM_ELEMENTS switches, because a priority pick never
    // follows another one.
    logic [4:0] passed_over_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_over_q <= '0;
      end else if (!(working || (mode == MODE_SKEW)) || ctrl_seq_load_pending[e]
                   || (obs_sel == ELEM_W'(unsigned'(e)))) begin
        passed_over_q <= '0;
      end else if (seq_status.switched && (passed_over_q != '1)) begin
        passed_over_q <= passed_over_q + 1'b1;
      end
    end

    // Each alarm event earns its element one priority pick
    a_alarm_earns_pick :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctrl_seq_ident_fail[e] || ctrl_seq_rollback[e] || ctrl_seq_park[e] |=> priority_pick[e]);

    a_round_robin_fair :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(passed_over_q) <= 2 * NUM_ELEMENTS);

    a_abandon_cause :
    assert property (@(posedge clk) disable iff (!rst_n) seq_ctrl_abandon[e] |-> abandon_ok_q);

    a_abandon_given :
    assert property (@(posedge clk) disable iff (!rst_n)
        ident_running && !seq_ctrl_abandon[e] && !ctrl_seq_ident_done[e]
        && (cfg.freeze || !cfg.enable[e]) |=> seq_ctrl_abandon[e]);

    a_commands_exclusive :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {seq_ctrl_enable[e], seq_ctrl_ident_start[e], seq_ctrl_abandon[e]}
    ));

    c_refused :
    cover property (@(posedge clk) disable iff (!rst_n) $rose(seq_enable_refused[e]));

    c_abandon :
    cover property (@(posedge clk) disable iff (!rst_n) seq_ctrl_abandon[e]);

    c_grant_frozen :
    cover property (@(posedge clk) disable iff (!rst_n) seq_ctrl_grant[e] && frozen_q);

    c_skew_done :
    cover property (@(posedge clk) disable iff (!rst_n) skew_done_ok_q);

    c_parked :
    cover property (@(posedge clk) disable iff (!rst_n) park_ok_q);
  end

  // ---------------------------------------------------------------------------
  // Observation
  // ---------------------------------------------------------------------------
  logic [NUM_ELEMENTS-1:0][SKEW_W-1:0] skew_code_q;
  logic [      ELEM_W-1:0]             obs_sel_q;
  logic                                idle_q;
  logic                                win_en_q;
  logic [      SKEW_W-1:0]             obs_code;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skew_code_q <= '0;
      obs_sel_q   <= '0;
      idle_q      <= 1'b0;
      win_en_q    <= 1'b0;
    end else begin
      skew_code_q <= skew_seq_code;
      obs_sel_q <= obs_sel;
      idle_q      <= !(fe_seq_busy || qual_seq_busy || corr_seq_busy
                    || qual_verdict.valid || solver_busy
                    || solver_seq_solve_start || solver_seq_job_start
                    || solver_result.valid || ctrl_seq_busy || ctrl_seq_jac_pending);
      win_en_q <= seq_fe_win_en;
    end
  end

  always_comb begin
    obs_code = skew_code_q[0];
    for (int element = 1; element < NUM_ELEMENTS; element++) begin
      if (obs_sel == ELEM_W'(unsigned'(element))) begin
        obs_code = skew_code_q[element];
      end
    end
  end

  a_obs_elem :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(obs_sel) < NUM_ELEMENTS) && (seq_fe_elem == obs_sel) && (seq_ctrl_obs_elem == obs_sel)
      && (seq_status.obs_elem == obs_sel) && (seq_status.obs_settled == seq_ctrl_obs_settled));

  // The check waits for the first clock edge of the run. A reset that is low
  // from time zero has no falling edge, so the flops clear only at that edge.
  // The flag is a testbench variable with a start value and is never reset.
  logic edge_seen = 1'b0;

  always @(posedge clk) begin
    edge_seen <= 1'b1;
  end

  a_obs_skew_reset :
  assert property (@(posedge clk) !rst_n && edge_seen |-> (obs_skew == SKEW_W'(RESET_SKEW_START)));

  a_obs_skew_code :
  assert property (@(posedge clk) disable iff (!rst_n) !first_cycle_q |-> obs_skew == obs_code);

  a_blank_on_change :
  assert property (@(posedge clk) disable iff (!rst_n)
      !first_cycle_q |-> seq_fe_blank_start == ((obs_skew != obs_skew_q) || (obs_sel != obs_sel_q)));

  a_switched_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      !first_cycle_q |-> seq_status.switched == (obs_sel != obs_sel_q));

  // Drain then switch
  a_switch_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      !first_cycle_q && (obs_sel != obs_sel_q) |-> idle_q && !win_en_q && !seq_ctrl_obs_settled);

  a_settle_after_switch :
  assert property (@(posedge clk) disable iff (!rst_n)
      !seq_ctrl_obs_settled && !first_cycle_q |-> !solver_result.valid);

  c_switch :
  cover property (@(posedge clk) disable iff (!rst_n) seq_status.switched);

  c_hold_after_solve :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_hold && in_drain_q && (32'(solve_age_q) < SOLVE_CHAIN + JOB_CHAIN));

endmodule

// Bound in the core, where the build's minimum window is known
bind nsd_core nsd_sequencer_sva #(
    .NUM_ELEMENTS (NUM_ELEMENTS),
    .HOLD_BOUND_EN(LOG2N_LOW >= LOG2N_MIN)
) u_sequencer_sva (
    .clk                     (clk),
    .rst_n                   (rst_n_sync),
    .cfg                     (regs_cfg),
    .tx_en                   (tx_en),
    .load_strobe             (load_strobe),
    .fe_delay                (u_obs_frontend.delay_used),
    .fe_seq_busy             (fe_seq_busy),
    .qual_seq_busy           (qual_seq_busy),
    .corr_seq_busy           (corr_seq_busy),
    .solver_busy             (solver_busy),
    .solver_seq_solve_start  (u_sequencer.solver_seq_solve_start),
    .solver_seq_job_start    (u_sequencer.solver_seq_job_start),
    .qual_verdict            (qual_verdict),
    .solver_result           (solver_result),
    .ctrl_seq_ident_done     (ctrl_seq_ident_done),
    .ctrl_seq_ident_fail     (ctrl_seq_ident_fail),
    .ctrl_seq_converge       (ctrl_seq_converge),
    .ctrl_seq_rollback       (ctrl_seq_rollback),
    .ctrl_seq_park           (ctrl_seq_park),
    .ctrl_seq_load_pending   (ctrl_seq_load_pending),
    .ctrl_seq_restore_pending(ctrl_seq_restore_pending),
    .ctrl_seq_busy           (ctrl_seq_busy),
    .ctrl_seq_jac_pending    (ctrl_seq_jac_pending),
    .ctrl_bank_we            (u_coef_ctrl.bank_we),
    .dac_load                (dac_load),
    .skew_seq_code           (skew_seq_code),
    .skew_seq_done           (skew_seq_done),
    .seq_ctrl_mode           (seq_ctrl_mode),
    .seq_ctrl_enable         (seq_ctrl_enable),
    .seq_ctrl_ident_start    (seq_ctrl_ident_start),
    .seq_ctrl_abandon        (seq_ctrl_abandon),
    .seq_ctrl_grant          (seq_ctrl_grant),
    .seq_ctrl_obs_elem       (seq_ctrl_obs_elem),
    .seq_ctrl_obs_settled    (seq_ctrl_obs_settled),
    .seq_skew_start          (seq_skew_start),
    .switch_pending          (u_sequencer.switch_pending_q),
    .priority_pick           (u_sequencer.pick_q),
    .seq_fe_win_en           (seq_fe_win_en),
    .seq_fe_elem             (seq_fe_elem),
    .seq_fe_blank_start      (seq_fe_blank_start),
    .obs_sel                 (obs_sel),
    .obs_skew                (obs_skew),
    .seq_status              (seq_status),
    .seq_enable_refused      (seq_enable_refused)
);
