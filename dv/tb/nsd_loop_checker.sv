// =============================================================================
// nsd_loop_checker.sv
// Solver, controller and sequencer checked against the loop model
// =============================================================================

package nsd_loop_pkg;

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  import "DPI-C" function int nsd_loop_solve(
    input longint a,
    input longint b_re,
    input longint b_im,
    input longint c,
    input longint c1_re,
    input longint c1_im,
    input longint c2_re,
    input longint c2_im,
    input longint py,
    input int det_tau,
    input int resid_max,
    output int r3_re,
    output int r3_im,
    output int rho2,
    output int resid
  );
  import "DPI-C" function void nsd_loop_window_start(input int elem);
  import "DPI-C" function int nsd_loop_window_result(
    input int     elem,
    input int     phi_shift,
    input int     block_step,
    input longint a,
    input longint b_re,
    input longint b_im,
    input longint c,
    input longint c1_re,
    input longint c1_im,
    input longint c2_re,
    input longint c2_im,
    input longint py,
    output int    r3_re,
    output int    r3_im,
    output int    rho2,
    output int    resid,
    output int    seeding,
    output int    reseed
  );
  import "DPI-C" function void nsd_loop_ref_reset(input int elements);
  import "DPI-C" function void nsd_loop_ref_clear(input int elem);
  import "DPI-C" function longint nsd_loop_ref_get(
    input int    elem,
    input string field
  );
  import "DPI-C" function int nsd_loop_jacobian(
    input int j00,
    input int j01,
    input int j10,
    input int j11,
    input int jac_tau,
    output int k00,
    output int k01,
    output int k10,
    output int k11,
    output int k_exp
  );
  import "DPI-C" function real nsd_loop_r3_double(
    input longint a,
    input longint b_re,
    input longint b_im,
    input longint c,
    input longint c1_re,
    input longint c1_im,
    input longint c2_re,
    input longint c2_im,
    input int     part
  );
  import "DPI-C" function void nsd_loop_cfg_set(
    input string  name,
    input longint value
  );
  import "DPI-C" function void nsd_loop_ctrl_reset(input int elements);
  import "DPI-C" function void nsd_loop_ctrl_enable(input int elem);
  import "DPI-C" function void nsd_loop_ctrl_ident_start(input int elem);
  import "DPI-C" function void nsd_loop_ctrl_abandon(input int elem);
  import "DPI-C" function int nsd_loop_ctrl_result(
    input int jacobian,
    input int status,
    input int elem,
    input int seq,
    input int r3_re,
    input int r3_im,
    input int k00,
    input int k01,
    input int k10,
    input int k11,
    input int k_exp,
    input int mode,
    input int obs_elem,
    input int obs_settled,
    input int fe_next_seq
  );
  import "DPI-C" function int nsd_loop_ctrl_take(
    input int jacobian,
    input int status,
    input int seeding,
    input int elem,
    input int seq,
    input int log2n,
    input int r3_re,
    input int r3_im,
    input int k00,
    input int k01,
    input int k10,
    input int k11,
    input int k_exp,
    input int mode,
    input int obs_elem,
    input int obs_settled,
    input int fe_next_seq
  );
  import "DPI-C" function int nsd_loop_ctrl_clears();
  import "DPI-C" function int nsd_loop_ctrl_grant(
    input int elem,
    input int fe_next_seq
  );
  import "DPI-C" function int nsd_loop_ctrl_tick(input int fe_next_seq);
  import "DPI-C" function int nsd_loop_ctrl_job_request(
    output int elem,
    output int j00,
    output int j01,
    output int j10,
    output int j11
  );
  import "DPI-C" function void nsd_loop_ctrl_job_accept();
  import "DPI-C" function longint nsd_loop_ctrl_get(
    input int    elem,
    input string field
  );
  import "DPI-C" function void nsd_loop_seq_reset(input int elements);
  import "DPI-C" function void nsd_loop_seq_step(
    input int tx_en,
    input int load_strobe,
    input int idle,
    input int switch_pending,
    input int observed,
    input int ident_done,
    input int ident_fail,
    input int converge,
    input int rollback,
    input int park,
    input int skew_done,
    input int load_pending,
    input int restore_pending
  );
  import "DPI-C" function int nsd_loop_seq_get(
    input int    elem,
    input string field
  );

  // ---------------------------------------------------------------------------
  // Scoreboard shared with the loop tests
  // ---------------------------------------------------------------------------
  typedef struct {
    longint cycle;
    int     seq;
    int     elem;
    int     status;
    int     r3_re;
    int     r3_im;
    int     rho2;
    int     resid;
    int     phi_shift;
    bit     seeding;
    bit     reseed;
    int     mode;
    real    r3_exact_re;
    real    r3_exact_im;
    int     code_i;
    int     code_q;
  } loop_result_t;

  // One controller update as the model applied it
  typedef struct {
    longint cycle;
    int     elem;
    int     mode;
    int     events;
    int     code_before[2];
    int     code_after[2];
    int     err[2];
    int     filt[2];
    bit     held[2];
    bit     excluded;
  } loop_update_t;

  int unsigned  loop_mismatches;
  int unsigned  loop_window_results;
  int unsigned  loop_job_results;
  int unsigned  loop_updates;
  int unsigned  loop_code_changes[4][2];
  int unsigned  loop_rollbacks[4];
  int unsigned  loop_parks[4];
  int unsigned  loop_saves[4];
  int unsigned  loop_abandons[4];
  int unsigned  loop_reseeds[4];
  int unsigned  loop_seeding[4];
  int unsigned  loop_block_steps[4];
  int unsigned  loop_ref_clears[4];
  int unsigned  loop_ident_starts[4];
  int unsigned  loop_trip_causes[4][8];
  int           loop_last_trip_cause[4];
  loop_update_t loop_update_log[$];
  bit           loop_update_log_on;
  int unsigned  loop_hold_entries;
  int           loop_hold_worst;
  int           loop_hold_bound;
  loop_result_t loop_results[$];
  int           loop_pair_file;
  logic [3:0]   loop_load_pending;
  int           loop_mode[4];
  int           loop_ident_step[4];
  int           loop_code[4][2];
  int           loop_good[4][2];
  bit           loop_alarm[4];
  string        loop_field_first;

  function automatic void loop_clear();
    loop_mismatches     = 0;
    loop_window_results = 0;
    loop_job_results    = 0;
    loop_updates        = 0;
    loop_hold_entries   = 0;
    loop_hold_worst     = 0;
    loop_hold_bound     = 0;
    loop_results.delete();
    loop_update_log.delete();
    loop_update_log_on = 1'b0;
    foreach (loop_trip_causes[e, cause]) loop_trip_causes[e][cause] = 0;
    foreach (loop_last_trip_cause[e]) loop_last_trip_cause[e] = 0;
    foreach (loop_code_changes[e, axis]) loop_code_changes[e][axis] = 0;
    foreach (loop_rollbacks[e]) begin
      loop_rollbacks[e]    = 0;
      loop_parks[e]        = 0;
      loop_saves[e]        = 0;
      loop_abandons[e]     = 0;
      loop_ident_starts[e] = 0;
      loop_reseeds[e]      = 0;
      loop_seeding[e]      = 0;
      loop_block_steps[e]  = 0;
      loop_ref_clears[e]   = 0;
    end
  endfunction

