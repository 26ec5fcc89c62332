// =============================================================================
// nsd_hold_harness.sv
// Hold bound proof harness for the sequencer
// =============================================================================

module nsd_hold_harness
  import nsd_pkg::*;
#(
    parameter int PIPE_CYCLES   = 5,
    parameter int SOLVE_CYCLES  = 8,
    parameter int UPDATE_CYCLES = 4,
    parameter int JOB_CYCLES    = 6
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    input logic tx_en,
    input logic load_strobe,

    input logic fe_seq_busy,
    input logic qual_seq_busy,
    input logic corr_seq_busy,
    input logic verdict_valid,
    input logic verdict_accept,
    input logic solver_busy,
    input logic solver_seq_solve_start,
    input logic solver_seq_job_start,
    input logic result_valid,

    input logic ctrl_seq_ident_done,
    input logic ctrl_seq_ident_fail,
    input logic ctrl_seq_converge,
    input logic ctrl_seq_rollback,
    input logic ctrl_seq_park,
    input logic ctrl_seq_load_pending,
    input logic ctrl_seq_restore_pending,
    input logic ctrl_seq_busy,
    input logic ctrl_seq_jac_pending,

    input logic [SKEW_W-1:0] skew_seq_code,
    input logic              skew_seq_done
);

  localparam int SOLVE_CHAIN = SOLVE_CYCLES + UPDATE_CYCLES;
  localparam int JOB_CHAIN = JOB_CYCLES + UPDATE_CYCLES;
  localparam int HOLD_BOUND = PIPE_CYCLES + SOLVE_CHAIN + JOB_CHAIN + 8;
  localparam int AGE_W = 6;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  verdict_t                 qual_verdict;
  result_t                  solver_result;
  mode_e       [       0:0] seq_ctrl_mode;
  logic                     seq_ctrl_enable;
  logic                     seq_ctrl_ident_start;
  logic                     seq_ctrl_abandon;
  logic                     seq_ctrl_grant;
  logic        [ELEM_W-1:0] seq_ctrl_obs_elem;
  logic                     seq_ctrl_obs_settled;
  logic                     seq_skew_start;
  logic                     seq_fe_win_en;
  logic        [ELEM_W-1:0] seq_fe_elem;
  logic                     seq_fe_blank_start;
  logic        [ELEM_W-1:0] obs_sel;
  logic        [SKEW_W-1:0] obs_skew;
  seq_status_t              seq_status;
  logic                     seq_enable_refused;

  always_comb begin
    qual_verdict        = '0;
    qual_verdict.valid  = verdict_valid;
    qual_verdict.accept = verdict_accept;
    solver_result       = '0;
    solver_result.valid = result_valid;
  end

  nsd_sequencer #(
      .NUM_ELEMENTS(1)
  ) u_sequencer (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg                     (cfg),
      .tx_en                   (tx_en),
      .load_strobe             (load_strobe),
      .fe_seq_busy             (fe_seq_busy),
      .qual_seq_busy           (qual_seq_busy),
      .corr_seq_busy           (corr_seq_busy),
      .solver_busy             (solver_busy),
      .solver_seq_solve_start  (solver_seq_solve_start),
      .solver_seq_job_start    (solver_seq_job_start),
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
      .seq_fe_win_en           (seq_fe_win_en),
      .seq_fe_elem             (seq_fe_elem),
      .seq_fe_blank_start      (seq_fe_blank_start),
      .obs_sel                 (obs_sel),
      .obs_skew                (obs_skew),
      .seq_status              (seq_status),
      .seq_enable_refused      (seq_enable_refused)
  );

  // ---------------------------------------------------------------------------
  // Reset at the start
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Harness counters
  // ---------------------------------------------------------------------------
  logic             in_drain;
  logic             in_hold;
  logic             in_drain_q;
  logic             drain_entry;
  logic [AGE_W-1:0] solve_age_q;
  logic [AGE_W-1:0] job_age_q;
  logic [AGE_W-1:0] drain_age_q;
  logic [AGE_W-1:0] drain_age;
  logic [      1:0] drain_solves_q;
  logic [      1:0] drain_jobs_q;
  logic [      1:0] solves_before;
  logic [      1:0] jobs_before;
  logic             accept_waiting_q;
  logic             solve_live;
  logic             solve_chain_live;
  logic             job_live;
  logic             job_chain_live;
  logic             bound_active_q;
  logic [AGE_W-1:0] bound_age_q;
  logic             bound_start;

  assign in_drain    = (seq_status.run_state == RUN_DRAIN);
  assign in_hold     = (seq_status.run_state == RUN_HOLD);
  assign drain_entry = in_drain && !in_drain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_drain_q       <= 1'b0;
      solve_age_q      <= AGE_MAX;
      job_age_q        <= AGE_MAX;
      accept_waiting_q <= 1'b0;
    end else begin
      in_drain_q <= in_drain;
      solve_age_q      <= solver_seq_solve_start ? '0 : (solve_age_q == AGE_MAX) ? solve_age_q : solve_age_q + 1'b1;
      job_age_q        <= solver_seq_job_start ? '0 : (job_age_q == AGE_MAX) ? job_age_q : job_age_q + 1'b1;
      accept_waiting_q <= solver_seq_solve_start ? 1'b0 : (accept_waiting_q || (verdict_valid && verdict_accept));
    end
  end

  assign solve_live       = solver_seq_solve_start || (32'(solve_age_q) < SOLVE_CYCLES - 1);
  assign solve_chain_live = solver_seq_solve_start || (32'(solve_age_q) < SOLVE_CHAIN - 1);
  assign job_live         = solver_seq_job_start || (32'(job_age_q) < JOB_CYCLES - 1);
  assign job_chain_live   = solver_seq_job_start || (32'(job_age_q) < JOB_CHAIN - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_age_q    <= '0;
      drain_solves_q <= '0;
      drain_jobs_q   <= '0;
    end else if (in_drain) begin
      drain_age_q    <= (drain_age == AGE_MAX) ? drain_age : drain_age + 1'b1;
      drain_solves_q <= solves_before + 2'(solver_seq_solve_start);
      drain_jobs_q   <= jobs_before + 2'(solver_seq_job_start);
    end
  end

  assign drain_age     = drain_entry ? '0 : drain_age_q;
  assign solves_before = drain_entry ? 2'(solve_live && !solver_seq_solve_start) : drain_solves_q;
  assign jobs_before   = drain_entry ? 2'd0 : drain_jobs_q;

  // ---------------------------------------------------------------------------
  // Conditions on the other units during a drain
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n && in_drain) begin
      if (fe_seq_busy || qual_seq_busy || corr_seq_busy || verdict_valid) begin
        assume (32'(drain_age) < PIPE_CYCLES);
      end
      if (solver_seq_solve_start) begin
        assume ((solves_before == 2'd0) && (32'(drain_age) <= PIPE_CYCLES));
      end
      if (accept_waiting_q) begin
        assume (32'(drain_age) <= PIPE_CYCLES);
      end
      if (solver_seq_job_start) begin
        assume ((jobs_before == 2'd0) && solve_chain_live);
      end
      if (solver_busy || result_valid) begin
        assume (solve_live || job_live || accept_waiting_q);
      end
      if (ctrl_seq_busy || ctrl_seq_jac_pending) begin
        assume (solve_chain_live || job_chain_live);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Hold bound
  // ---------------------------------------------------------------------------
  assign bound_start = (seq_status.run_state == RUN_RUN) && !bound_active_q && (!tx_en || cfg.freeze);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_active_q <= 1'b0;
      bound_age_q    <= '0;
    end else if (bound_start) begin
      bound_active_q <= 1'b1;
      bound_age_q    <= AGE_W'(1);
    end else if (bound_active_q) begin
      bound_active_q <= !in_hold;
      bound_age_q    <= (bound_age_q == AGE_MAX) ? bound_age_q : bound_age_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n && bound_active_q && !in_hold) begin
      assert (32'(bound_age_q) < HOLD_BOUND);
    end
  end

  // A drain with one solve and one job that reaches HOLD
  always_comb begin
    if (rst_n && in_hold && in_drain_q) begin
      cover ((drain_solves_q == 2'd1) && (drain_jobs_q == 2'd1));
    end
  end

endmodule