endpackage

module nsd_loop_checker
  import nsd_pkg::*;
  import nsd_loop_pkg::*;
#(
  parameter int NUM_ELEMENTS = 1,
  parameter int LOG2N_LOW    = LOG2N_MIN
) (
  input logic                                    clk,
  input logic                                    rst_n,
  input cfg_t                                    cfg,
  input logic [5:0]                              fe_delay,
  input logic                                    seq_switch_pending,
  input logic                                    tx_en,
  input logic                                    load_strobe,
  input sample_bus_t                             fe_bus,
  input fe_status_t                              fe_status,
  input logic                                    fe_seq_busy,
  input logic                                    qual_seq_busy,
  input logic                                    corr_seq_busy,
  input verdict_t                                qual_verdict,
  input logic                                    corr_snap_valid,
  input snapshot_t                               corr_snap,
  input jac_req_t                                ctrl_jac_req,
  input logic                                    solver_jac_ready,
  input result_t                                 solver_result,
  input logic         [NUM_ELEMENTS-1:0][RHO2_W-1:0] solver_resid_ref,
  input logic         [NUM_ELEMENTS-1:0]         solver_ref_valid,
  input logic         [NUM_ELEMENTS-1:0]         ctrl_solver_ref_clear,
  input logic                                    solver_busy,
  input logic                                    solver_seq_solve_start,
  input logic                                    solver_start_window,
  input mode_e        [NUM_ELEMENTS-1:0]         seq_ctrl_mode,
  input logic         [NUM_ELEMENTS-1:0]         seq_ctrl_enable,
  input logic         [NUM_ELEMENTS-1:0]         seq_ctrl_ident_start,
  input logic         [NUM_ELEMENTS-1:0]         seq_ctrl_abandon,
  input logic         [NUM_ELEMENTS-1:0]         seq_ctrl_grant,
  input logic         [ELEM_W-1:0]               seq_ctrl_obs_elem,
  input logic                                    seq_ctrl_obs_settled,
  input seq_status_t                             seq_status,
  input logic         [NUM_ELEMENTS-1:0]         seq_enable_refused,
  input logic         [NUM_ELEMENTS-1:0]         ctrl_seq_ident_done,
  input logic         [NUM_ELEMENTS-1:0]         ctrl_seq_ident_fail,
  input logic         [NUM_ELEMENTS-1:0]         ctrl_seq_converge,
  input logic         [NUM_ELEMENTS-1:0]         ctrl_seq_rollback,
  input logic         [NUM_ELEMENTS-1:0]         ctrl_seq_park,
  input logic         [NUM_ELEMENTS-1:0]         skew_seq_done,
  input logic         [NUM_ELEMENTS-1:0]         seq_skew_start,
  input logic         [NUM_ELEMENTS-1:0]         ctrl_seq_load_pending,
  input logic         [NUM_ELEMENTS-1:0]         ctrl_seq_restore_pending,
  input logic                                    ctrl_seq_busy,
  input logic                                    ctrl_seq_jac_pending,
  input bank_status_t [NUM_ELEMENTS-1:0]         ctrl_bank_status,
  input logic         [NUM_ELEMENTS-1:0][CODE_W-1:0] dac_i,
  input logic         [NUM_ELEMENTS-1:0][CODE_W-1:0] dac_q,
  input logic         [NUM_ELEMENTS-1:0]         dac_load
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int BANK_CHECK_DELAY = 4;
  localparam int UPDATE_DELAY     = 22;
  localparam int HOLD_MARGIN      = 832;
  localparam int HALF_CODE        = 1 << (CODE_FRAC - 1);
  localparam int REF_SETTLE       = 1;
  localparam int RESTART_WINDOW   = 4;

  // ---------------------------------------------------------------------------
  // Mismatch reporting
  // ---------------------------------------------------------------------------
  int     field_errors[string];
  bit     trace;
  longint cycle;

  initial trace = $test$plusargs("loop_trace");

  function automatic void mismatch(input string field, input string message,
                                   input string detail = "");
    loop_mismatches++;
    if (!field_errors.exists(field)) field_errors[field] = 0;
    field_errors[field]++;
    if (field_errors[field] <= 5) begin
      $error("loop checker: %s: %s", field, message);
      if (detail != "") $display("loop checker: %s", detail);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration mirrored into the model
  // ---------------------------------------------------------------------------
  cfg_t model_cfg;

  function automatic void sync_cfg();
    nsd_loop_cfg_set("code_min_i", longint'(cfg.code_min_i));
    nsd_loop_cfg_set("code_max_i", longint'(cfg.code_max_i));
    nsd_loop_cfg_set("code_min_q", longint'(cfg.code_min_q));
    nsd_loop_cfg_set("code_max_q", longint'(cfg.code_max_q));
    nsd_loop_cfg_set("step_max", longint'(cfg.step_max));
    nsd_loop_cfg_set("delta_log2", longint'(cfg.delta_log2));
    nsd_loop_cfg_set("ident_avg_log2", longint'(cfg.ident_avg_log2));
    nsd_loop_cfg_set("mu_adapt_log2", longint'(cfg.mu_adapt_log2));
    nsd_loop_cfg_set("mu_track_log2", longint'(cfg.mu_track_log2));
    nsd_loop_cfg_set("mu_halve_updates", longint'(cfg.mu_halve_updates));
    nsd_loop_cfg_set("track_hyst", longint'(cfg.track_hyst));
    nsd_loop_cfg_set("good_thresh", longint'(cfg.good_thresh));
    nsd_loop_cfg_set("track_count", longint'(cfg.track_count));
    nsd_loop_cfg_set("ident_holdoff", longint'(cfg.ident_holdoff));
    nsd_loop_cfg_set("wd_floor", longint'(cfg.wd_floor));
    nsd_loop_cfg_set("wd_floor_f", longint'(cfg.wd_floor_f));
    nsd_loop_cfg_set("wd_gain_log2", longint'(cfg.wd_gain_log2));
    nsd_loop_cfg_set("wd_count", longint'(cfg.wd_count));
    nsd_loop_cfg_set("save_count", longint'(cfg.save_count));
    nsd_loop_cfg_set("adapt_limit", longint'(cfg.adapt_limit));
    nsd_loop_cfg_set("trip_limit", longint'(cfg.trip_limit));
    nsd_loop_cfg_set("skew_en", longint'(cfg.skew_en));
    nsd_loop_cfg_set("skew_cmd", longint'(cfg.skew_cmd));
    nsd_loop_cfg_set("tx_delay", longint'(cfg.tx_delay));
    nsd_loop_cfg_set("enable", longint'(cfg.enable));
    nsd_loop_cfg_set("freeze", longint'(cfg.freeze));
    nsd_loop_cfg_set("load_guard", longint'(cfg.load_guard));
    nsd_loop_cfg_set("boundary_load_en", longint'(cfg.boundary_load_en));
    nsd_loop_cfg_set("conv_filt_log2", longint'(cfg.conv_filt_log2));
    nsd_loop_cfg_set("det_tau", longint'(cfg.det_tau));
    nsd_loop_cfg_set("resid_max", longint'(cfg.resid_max));
    nsd_loop_cfg_set("resid_ref_log2", longint'(cfg.resid_ref_log2));
    nsd_loop_cfg_set("resid_ref_gain_log2", longint'(cfg.resid_ref_gain_log2));
    nsd_loop_cfg_set("poor_fit_reseed", longint'(cfg.poor_fit_reseed));
    for (int e = 0; e < MAX_ELEMENTS; e++) begin
      nsd_loop_cfg_set($sformatf("start_i%0d", e), longint'(cfg.start_i[e]));
      nsd_loop_cfg_set($sformatf("start_q%0d", e), longint'(cfg.start_q[e]));
    end
    model_cfg = cfg;
  endfunction

  // ---------------------------------------------------------------------------
  // Snapshots and verdicts by sequence number
  // ---------------------------------------------------------------------------
  snapshot_t snapshots[int];
  bit        accepted[int];
  bit        block_step[int];
  int        snapshot_codes[int][2];

  always @(posedge clk) begin
    if (rst_n) begin
      if (corr_snap_valid) begin
        snapshots[int'(corr_snap.tag.seq)] = corr_snap;
        snapshot_codes[int'(corr_snap.tag.seq)] = '{int'(dac_i[corr_snap.tag.elem]),
                                                   int'(dac_q[corr_snap.tag.elem])};
      end
      if (qual_verdict.valid) begin
        accepted[int'(qual_verdict.tag.seq)]   = qual_verdict.accept;
        block_step[int'(qual_verdict.tag.seq)] = qual_verdict.block_step;
        if (qual_verdict.block_step && !qual_verdict.accept)
          mismatch("verdict", $sformatf("window %0d: block step on a rejected window",
                                        qual_verdict.tag.seq));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Solver results
  // ---------------------------------------------------------------------------
  jac_req_t job_request;
  int       ref_settle;

  function automatic void check_window_result();
    snapshot_t snap;
    int  seq;
    int  elem;
    int  status;
    int  r3_re;
    int  r3_im;
    int  rho2;
    int  resid;
    int  seeding;
    int  reseed;
    real scale;

    seq = int'(solver_result.tag.seq);
    loop_window_results++;
    if (!accepted.exists(seq) || !accepted[seq]) begin
      mismatch("result", $sformatf("result for window %0d that the qualifier did not accept", seq));
      return;
    end
    accepted.delete(seq);
    if (!snapshots.exists(seq)) begin
      mismatch("result", $sformatf("result for window %0d without a snapshot", seq));
      return;
    end
    snap = snapshots[seq];
    elem = int'(snap.tag.elem);
    if (elem >= NUM_ELEMENTS) begin
      mismatch("result", $sformatf("window %0d of element %0d", seq, elem));
      return;
    end
    status = nsd_loop_window_result(elem, int'(snap.tag.phi_shift), int'(block_step[seq]), snap.a,
                                    snap.b_re, snap.b_im, snap.c, snap.c1_re, snap.c1_im,
                                    snap.c2_re, snap.c2_im, snap.py, r3_re, r3_im, rho2, resid,
                                    seeding, reseed);
    if (status < 0) begin
      mismatch("result", $sformatf("result for window %0d without a solve start", seq));
      return;
    end
    if (solver_result.status !== res_status_e'(status) ||
        solver_result.r3_re !== R3_W'(r3_re) || solver_result.r3_im !== R3_W'(r3_im) ||
        solver_result.rho2 !== RHO2_W'(rho2) || solver_result.resid !== RHO2_W'(resid) ||
        solver_result.seeding !== 1'(seeding) || solver_result.reseed !== 1'(reseed) ||
        solver_result.tag !== snap.tag)
      mismatch("solver", $sformatf(
               "window %0d: status %0d r3 (%0d, %0d) rho2 %0d resid %0d seeding %b reseed %b, expected %0d (%0d, %0d) %0d %0d %0d %0d",
               seq, solver_result.status, solver_result.r3_re, solver_result.r3_im,
               solver_result.rho2, solver_result.resid, solver_result.seeding,
               solver_result.reseed, status, r3_re, r3_im, rho2, resid, seeding, reseed),
               $sformatf("element %0d p %0d block step %b reference %0d valid %0d, sums %0d %0d %0d %0d %0d %0d %0d %0d %0d",
                         elem, snap.tag.phi_shift, block_step[seq],
                         nsd_loop_ref_get(elem, "ref"), nsd_loop_ref_get(elem, "valid"), snap.a,
                         $signed(snap.b_re), $signed(snap.b_im), snap.c, $signed(snap.c1_re),
                         $signed(snap.c1_im), $signed(snap.c2_re), $signed(snap.c2_im), snap.py));
    if (reseed != 0) loop_reseeds[elem]++;
    if (seeding != 0) loop_seeding[elem]++;
    if (status == int'(RES_BLOCK_STEP)) loop_block_steps[elem]++;

    // The exact solve works on the integer phi, whose scale p the r3 format removes
    scale = real'(longint'(1) << snap.tag.phi_shift);
    loop_results.push_back('{
        cycle: cycle, seq: seq, elem: elem, status: int'(solver_result.status),
        r3_re: int'(solver_result.r3_re), r3_im: int'(solver_result.r3_im),
        rho2: int'(solver_result.rho2), resid: int'(solver_result.resid),
        phi_shift: int'(snap.tag.phi_shift), seeding: solver_result.seeding,
        reseed: solver_result.reseed, mode: int'(seq_ctrl_mode[elem]),
        r3_exact_re: scale * nsd_loop_r3_double(snap.a, snap.b_re, snap.b_im, snap.c,
                                                snap.c1_re, snap.c1_im, snap.c2_re,
                                                snap.c2_im, 0),
        r3_exact_im: scale * nsd_loop_r3_double(snap.a, snap.b_re, snap.b_im, snap.c,
                                                snap.c1_re, snap.c1_im, snap.c2_re,
                                                snap.c2_im, 1),
        code_i: snapshot_codes[seq][0], code_q: snapshot_codes[seq][1]});
  endfunction

  function automatic void check_job_result();
    int status;
    int k[4];
    int k_exp;

    loop_job_results++;
    status = nsd_loop_jacobian(int'(job_request.jac.j00), int'(job_request.jac.j01),
                               int'(job_request.jac.j10), int'(job_request.jac.j11),
                               int'(cfg.jac_tau), k[0], k[1], k[2], k[3], k_exp);
    if (solver_result.status !== res_status_e'(status) ||
        solver_result.kinv.k00 !== K_W'(k[0]) || solver_result.kinv.k01 !== K_W'(k[1]) ||
        solver_result.kinv.k10 !== K_W'(k[2]) || solver_result.kinv.k11 !== K_W'(k[3]) ||
        solver_result.kinv.k_exp !== K_EXP_W'(k_exp) ||
        solver_result.tag.elem !== job_request.elem)
      mismatch("jacobian", $sformatf("K %p status %0d, expected %0d %0d %0d %0d exp %0d status %0d",
                                     solver_result.kinv, solver_result.status, k[0], k[1], k[2],
                                     k[3], k_exp, status));
  endfunction

  // ---------------------------------------------------------------------------
  // Model outputs compared in every cycle, fetched in one call
  // ---------------------------------------------------------------------------
  typedef enum int {
    PEEK_MODE,
    PEEK_ENABLE,
    PEEK_IDENT_START,
    PEEK_ABANDON,
    PEEK_SKEW_START,
    PEEK_GRANT,
    PEEK_REFUSED,
    PEEK_DAC_I,
    PEEK_DAC_Q,
    PEEK_LOAD_PENDING,
    PEEK_REF_VALID,
    PEEK_FIELDS
  } peek_field_e;

  import "DPI-C" function void nsd_loop_peek(
    input  int     elements,
    output longint values    [NUM_ELEMENTS*PEEK_FIELDS],
    output longint references[NUM_ELEMENTS],
    output int     run_state
  );

  longint peek          [NUM_ELEMENTS*PEEK_FIELDS];
  longint peek_ref      [NUM_ELEMENTS];
  int     peek_run_state;

  function automatic longint peeked(input int e, input peek_field_e field);
    return peek[PEEK_FIELDS*e+int'(field)];
  endfunction

  // ---------------------------------------------------------------------------
  // Controller and sequencer, one step per clock
  // ---------------------------------------------------------------------------
  int  bank_check_count[NUM_ELEMENTS];
  int  converge_model[NUM_ELEMENTS];
  int  converge_seen[NUM_ELEMENTS];
  int  done_model[NUM_ELEMENTS];
  int  done_seen[NUM_ELEMENTS];
  int  rollback_model[NUM_ELEMENTS];
  int  rollback_seen[NUM_ELEMENTS];
  int  park_model[NUM_ELEMENTS];
  int  park_seen[NUM_ELEMENTS];
  int  clear_model[NUM_ELEMENTS];
  int  clear_seen[NUM_ELEMENTS];
  int  restart_pending[NUM_ELEMENTS];
  bit  command_last[NUM_ELEMENTS];
  int  epoch[NUM_ELEMENTS];
  bit  model_live;
  logic [NUM_ELEMENTS-1:0][CODE_W-1:0] dac_i_last;
  logic [NUM_ELEMENTS-1:0][CODE_W-1:0] dac_q_last;

  function automatic void compare_bank(input int e);
    bank_status_t status;
    longint expected[23];
    longint seen[23];
    string names[23] = '{"code_i", "code_q", "res_i", "res_q", "err_i", "err_q", "filt_i",
                         "filt_q", "j00", "j01", "j10", "j11", "ident_step", "mu_log2", "alarm",
                         "held_i", "held_q", "good_i", "good_q", "good_metric", "centre_err_i",
                         "centre_err_q", "trip_cause"};

    status = ctrl_bank_status[e];
    seen = '{longint'(status.code_i), longint'(status.code_q), longint'(status.res_i),
             longint'(status.res_q), longint'(status.err_i), longint'(status.err_q),
             longint'(status.filt_i), longint'(status.filt_q), longint'(status.jac.j00),
             longint'(status.jac.j01), longint'(status.jac.j10), longint'(status.jac.j11),
             longint'(status.ident_step), longint'(status.mu_log2),
             longint'(status.alarm), longint'(status.held_i), longint'(status.held_q),
             longint'(status.good_i), longint'(status.good_q), longint'(status.good_metric),
             longint'(status.centre_err_i), longint'(status.centre_err_q),
             longint'(status.trip_cause)};
    foreach (names[i]) begin
      expected[i] = nsd_loop_ctrl_get(e, names[i]);
      if (seen[i] != expected[i])
        mismatch(names[i], $sformatf("element %0d %s %0d, expected %0d", e, names[i], seen[i],
                                     expected[i]));
    end
    if (status.kinv.k00 !== K_W'(nsd_loop_ctrl_get(e, "k00")) ||
        status.kinv.k11 !== K_W'(nsd_loop_ctrl_get(e, "k11")) ||
        status.kinv.k_exp !== K_EXP_W'(nsd_loop_ctrl_get(e, "k_exp")))
      mismatch("kinv", $sformatf("element %0d K %p differs from the model", e, status.kinv));
    if (converge_seen[e] != converge_model[e])
      mismatch("converge", $sformatf("element %0d %0d TRACK entries, expected %0d", e,
                                     converge_seen[e], converge_model[e]));
    if (clear_seen[e] != clear_model[e])
      mismatch("ref_clear", $sformatf("element %0d %0d reference clears, expected %0d", e,
                                      clear_seen[e], clear_model[e]));
    if (rollback_seen[e] != rollback_model[e] || park_seen[e] != park_model[e])
      mismatch("trip", $sformatf("element %0d %0d rollbacks and %0d parks, expected %0d and %0d",
                                 e, rollback_seen[e], park_seen[e], rollback_model[e],
                                 park_model[e]));
  endfunction

  // A result reaches the model when its commit lands in the DUT, so that a grant
  // in between loads the same code in both
  typedef struct {
    result_t result;
    int      mode;
    int      obs_elem;
    int      settled;
    int      next_seq;
    int      epoch;
    int      due;
  } intake_t;

  intake_t intake[$];

  function automatic void apply_result(input intake_t item);
    int events;
    int target;
    int code_prior[2];

    target = int'(item.result.tag.elem);

    // An enable, identification start or abandon discards an update in flight,
    // and wins over an identification result of its own cycle
    if (!item.result.jacobian && item.epoch != epoch[target]) return;
    code_prior = '{int'(nsd_loop_ctrl_get(target, "code_i")), int'(nsd_loop_ctrl_get(target, "code_q"))};

    events = nsd_loop_ctrl_take(int'(item.result.jacobian), int'(item.result.status),
                                int'(item.result.seeding), target, int'(item.result.tag.seq),
                                int'(item.result.tag.log2n), int'(item.result.r3_re),
                                int'(item.result.r3_im), int'(item.result.kinv.k00),
                                int'(item.result.kinv.k01), int'(item.result.kinv.k10),
                                int'(item.result.kinv.k11), int'(item.result.kinv.k_exp),
                                item.mode, item.obs_elem, item.settled, item.next_seq);
    if (events[0]) loop_updates++;
    if (events[4]) converge_model[target]++;
    if (events[2]) done_model[target]++;
    if (events[10]) park_model[target]++;
    else if (events[9]) rollback_model[target]++;
    if (events[11]) loop_saves[target]++;
    if (events[9] || events[10]) begin
      loop_last_trip_cause[target] = int'(nsd_loop_ctrl_get(target, "trip_cause"));
      loop_trip_causes[target][loop_last_trip_cause[target] & 7]++;
    end
    if (events[0] && loop_update_log_on)
      loop_update_log.push_back('{
          cycle: cycle, elem: target, mode: item.mode, events: events,
          code_before: code_prior,
          code_after: '{int'(nsd_loop_ctrl_get(target, "code_i")),
                        int'(nsd_loop_ctrl_get(target, "code_q"))},
          err: '{int'(nsd_loop_ctrl_get(target, "err_i")), int'(nsd_loop_ctrl_get(target, "err_q"))},
          filt: '{int'(nsd_loop_ctrl_get(target, "filt_i")),
                  int'(nsd_loop_ctrl_get(target, "filt_q"))},
          held: '{nsd_loop_ctrl_get(target, "held_i") != 0, nsd_loop_ctrl_get(target, "held_q") != 0},
          excluded: nsd_loop_ctrl_get(target, "excluded") != 0});
    if (events[12]) restart_pending[target] = RESTART_WINDOW;
    if (trace)
      $display("loop trace %0d: result elem %0d seq %0d jac %0d status %0d mode %0d r3 %0d %0d events %h code %0d %0d good %0d %0d step %0d",
               cycle, target, item.result.tag.seq, item.result.jacobian, item.result.status,
               item.mode, $signed(item.result.r3_re), $signed(item.result.r3_im), events,
               nsd_loop_ctrl_get(target, "code_i"), nsd_loop_ctrl_get(target, "code_q"),
               nsd_loop_ctrl_get(target, "good_i"), nsd_loop_ctrl_get(target, "good_q"),
               nsd_loop_ctrl_get(target, "ident_step"));
    bank_check_count[target] = BANK_CHECK_DELAY;
  endfunction

  // The restart after a hold-off comes up to two cycles after its result
  function automatic bit restart_window(input int e);
    return restart_pending[e] > 0;
  endfunction

  function automatic void compare_references();
    for (int e = 0; e < NUM_ELEMENTS; e++) begin
      bit     valid;
      longint reference;
      valid     = peeked(e, PEEK_REF_VALID) != 0;
      reference = peek_ref[e];
      if (solver_ref_valid[e] !== valid || solver_resid_ref[e] !== RHO2_W'(reference))
        mismatch("reference", $sformatf("element %0d reference %0d valid %b, expected %0d %b", e,
                                        solver_resid_ref[e], solver_ref_valid[e], reference,
                                        valid));
    end
  endfunction

  function automatic int bits_of(input logic [NUM_ELEMENTS-1:0] value);
    return int'(value);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nsd_loop_ctrl_reset(NUM_ELEMENTS);
      nsd_loop_seq_reset(NUM_ELEMENTS);
      nsd_loop_ref_reset(NUM_ELEMENTS);
      void'(nsd_loop_ctrl_clears());
      ref_settle = 0;
      model_live = 1'b0;
      snapshots.delete();
      accepted.delete();
      intake.delete();
      for (int e = 0; e < NUM_ELEMENTS; e++) begin
        bank_check_count[e] = 0;
        converge_model[e]   = 0;
        converge_seen[e]    = 0;
        done_model[e]       = 0;
        done_seen[e]        = 0;
        rollback_model[e]   = 0;
        rollback_seen[e]    = 0;
        park_model[e]       = 0;
        park_seen[e]        = 0;
        clear_model[e]      = 0;
        clear_seen[e]       = 0;
        restart_pending[e]  = 0;
        command_last[e]     = 1'b0;
        epoch[e]            = 0;
      end
    end else begin
      int idle;
      int done;
      int observed;
      int clears;
      bit ref_event;
      run_state_e run_expected;

      if (!model_live || cfg != model_cfg) sync_cfg();
      model_live = 1'b1;
      nsd_loop_peek(NUM_ELEMENTS, peek, peek_ref, peek_run_state);

      // Poor-fit references, away from the cycles that change them
      ref_event = (solver_result.valid && !solver_result.jacobian) || |ctrl_solver_ref_clear;
      if (!ref_event && ref_settle == 0) compare_references();
      ref_settle = ref_event ? REF_SETTLE : (ref_settle > 0 ? ref_settle - 1 : 0);

      // Outputs of this cycle against the model's step of the last cycle
      for (int e = 0; e < NUM_ELEMENTS; e++) begin
        if (seq_ctrl_mode[e] !== mode_e'(peeked(e, PEEK_MODE)))
          mismatch("mode", $sformatf("element %0d mode %s, expected %0d", e,
                                     seq_ctrl_mode[e].name(), peeked(e, PEEK_MODE)));
        if (seq_ctrl_enable[e] !== 1'(peeked(e, PEEK_ENABLE)) ||
            seq_ctrl_ident_start[e] !== 1'(peeked(e, PEEK_IDENT_START)) ||
            seq_ctrl_abandon[e] !== 1'(peeked(e, PEEK_ABANDON)))
          mismatch("command", $sformatf("element %0d enable %b start %b abandon %b, expected %0d %0d %0d",
                                        e, seq_ctrl_enable[e], seq_ctrl_ident_start[e],
                                        seq_ctrl_abandon[e], peeked(e, PEEK_ENABLE),
                                        peeked(e, PEEK_IDENT_START), peeked(e, PEEK_ABANDON)));
        if (seq_skew_start[e] !== 1'(peeked(e, PEEK_SKEW_START)))
          mismatch("skew_start", $sformatf("element %0d skew start %b, expected %0d", e,
                                           seq_skew_start[e], peeked(e, PEEK_SKEW_START)));
        if (seq_ctrl_grant[e] !== 1'(peeked(e, PEEK_GRANT)))
          mismatch("grant", $sformatf("element %0d grant %b, expected %0d", e, seq_ctrl_grant[e],
                                      peeked(e, PEEK_GRANT)));
        if (seq_enable_refused[e] !== 1'(peeked(e, PEEK_REFUSED)))
          mismatch("refused", $sformatf("element %0d refused %b, expected %0d", e,
                                        seq_enable_refused[e], peeked(e, PEEK_REFUSED)));
        if (dac_i[e] !== CODE_W'(peeked(e, PEEK_DAC_I)) ||
            dac_q[e] !== CODE_W'(peeked(e, PEEK_DAC_Q)))
          mismatch("dac", $sformatf("element %0d DAC %0d %0d, expected %0d %0d", e, dac_i[e],
                                    dac_q[e], peeked(e, PEEK_DAC_I), peeked(e, PEEK_DAC_Q)));
        if (ctrl_seq_load_pending[e] !== 1'(peeked(e, PEEK_LOAD_PENDING)) &&
            !ctrl_seq_busy && intake.size() == 0 && bank_check_count[e] == 0)
          mismatch("load_pending", $sformatf("element %0d load pending %b, expected %0d", e,
                                             ctrl_seq_load_pending[e],
                                             peeked(e, PEEK_LOAD_PENDING)));
      end
      run_expected = run_state_e'(peek_run_state);
      if (seq_status.run_state !== run_expected)
        mismatch("run", $sformatf("run state %s, expected %s", seq_status.run_state.name(),
                                  run_expected.name()));

      // Load bookkeeping
      loop_load_pending = 4'(ctrl_seq_load_pending);
      for (int e = 0; e < NUM_ELEMENTS; e++) begin
        loop_mode[e]       = int'(seq_ctrl_mode[e]);
        loop_ident_step[e] = int'(ctrl_bank_status[e].ident_step);
        loop_code[e][0]    = int'(ctrl_bank_status[e].code_i);
        loop_code[e][1]    = int'(ctrl_bank_status[e].code_q);
        loop_good[e][0]    = int'(ctrl_bank_status[e].good_i);
        loop_good[e][1]    = int'(ctrl_bank_status[e].good_q);
        loop_alarm[e]      = ctrl_bank_status[e].alarm;
        if (dac_load[e]) begin
          if (dac_i[e] != dac_i_last[e]) loop_code_changes[e][0]++;
          if (dac_q[e] != dac_q_last[e]) loop_code_changes[e][1]++;
        end
        dac_i_last[e] = dac_i[e];
        dac_q_last[e] = dac_q[e];
        if (ctrl_seq_converge[e]) converge_seen[e]++;
        if (ctrl_seq_ident_done[e]) done_seen[e]++;
        if (ctrl_seq_rollback[e]) begin
          rollback_seen[e]++;
          loop_rollbacks[e]++;
        end
        if (ctrl_seq_park[e]) begin
          park_seen[e]++;
          loop_parks[e]++;
        end
        if (ctrl_seq_rollback[e] && ctrl_seq_park[e])
          mismatch("trip", $sformatf("element %0d rollback and park together", e));
      end

      // Solver results and Jacobian jobs. The solver reads its reference in the
      // start cycle, and a clear in any cycle up to the result cancels the update.
      // The start is taken inside the solver, because an accept can wait for a
      // busy solver and is then not the start.
      if (solver_start_window) nsd_loop_window_start(int'(corr_snap.tag.elem));
      for (int e = 0; e < NUM_ELEMENTS; e++) if (ctrl_solver_ref_clear[e]) nsd_loop_ref_clear(e);
      if (solver_jac_ready) begin
        int elem;
        int j[4];
        job_request = ctrl_jac_req;
        if (nsd_loop_ctrl_job_request(elem, j[0], j[1], j[2], j[3]) == 0)
          mismatch("job", "Jacobian job accepted that the model does not request");
        else if (ctrl_jac_req.elem !== ELEM_W'(elem) || ctrl_jac_req.jac.j00 !== JAC_W'(j[0]) ||
                 ctrl_jac_req.jac.j01 !== JAC_W'(j[1]) || ctrl_jac_req.jac.j10 !== JAC_W'(j[2]) ||
                 ctrl_jac_req.jac.j11 !== JAC_W'(j[3]))
          mismatch("job", $sformatf("request %p, expected element %0d J %0d %0d %0d %0d",
                                    ctrl_jac_req, elem, j[0], j[1], j[2], j[3]));
        nsd_loop_ctrl_job_accept();
      end
      if (solver_result.valid) begin
        if (solver_result.jacobian) check_job_result();
        else check_window_result();
        if (int'(solver_result.tag.elem) < NUM_ELEMENTS) begin
          intake_t item;
          item.result   = solver_result;
          item.mode     = int'(seq_ctrl_mode[solver_result.tag.elem]);
          item.obs_elem = int'(seq_ctrl_obs_elem);
          item.settled  = int'(seq_ctrl_obs_settled);
          item.next_seq = int'(fe_status.next_seq);
          item.epoch    = epoch[solver_result.tag.elem];
          item.due      = !solver_result.jacobian && item.mode == int'(MODE_IDENTIFY) ?
                          1 : UPDATE_DELAY;
          intake.push_back(item);
        end
      end

      // Reference clears of the controller, the cycle after a command and with a trip
      for (int e = 0; e < NUM_ELEMENTS; e++) begin
        if (ctrl_solver_ref_clear[e] !== (command_last[e] || ctrl_seq_rollback[e] ||
                                          ctrl_seq_park[e]) && !restart_window(e))
          mismatch("ref_clear", $sformatf("element %0d reference clear %b after command %b, trip %b",
                                          e, ctrl_solver_ref_clear[e], command_last[e],
                                          ctrl_seq_rollback[e] || ctrl_seq_park[e]));
        command_last[e] = seq_ctrl_enable[e] || seq_ctrl_ident_start[e];
        if (restart_pending[e] > 0) restart_pending[e]--;
        if (ctrl_solver_ref_clear[e]) begin
          if (restart_window(e) && !ctrl_seq_rollback[e] && !ctrl_seq_park[e])
            restart_pending[e] = 0;
          clear_seen[e]++;
          loop_ref_clears[e]++;
          if (trace) $display("loop trace %0d: elem %0d reference clear", cycle, e);
        end
      end

      // Grants, then commands in their priority order. A commit in the grant
      // cycle lands after the load, so the grant takes the codes from before it.
      for (int e = 0; e < NUM_ELEMENTS; e++) begin
        if (seq_ctrl_grant[e]) void'(nsd_loop_ctrl_grant(e, int'(fe_status.next_seq)));
        if (seq_ctrl_enable[e] || seq_ctrl_abandon[e] || seq_ctrl_ident_start[e]) begin
          epoch[e]++;
          if (trace)
            $display("loop trace %0d: elem %0d enable %b abandon %b start %b mode %s", cycle, e,
                     seq_ctrl_enable[e], seq_ctrl_abandon[e], seq_ctrl_ident_start[e],
                     seq_ctrl_mode[e].name());
        end
        if (trace && (ctrl_seq_rollback[e] || ctrl_seq_park[e] || ctrl_seq_converge[e] ||
                      ctrl_seq_ident_done[e] || dac_load[e]))
          $display("loop trace %0d: elem %0d rollback %b park %b converge %b done %b load %b dac %0d %0d",
                   cycle, e, ctrl_seq_rollback[e], ctrl_seq_park[e], ctrl_seq_converge[e],
                   ctrl_seq_ident_done[e], dac_load[e], dac_i[e], dac_q[e]);
        if (seq_ctrl_abandon[e]) loop_abandons[e]++;
        if (seq_ctrl_ident_start[e]) loop_ident_starts[e]++;
        if (seq_ctrl_enable[e]) nsd_loop_ctrl_enable(e);
        else if (seq_ctrl_abandon[e]) nsd_loop_ctrl_abandon(e);
        else if (seq_ctrl_ident_start[e]) nsd_loop_ctrl_ident_start(e);

        // The command's commit has no stated latency, so the bank is compared later
        if ((seq_ctrl_enable[e] || seq_ctrl_abandon[e] || seq_ctrl_ident_start[e]) &&
            bank_check_count[e] > 0)
          bank_check_count[e] = BANK_CHECK_DELAY;
      end
      foreach (intake[i]) intake[i].due--;
      while (intake.size() != 0 && intake[0].due <= 0) apply_result(intake.pop_front());
      done = nsd_loop_ctrl_tick(int'(fe_status.next_seq));
      for (int e = 0; e < NUM_ELEMENTS; e++) if (done[e]) done_model[e]++;
      clears = nsd_loop_ctrl_clears();
      for (int e = 0; e < NUM_ELEMENTS; e++) if (clears[e]) clear_model[e]++;

      // Bank contents once an update has landed
      for (int e = 0; e < NUM_ELEMENTS; e++) begin
        if (bank_check_count[e] > 0) begin
          bank_check_count[e]--;
          if (bank_check_count[e] == 0) compare_bank(e);
        end
      end

      // Sequencer step
      idle = !(fe_seq_busy || qual_seq_busy || corr_seq_busy || qual_verdict.valid ||
               solver_busy || solver_seq_solve_start || solver_jac_ready ||
               solver_result.valid || ctrl_seq_busy || ctrl_seq_jac_pending);
      observed = 0;
      for (int e = 0; e < NUM_ELEMENTS; e++)
        if (int'(seq_ctrl_obs_elem) == e && seq_ctrl_obs_settled && !seq_switch_pending)
          observed[e] = 1'b1;
      nsd_loop_seq_step(int'(tx_en), int'(load_strobe), idle, int'(seq_switch_pending),
                        observed, bits_of(ctrl_seq_ident_done), bits_of(ctrl_seq_ident_fail),
                        bits_of(ctrl_seq_converge), bits_of(ctrl_seq_rollback),
                        bits_of(ctrl_seq_park), bits_of(skew_seq_done),
                        bits_of(ctrl_seq_load_pending), bits_of(ctrl_seq_restore_pending));
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------
  // An update reads the hysteresis two cycles before its residual shows, and
  // a later write of the field applies from the next update, so each residual
  // is held to the largest hysteresis of the three cycles up to its change.
  logic [CODE_FRAC-2:0] track_hyst_prev[2];

  always @(posedge clk) begin
    track_hyst_prev[0] <= cfg.track_hyst;
    track_hyst_prev[1] <= track_hyst_prev[0];
  end

  for (genvar e = 0; e < NUM_ELEMENTS; e++) begin : g_element
    logic signed [RES_W-1:0] res_i_prev;
    logic signed [RES_W-1:0] res_q_prev;
    int                      limit_held;
    int                      residual_limit;
    int                      hyst_recent;

    always_comb begin
      hyst_recent = int'(cfg.track_hyst);
      if (int'(track_hyst_prev[0]) > hyst_recent) hyst_recent = int'(track_hyst_prev[0]);
      if (int'(track_hyst_prev[1]) > hyst_recent) hyst_recent = int'(track_hyst_prev[1]);
      residual_limit = limit_held;
      if (ctrl_bank_status[e].res_i != res_i_prev || ctrl_bank_status[e].res_q != res_q_prev)
        residual_limit = HALF_CODE + hyst_recent;
    end

    always @(posedge clk) begin
      res_i_prev <= ctrl_bank_status[e].res_i;
      res_q_prev <= ctrl_bank_status[e].res_q;
      limit_held <= rst_n ? residual_limit : HALF_CODE + int'(cfg.track_hyst);
    end

    residual_within_hysteresis :
    assert property (@(posedge clk) disable iff (!rst_n)
      ($signed(ctrl_bank_status[e].res_i) <= residual_limit) &&
      ($signed(ctrl_bank_status[e].res_i) >= -residual_limit) &&
      ($signed(ctrl_bank_status[e].res_q) <= residual_limit) &&
      ($signed(ctrl_bank_status[e].res_q) >= -residual_limit))
    else mismatch("residual", $sformatf("element %0d residual beyond half a code plus the hysteresis of its update", e));

    codes_within_bounds :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_ctrl_mode[e] inside {MODE_ADAPT, MODE_TRACK} |->
        ctrl_bank_status[e].code_i >= cfg.code_min_i &&
        ctrl_bank_status[e].code_i <= cfg.code_max_i &&
        ctrl_bank_status[e].code_q >= cfg.code_min_q &&
        ctrl_bank_status[e].code_q <= cfg.code_max_q)
    else mismatch("bounds", $sformatf("element %0d committed code outside its bounds", e));
  end

  // ---------------------------------------------------------------------------
  // Hold bound after TX-off or freeze
  // ---------------------------------------------------------------------------
  longint hold_request_cycle;
  bit     hold_pending;
  bit     tx_en_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle        <= 0;
      hold_pending <= 1'b0;
      tx_en_last   <= 1'b0;
    end else begin
      cycle      <= cycle + 1;
      tx_en_last <= tx_en;
      if (seq_status.run_state == RUN_RUN && !hold_pending && (!tx_en || cfg.freeze)) begin
        hold_pending       <= 1'b1;
        hold_request_cycle <= cycle;
        loop_hold_bound    = int'(fe_delay) + HOLD_MARGIN;
      end
      if (hold_pending && seq_status.run_state == RUN_HOLD) begin
        int latency;
        latency = int'(cycle - hold_request_cycle);
        hold_pending <= 1'b0;
        loop_hold_entries++;
        if (latency > loop_hold_worst) loop_hold_worst = latency;
        if (LOG2N_LOW >= LOG2N_MIN && latency > loop_hold_bound)
          mismatch("hold", $sformatf("HOLD reached %0d cycles after the request, bound %0d",
                                     latency, loop_hold_bound));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pairs of every window, for the double-precision reference
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && loop_pair_file != 0 && fe_bus.pair) begin
      // Cast to int first: Verilator prints a signed field inside a packed
      // struct with the bits of the fields above it.
      $fdisplay(loop_pair_file, "%0d %0d %0d %0d %0d %0d", fe_bus.tag.seq, int'(fe_bus.x.re),
                int'(fe_bus.x.im), int'(fe_bus.y.re), int'(fe_bus.y.im), fe_bus.clip);
    end
  end

  final begin
    foreach (field_errors[key])
      $display("loop checker: %s mismatched %0d times", key, field_errors[key]);
    for (int e = 0; e < NUM_ELEMENTS; e++) begin
      if (done_seen[e] != done_model[e])
        $display("loop checker: element %0d identification done %0d times, expected %0d", e,
                 done_seen[e], done_model[e]);
    end
  end

endmodule

bind nsd_core nsd_loop_checker #(
  .NUM_ELEMENTS (NUM_ELEMENTS),
  .LOG2N_LOW    (LOG2N_LOW)
) u_loop_checker (
  .clk                      (clk),
  .rst_n                    (rst_n_sync),
  .cfg                      (regs_cfg),
  .fe_delay                 (u_obs_frontend.delay_used),
  .seq_switch_pending       (u_sequencer.switch_pending_q),
  .tx_en                    (tx_en),
  .load_strobe              (load_strobe),
  .fe_bus                   (fe_bus),
  .fe_status                (fe_status),
  .fe_seq_busy              (fe_seq_busy),
  .qual_seq_busy            (qual_seq_busy),
  .corr_seq_busy            (corr_seq_busy),
  .qual_verdict             (qual_verdict),
  .corr_snap_valid          (corr_snap_valid),
  .corr_snap                (corr_snap),
  .ctrl_jac_req             (ctrl_jac_req),
  .solver_jac_ready         (solver_jac_ready),
  .solver_result            (solver_result),
  .solver_resid_ref         (solver_resid_ref),
  .solver_ref_valid         (solver_ref_valid),
  .ctrl_solver_ref_clear    (ctrl_solver_ref_clear),
  .solver_busy              (solver_busy),
  .solver_seq_solve_start   (u_sequencer.solver_seq_solve_start),
  .solver_start_window      (u_solver.start_window),
  .seq_ctrl_mode            (seq_ctrl_mode),
  .seq_ctrl_enable          (seq_ctrl_enable),
  .seq_ctrl_ident_start     (seq_ctrl_ident_start),
  .seq_ctrl_abandon         (seq_ctrl_abandon),
  .seq_ctrl_grant           (seq_ctrl_grant),
  .seq_ctrl_obs_elem        (seq_ctrl_obs_elem),
  .seq_ctrl_obs_settled     (seq_ctrl_obs_settled),
  .seq_status               (seq_status),
  .seq_enable_refused       (seq_enable_refused),
  .ctrl_seq_ident_done      (ctrl_seq_ident_done),
  .ctrl_seq_ident_fail      (ctrl_seq_ident_fail),
  .ctrl_seq_converge        (ctrl_seq_converge),
  .ctrl_seq_rollback        (ctrl_seq_rollback),
  .ctrl_seq_park            (ctrl_seq_park),
  .skew_seq_done            (skew_seq_done),
  .seq_skew_start           (seq_skew_start),
  .ctrl_seq_load_pending    (ctrl_seq_load_pending),
  .ctrl_seq_restore_pending (ctrl_seq_restore_pending),
  .ctrl_seq_busy            (ctrl_seq_busy),
  .ctrl_seq_jac_pending     (ctrl_seq_jac_pending),
  .ctrl_bank_status         (ctrl_bank_status),
  .dac_i                    (dac_i),
  .dac_q                    (dac_q),
  .dac_load                 (dac_load)
);
