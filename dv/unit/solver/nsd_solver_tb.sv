// =============================================================================
// nsd_solver_tb.sv
// Unit testbench of the solver against the loop model
// =============================================================================

module nsd_solver_tb #(
    parameter int ELEMENTS = 4
);
  import nsd_pkg::*;

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  import "DPI-C" function int nsd_loop_solve_ext(
    input longint a,
    input longint b_re,
    input longint b_im,
    input longint c,
    input longint c1_re,
    input longint c1_im,
    input longint c2_re,
    input longint c2_im,
    input longint py,
    input int phi_shift,
    input int block_step,
    input int det_tau,
    input int resid_max,
    input int ref_valid,
    input int ref_limit,
    output int r3_re,
    output int r3_im,
    output int rho2,
    output int resid
  );

  import "DPI-C" function int nsd_solver_stim_window(
    input int seed,
    input int log2n,
    input real amplitude,
    input real r3_re,
    input real r3_im,
    input real snr_db,
    input int phi_shift,
    output longint a,
    output longint b_re,
    output longint b_im,
    output longint c,
    output longint c1_re,
    output longint c1_im,
    output longint c2_re,
    output longint c2_im,
    output longint py
  );

  import "DPI-C" function real nsd_solver_stim_r3(
    input longint a,
    input longint b_re,
    input longint b_im,
    input longint c,
    input longint c1_re,
    input longint c1_im,
    input longint c2_re,
    input longint c2_im,
    input int phi_shift,
    input int part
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

  import "DPI-C" function void nsd_loop_window(
    input int seed,
    input int log2n,
    input int kind,
    input real amplitude,
    input real r3_re,
    input real r3_im,
    input real snr_db,
    input real step_db,
    input int step_pairs,
    output longint a,
    output longint b_re,
    output longint b_im,
    output longint c,
    output longint c1_re,
    output longint c1_im,
    output longint c2_re,
    output longint c2_im,
    output longint py
  );

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam realtime CLK_PERIOD     = 12.5ns;
  localparam int      SOLVE_LIMIT    = 400;
  localparam int      JOB_LIMIT      = 200;
  localparam int      RELEASE_LIMIT  = 2;
  localparam int      WATCHDOG       = 4_000_000;

  localparam int      KIND_GAUSS     = 0;
  localparam int      KIND_CONSTANT  = 1;
  localparam int      KIND_TWO_LEVEL = 2;
  localparam int      KIND_UNIFORM   = 3;

  localparam int      REF_SUM_MAX    = (1 << 23) - 1;
  localparam real     EIGHTH         = 0.125;

  // ---------------------------------------------------------------------------
  // Expected results
  // ---------------------------------------------------------------------------
  typedef struct {
    win_tag_t    tag;
    res_status_e status;
    int          r3_re;
    int          r3_im;
    int          rho2;
    int          resid;
    longint      ready;
    real         r3_re_ref;
    real         r3_im_ref;
    bit          seeding;
    bit          reseed;
    bit          cancel;
    int          element;
    int          filter_log2;
    int          reseed_after;
    bit          absolute_poor;
  } window_expect_t;

  // Poor-fit reference of one element, the testbench's own copy
  typedef struct {
    bit     valid;
    int     count;
    longint sum;
    int     value;
    int     poor_run;
  } reference_t;

  typedef struct {
    logic [ELEM_W-1:0] elem;
    res_status_e       status;
    int                k00;
    int                k01;
    int                k10;
    int                k11;
    int                k_exp;
    longint            accepted;
  } job_expect_t;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  logic      clk;
  logic      rst_n;
  cfg_t      cfg;
  verdict_t  qual_verdict;
  logic      corr_snap_valid;
  snapshot_t corr_snap;
  logic      solver_corr_release;
  jac_req_t  ctrl_jac_req;
  logic      solver_jac_ready;
  result_t   solver_result;
  logic      solver_busy;
  logic [ELEMENTS-1:0]             ctrl_solver_ref_clear;
  logic [ELEMENTS-1:0][RHO2_W-1:0] solver_resid_ref;
  logic [ELEMENTS-1:0]             solver_ref_valid;

  nsd_solver #(
    .NUM_ELEMENTS(ELEMENTS)
  ) dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cfg                  (cfg),
    .qual_verdict         (qual_verdict),
    .corr_snap_valid      (corr_snap_valid),
    .corr_snap            (corr_snap),
    .solver_corr_release  (solver_corr_release),
    .ctrl_jac_req         (ctrl_jac_req),
    .solver_jac_ready     (solver_jac_ready),
    .solver_result        (solver_result),
    .solver_busy          (solver_busy),
    .ctrl_solver_ref_clear(ctrl_solver_ref_clear),
    .solver_resid_ref     (solver_resid_ref),
    .solver_ref_valid     (solver_ref_valid)
  );

  // ---------------------------------------------------------------------------
  // Clock, cycle count and watchdog
  // ---------------------------------------------------------------------------
  longint cycle;
  string  test_name;
  string  report_name;
  int     seed;
  int     errors;

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED %s cycle watchdog at %0d cycles", report_name, cycle);
      $fatal(1, "cycle watchdog");
    end
  end

  function automatic void fail(input string message);
    errors++;
    $error("%s at cycle %0d", message, cycle);
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard state
  // ---------------------------------------------------------------------------
  window_expect_t window_queue[$];
  job_expect_t    job_queue[$];
  int             window_results;
  int             job_results;
  int             status_count[8];
  int             max_solve_latency;
  int             max_job_latency;
  longint         job_done_cycle;
  longint         job_accept_cycle;
  bit             job_running;
  real            worst_ref_error;
  logic [SEQ_W-1:0] next_seq;
  reference_t     references[ELEMENTS];
  bit             hold_clear;
  int             seeding_results;
  int             reseed_results;
  int             reference_poor;
  int             absolute_poor;
  int             block_results;
  int             cancelled_results;
  int             reseed_values[4] = '{3, 1, 255, 0};

  // ---------------------------------------------------------------------------
  // Result monitor
  // ---------------------------------------------------------------------------
  // A result's write lands before a clear of the same cycle, as in the design.
  always @(posedge clk) begin
    if (rst_n && solver_result.valid) begin
      if (!solver_busy) fail("solver_busy low in the result cycle");
      if (solver_result.jacobian) check_job();
      else check_window();
    end
    if (rst_n) begin
      for (int e = 0; e < ELEMENTS; e++) begin
        if (ctrl_solver_ref_clear[e]) reference_clear(e);
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < ELEMENTS; e++) begin
        if (solver_ref_valid[e] !== references[e].valid ||
            solver_resid_ref[e] !== RHO2_W'(references[e].value))
          fail($sformatf("element %0d reference valid %b value %0d, expected %b and %0d", e,
                         solver_ref_valid[e], solver_resid_ref[e], references[e].valid,
                         references[e].value));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  function automatic int element_of(input win_tag_t tag);
    return int'(tag.elem) % ELEMENTS;
  endfunction

  function automatic void reference_reset();
    foreach (references[e]) references[e] = '{valid: 1'b0, count: 0, sum: 0, value: 0, poor_run: 0};
  endfunction

  // A clear cancels the write of a window of that element still in the solver
  function automatic void reference_clear(input int element);
    references[element] = '{valid: 1'b0, count: 0, sum: 0, value: 0, poor_run: 0};
    foreach (window_queue[i])
      if (window_queue[i].element == element) window_queue[i].cancel = 1'b1;
  endfunction

  function automatic int scaled_reference(input longint sum, input int filter_log2);
    longint value;

    value = sum >>> filter_log2;
    return (value > 65535) ? 65535 : int'(value);
  endfunction

  function automatic void reference_update(input window_expect_t item);
    reference_t state;

    if (item.cancel) begin
      cancelled_results++;
      return;
    end
    state = references[item.element];
    if (item.status == RES_OK && !state.valid) begin
      state.sum += item.resid;
      state.count++;
      if (state.count >= (1 << item.filter_log2)) begin
        state.valid = 1'b1;
        state.value = scaled_reference(state.sum, item.filter_log2);
      end
    end else if (item.status == RES_OK) begin
      state.sum      = state.sum - (state.sum >>> item.filter_log2) + item.resid;
      state.value    = scaled_reference(state.sum, item.filter_log2);
      state.poor_run = 0;
    end else if (item.status == RES_RESIDUAL && state.valid) begin
      if (state.poor_run < 255) state.poor_run++;
      if (item.reseed_after != 0 && state.poor_run >= item.reseed_after)
        state = '{valid: 1'b0, count: 0, sum: 0, value: 0, poor_run: 0};
    end
    if (state.sum > REF_SUM_MAX) fail($sformatf("reference sum %0d out of range", state.sum));
    references[item.element] = state;
  endfunction

  function automatic void check_window();
    window_expect_t expect_item;
    longint latency;

    if (window_queue.size() == 0) begin
      fail($sformatf("unexpected window result seq %0d", solver_result.tag.seq));
      return;
    end
    expect_item = window_queue.pop_front();
    window_results++;
    status_count[expect_item.status]++;

    if (solver_result.tag !== expect_item.tag)
      fail($sformatf("window tag %p, expected %p", solver_result.tag, expect_item.tag));
    if (solver_result.status !== expect_item.status)
      fail($sformatf("seq %0d status %s, expected %s", expect_item.tag.seq,
                     solver_result.status.name(), expect_item.status.name()));
    if (solver_result.r3_re !== R3_W'(expect_item.r3_re) ||
        solver_result.r3_im !== R3_W'(expect_item.r3_im))
      fail($sformatf("seq %0d r3 (%0d, %0d), expected (%0d, %0d)", expect_item.tag.seq,
                     solver_result.r3_re, solver_result.r3_im, expect_item.r3_re,
                     expect_item.r3_im));
    if (solver_result.rho2 !== RHO2_W'(expect_item.rho2) ||
        solver_result.resid !== RHO2_W'(expect_item.resid))
      fail($sformatf("seq %0d rho2 %0d resid %0d, expected %0d and %0d", expect_item.tag.seq,
                     solver_result.rho2, solver_result.resid, expect_item.rho2,
                     expect_item.resid));
    if (solver_result.kinv !== '0) fail("kinv not zero in a window result");
    if (solver_result.seeding !== expect_item.seeding || solver_result.reseed !== expect_item.reseed)
      fail($sformatf("seq %0d seeding %b reseed %b, expected %b and %b", expect_item.tag.seq,
                     solver_result.seeding, solver_result.reseed, expect_item.seeding,
                     expect_item.reseed));
    if (expect_item.seeding) seeding_results++;
    if (expect_item.reseed) reseed_results++;
    if (expect_item.status == RES_BLOCK_STEP) block_results++;
    if (expect_item.status == RES_RESIDUAL) begin
      if (expect_item.absolute_poor) absolute_poor++;
      else reference_poor++;
    end
    reference_update(expect_item);
    if (expect_item.status == RES_OK) begin
      real error;
      error = r3_error(solver_result.r3_re, expect_item.r3_re_ref);
      if (r3_error(solver_result.r3_im, expect_item.r3_im_ref) > error)
        error = r3_error(solver_result.r3_im, expect_item.r3_im_ref);
      if (error > worst_ref_error) worst_ref_error = error;
    end

    // A job that was running when the window became ready delays it once
    latency = cycle - expect_item.ready;
    if (job_done_cycle > expect_item.ready) latency = cycle - job_done_cycle;
    if (latency > max_solve_latency) max_solve_latency = int'(latency);
    if (latency > SOLVE_LIMIT)
      fail($sformatf("seq %0d solve took %0d cycles", expect_item.tag.seq, latency));
  endfunction

  // Distance from the double-precision solve of the same sums, in LSB-equivalents
  // of the smallest supported a3 per code (2^-11)
  function automatic real r3_error(input logic signed [R3_W-1:0] fixed, input real reference);
    real difference;

    difference = real'(fixed) / real'(1 << R3_FRAC) - reference;
    if (difference < 0.0) difference = -difference;
    return difference * 2048.0;
  endfunction

  function automatic void check_job();
    job_expect_t expect_item;
    longint latency;

    job_done_cycle = cycle;
    job_running = 1'b0;
    if (job_queue.size() == 0) begin
      fail("unexpected Jacobian result");
      return;
    end
    expect_item = job_queue.pop_front();
    job_results++;
    status_count[expect_item.status]++;

    if (solver_result.status !== expect_item.status)
      fail($sformatf("job status %s, expected %s", solver_result.status.name(),
                     expect_item.status.name()));
    if (solver_result.tag.elem !== expect_item.elem || solver_result.tag.seq !== '0 ||
        solver_result.tag.log2n !== '0)
      fail($sformatf("job tag %p, expected element %0d", solver_result.tag, expect_item.elem));
    if (solver_result.kinv.k00 !== K_W'(expect_item.k00) ||
        solver_result.kinv.k01 !== K_W'(expect_item.k01) ||
        solver_result.kinv.k10 !== K_W'(expect_item.k10) ||
        solver_result.kinv.k11 !== K_W'(expect_item.k11) ||
        solver_result.kinv.k_exp !== K_EXP_W'(expect_item.k_exp))
      fail($sformatf("K %p, expected %0d %0d %0d %0d exp %0d", solver_result.kinv,
                     expect_item.k00, expect_item.k01, expect_item.k10, expect_item.k11,
                     expect_item.k_exp));
    if (solver_result.r3_re !== '0 || solver_result.r3_im !== '0 || solver_result.rho2 !== '0 ||
        solver_result.resid !== '0)
      fail("r3, rho2 or resid not zero in a job result");

    latency = cycle - expect_item.accepted;
    if (latency > max_job_latency) max_job_latency = int'(latency);
    if (latency > JOB_LIMIT) fail($sformatf("job took %0d cycles", latency));
  endfunction

  // ---------------------------------------------------------------------------
  // Protocol checks
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      if (solver_jac_ready && !ctrl_jac_req.valid) fail("solver_jac_ready without a request");
      if (solver_corr_release && !corr_snap_valid) fail("release without a snapshot");
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  task automatic send_verdict(input win_tag_t tag, input bit accept, input bit block_step = 1'b0);
    @(negedge clk);
    qual_verdict.valid      = 1'b1;
    qual_verdict.accept     = accept;
    qual_verdict.block_step = accept && block_step;
    qual_verdict.cause      = accept ? CAUSE_NONE : CAUSE_POWER_LOW;
    qual_verdict.cause_mask = accept ? '0 : cause_mask_t'(1 << CAUSE_POWER_LOW);
    qual_verdict.tag        = tag;
    @(negedge clk);
    qual_verdict = '0;
  endtask

  // The expected result is formed from the sums the DUT sees and from the
  // element's reference as it stands when the solve starts.
  function automatic res_status_e expect_window(input snapshot_t snap, input bit block_step,
                                                input longint ready);
    window_expect_t item;
    reference_t state;
    int status;
    int limit;
    int r3_re, r3_im, rho2, resid;

    item.element      = element_of(snap.tag);
    state             = references[item.element];
    limit             = state.value << cfg.resid_ref_gain_log2;
    item.filter_log2  = int'(cfg.resid_ref_log2);
    item.reseed_after = int'(cfg.poor_fit_reseed);
    status = nsd_loop_solve_ext(snap.a, snap.b_re, snap.b_im, snap.c, snap.c1_re, snap.c1_im,
                                snap.c2_re, snap.c2_im, snap.py, int'(snap.tag.phi_shift),
                                int'(block_step), int'(cfg.det_tau), int'(cfg.resid_max),
                                int'(state.valid), limit, item.r3_re, item.r3_im, item.rho2,
                                item.resid);
    item.status  = res_status_e'(status);
    item.seeding = !state.valid;
    item.reseed  = state.valid && item.status == RES_RESIDUAL && item.reseed_after != 0 &&
                   ((state.poor_run < 255 ? state.poor_run + 1 : 255) >= item.reseed_after);
    item.cancel  = 1'b0;
    item.absolute_poor = 1'b0;
    if (item.status == RES_RESIDUAL) begin
      status = nsd_loop_solve_ext(snap.a, snap.b_re, snap.b_im, snap.c, snap.c1_re, snap.c1_im,
                                  snap.c2_re, snap.c2_im, snap.py, int'(snap.tag.phi_shift),
                                  0, int'(cfg.det_tau), int'(cfg.resid_max), 0, 0, r3_re,
                                  r3_im, rho2, resid);
      item.absolute_poor = (status == RES_RESIDUAL);
    end
    item.tag       = snap.tag;
    item.ready     = ready;
    item.r3_re_ref = nsd_solver_stim_r3(snap.a, snap.b_re, snap.b_im, snap.c, snap.c1_re,
                                        snap.c1_im, snap.c2_re, snap.c2_im,
                                        int'(snap.tag.phi_shift), 0);
    item.r3_im_ref = nsd_solver_stim_r3(snap.a, snap.b_re, snap.b_im, snap.c, snap.c1_re,
                                        snap.c1_im, snap.c2_re, snap.c2_im,
                                        int'(snap.tag.phi_shift), 1);
    window_queue.push_back(item);
    return item.status;
  endfunction

  // One window: snapshot and verdict in either order, then wait for release
  // The expectation is formed at the release, which follows the solve start
  // and so every earlier result.
  task automatic run_window(input snapshot_t snap, input bit accept, input bit verdict_first,
                            input int gap, input int intent = -1, input bit block_step = 1'b0);
    longint present;
    res_status_e status;
    res_status_e wanted;
    longint deadline;

    if (verdict_first) begin
      send_verdict(snap.tag, accept, block_step);
      repeat (gap) @(negedge clk);
      @(negedge clk);
      corr_snap_valid = 1'b1;
      corr_snap       = snap;
    end else begin
      @(negedge clk);
      corr_snap_valid = 1'b1;
      corr_snap       = snap;
      repeat (gap) @(negedge clk);
      send_verdict(snap.tag, accept, block_step);
    end
    present = cycle;

    deadline = cycle + SOLVE_LIMIT + JOB_LIMIT + 8;
    forever begin
      @(posedge clk);
      if (solver_corr_release) break;
      if (cycle > deadline) begin
        fail($sformatf("seq %0d snapshot never released", snap.tag.seq));
        break;
      end
    end
    if (accept) begin
      status = expect_window(snap, block_step, present);
      wanted = res_status_e'(intent);
      if (intent >= 0 && status != wanted)
        fail($sformatf("seq %0d model status %s where the window calls for %s", snap.tag.seq,
                       status.name(), wanted.name()));
    end
    if (!accept && cycle - present > RELEASE_LIMIT)
      fail($sformatf("rejected seq %0d released after %0d cycles", snap.tag.seq,
                     cycle - present));
    @(negedge clk);
    corr_snap_valid = 1'b0;
  endtask

  // Abort verdict: no snapshot exists for it, so nothing may follow
  task automatic run_abort();
    win_tag_t tag;

    tag = '{seq: next_seq, elem: '0, log2n: LOG2N_W'(10), phi_shift: '0};
    next_seq++;
    send_verdict(tag, 1'b0);
  endtask

  function automatic snapshot_t make_snapshot(input int window_seed, input int log2n,
                                              input int kind, input real amplitude,
                                              input real r3_re, input real r3_im,
                                              input real snr_db, input real step_db,
                                              input int step_pairs);
    snapshot_t snap;
    longint a, b_re, b_im, c, c1_re, c1_im, c2_re, c2_im, py;

    nsd_loop_window(window_seed, log2n, kind, amplitude, r3_re, r3_im, snr_db, step_db,
                    step_pairs, a, b_re, b_im, c, c1_re, c1_im, c2_re, c2_im, py);
    snap.tag   = '{seq: next_seq, elem: ELEM_W'($urandom_range(3)), log2n: LOG2N_W'(log2n), phi_shift: '0};
    snap.a     = a[ACC_W-1:0];
    snap.b_re  = b_re[ACC_W-1:0];
    snap.b_im  = b_im[ACC_W-1:0];
    snap.c     = c[ACC_W-1:0];
    snap.c1_re = c1_re[ACC_W-1:0];
    snap.c1_im = c1_im[ACC_W-1:0];
    snap.c2_re = c2_re[ACC_W-1:0];
    snap.c2_im = c2_im[ACC_W-1:0];
    snap.py    = py[ACC_W-1:0];
    next_seq++;
    return snap;
  endfunction

  task automatic window(input int log2n, input int kind, input real amplitude,
                        input real r3_re, input real r3_im, input real snr_db,
                        input real step_db = 0.0, input int step_pairs = 0,
                        input bit accept = 1'b1, input int intent = -1,
                        input bit block_step = 1'b0, input int element = -1);
    snapshot_t snap;

    snap = make_snapshot($urandom(), log2n, kind, amplitude, r3_re, r3_im, snr_db, step_db,
                         step_pairs);
    if (element >= 0) snap.tag.elem = ELEM_W'(element);
    run_window(snap, accept, $urandom_range(1) == 1, $urandom_range(8), intent, block_step);
  endtask

  // Window at phi scale p, or at the front end's choice from its first block
  // when p is negative
  function automatic snapshot_t make_scaled_snapshot(input int log2n, input real amplitude,
                                                     input real r3_re, input real r3_im,
                                                     input real snr_db, input int phi_shift);
    snapshot_t snap;
    longint a, b_re, b_im, c, c1_re, c1_im, c2_re, c2_im, py;
    int used;

    used = nsd_solver_stim_window($urandom(), log2n, amplitude, r3_re, r3_im, snr_db, phi_shift,
                                  a, b_re, b_im, c, c1_re, c1_im, c2_re, c2_im, py);
    snap.tag   = '{seq: next_seq, elem: ELEM_W'($urandom_range(3)), log2n: LOG2N_W'(log2n),
                   phi_shift: PHI_SHIFT_W'(used)};
    snap.a     = a[ACC_W-1:0];
    snap.b_re  = b_re[ACC_W-1:0];
    snap.b_im  = b_im[ACC_W-1:0];
    snap.c     = c[ACC_W-1:0];
    snap.c1_re = c1_re[ACC_W-1:0];
    snap.c1_im = c1_im[ACC_W-1:0];
    snap.c2_re = c2_re[ACC_W-1:0];
    snap.c2_im = c2_im[ACC_W-1:0];
    snap.py    = py[ACC_W-1:0];
    next_seq++;
    return snap;
  endfunction

  // Clear pulse of the elements in mask, on top of a held clear
  task automatic clear_references(input logic [ELEMENTS-1:0] mask);
    @(negedge clk);
    ctrl_solver_ref_clear = mask | (hold_clear ? '1 : '0);
    @(negedge clk);
    ctrl_solver_ref_clear = hold_clear ? '1 : '0;
  endtask

  task automatic set_hold_clear(input bit on);
    @(negedge clk);
    hold_clear            = on;
    ctrl_solver_ref_clear = on ? '1 : '0;
  endtask

  // Jacobian job: request held until ready, expected K from the model
  task automatic run_job(input int j00, input int j01, input int j10, input int j11,
                         input logic [ELEM_W-1:0] elem);
    job_expect_t item;
    int status;
    longint deadline;

    status = nsd_loop_jacobian(j00, j01, j10, j11, int'(cfg.jac_tau), item.k00, item.k01,
                               item.k10, item.k11, item.k_exp);
    item.status = res_status_e'(status);
    item.elem   = elem;

    @(negedge clk);
    ctrl_jac_req.valid = 1'b1;
    ctrl_jac_req.elem  = elem;
    ctrl_jac_req.jac   = '{j00: JAC_W'(j00), j01: JAC_W'(j01), j10: JAC_W'(j10), j11: JAC_W'(j11)};
    deadline = cycle + SOLVE_LIMIT + 8;
    forever begin
      @(posedge clk);
      if (solver_jac_ready) break;
      if (cycle > deadline) begin
        fail("Jacobian request never accepted");
        break;
      end
    end
    item.accepted = cycle;
    job_accept_cycle = cycle;
    job_running = 1'b1;
    job_queue.push_back(item);
    @(negedge clk);
    ctrl_jac_req = '0;
  endtask

  task automatic drain();
    longint deadline;

    deadline = cycle + 2 * (SOLVE_LIMIT + JOB_LIMIT);
    while ((window_queue.size() != 0 || job_queue.size() != 0) && cycle < deadline)
      @(posedge clk);
    if (window_queue.size() != 0 || job_queue.size() != 0)
      fail($sformatf("%0d window and %0d job results missing", window_queue.size(),
                     job_queue.size()));
    repeat (4) @(posedge clk);
    if (solver_busy) fail("solver_busy high while idle");
  endtask

  task automatic reset_dut(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  function automatic real uniform(input real low, input real high);
    return low + (high - low) * real'($urandom_range(1_000_000)) / 1.0e6;
  endfunction

  function automatic int random_jac_entry();
    int magnitude;

    magnitude = $urandom_range(1 << 17, 1 << 13);
    return $urandom_range(1) ? magnitude : -magnitude;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_random(input int windows);
    for (int i = 0; i < windows; i++) begin
      int log2n;
      real amplitude;

      log2n     = $urandom_range(16, 10);
      amplitude = uniform(0.08, 0.45);
      window(log2n, KIND_GAUSS, amplitude, uniform(-1.0, 1.0), uniform(-1.0, 1.0),
             uniform(20.0, 50.0), 0.0, 0, $urandom_range(7) != 0);
      if ($urandom_range(5) == 0) run_abort();
    end
    drain();
  endtask

  task automatic test_singular();
    // constant envelope, then a two-level envelope near the threshold
    for (int i = 0; i < 12; i++)
      window($urandom_range(16, 10), KIND_CONSTANT, uniform(0.1, 0.9), 0.2, -0.1, 40.0, 0.0, 0,
             1'b1, RES_SINGULAR);
    for (int bit_index = 0; bit_index < 16; bit_index++) begin
      cfg.det_tau = 16'(1 << bit_index);
      for (int i = 0; i < 4; i++)
        window(12, KIND_TWO_LEVEL, 0.3, 0.1, 0.05, 40.0, uniform(0.001, 0.2));
    end
    cfg.det_tau = 16'd64;

    // all-zero reference and near-zero amplitude
    window(10, KIND_GAUSS, 0.0, 0.0, 0.0, 40.0);
    window(10, KIND_GAUSS, 0.004, 0.0, 0.0, 40.0);
    drain();
  endtask

  task automatic test_range();
    real r3_values[8] = '{7.5, 7.9, 8.1, 9.0, -7.9, -8.1, -12.0, 20.0};

    int intents[8] = '{RES_OK, -1, -1, RES_RANGE, -1, -1, RES_RANGE, RES_RANGE};

    foreach (r3_values[i]) begin
      window(12, KIND_GAUSS, 0.06, r3_values[i], 0.0, 60.0, 0.0, 0, 1'b1, intents[i]);
      window(12, KIND_GAUSS, 0.06, 0.0, r3_values[i], 60.0, 0.0, 0, 1'b1, intents[i]);
    end
    for (int i = 0; i < 8; i++)
      window(14, KIND_GAUSS, 0.05, uniform(-30.0, 30.0), uniform(-30.0, 30.0), 50.0);
    drain();
  endtask

  task automatic test_poor_fit();
    int thresholds[8] = '{0, 16, 65, 200, 655, 6554, 32768, 65535};

    foreach (thresholds[i]) begin
      cfg.resid_max = 16'(thresholds[i]);
      window(10, KIND_GAUSS, 0.3, 0.1, 0.0, 35.0, 6.0, 20);
      window(10, KIND_GAUSS, 0.3, 0.1, 0.0, 35.0, 3.0, 1);
      window(14, KIND_GAUSS, 0.3, 0.1, 0.0, 35.0, 6.0, 100);
      window(12, KIND_GAUSS, 0.3, 0.1, 0.0, uniform(0.0, 40.0));
      window(10, KIND_GAUSS, 0.3, 0.0, 0.0, -10.0);
    end

    // 6 dB receiver step 20 pairs before the close against a -29 dB limit
    cfg.resid_max = 16'd82;
    for (int i = 0; i < 4; i++) begin
      window(10, KIND_GAUSS, 0.3, 0.1, 0.0, 35.0, 6.0, 20, 1'b1, RES_RESIDUAL);
      window(10, KIND_GAUSS, 0.3, 0.1, 0.0, 35.0, 0.0, 0, 1'b1, RES_OK);
    end
    cfg.resid_max = 16'd65535;
    window(10, KIND_UNIFORM, 0.5, 0.0, 0.0, -40.0);
    drain();
  endtask

  task automatic test_extremes();
    // full-scale corners, uniform fill and the shortest windows of the reduced build
    for (int i = 0; i < 6; i++) window(16, KIND_CONSTANT, 1.42, 0.0, 0.0, 60.0);
    for (int i = 0; i < 6; i++) window(16, KIND_UNIFORM, 1.0, uniform(-0.3, 0.3), 0.0, 30.0);
    for (int i = 0; i < 40; i++)
      window($urandom_range(8, 4), KIND_UNIFORM, uniform(0.01, 1.0), uniform(-4.0, 4.0),
             uniform(-4.0, 4.0), uniform(-10.0, 40.0));
    drain();
  endtask

  task automatic test_jacobian();
    int ill_count;

    // well conditioned, rotated and swapped axes
    for (int i = 0; i < 40; i++)
      run_job(random_jac_entry(), random_jac_entry(), random_jac_entry(), random_jac_entry(),
              ELEM_W'($urandom_range(3)));
    run_job(0, 1 << 15, 1 << 15, 0, 2'd0);
    run_job(0, -(1 << 15), 1 << 15, 0, 2'd1);
    run_job(1 << 15, 0, 0, -(1 << 15), 2'd2);

    // near-parallel columns around the threshold
    for (int tau = 0; tau < 16; tau++) begin
      cfg.jac_tau = 16'(1 << tau);
      for (int i = 0; i < 4; i++) begin
        int base;
        int spread;
        base   = random_jac_entry();
        spread = $urandom_range(1 << (tau + 2), 0);
        run_job(base, base + spread, base / 2, base / 2 - spread / 3, 2'd0);
      end
    end
    cfg.jac_tau = 16'd655;

    // zero, one entry, smallest and largest entries
    run_job(0, 0, 0, 0, 2'd3);
    run_job(1 << 16, 0, 0, 0, 2'd3);
    run_job(1, 0, 0, 1, 2'd0);
    run_job(1, 1, -1, 1, 2'd0);
    run_job((1 << 23) - 1, 0, 0, (1 << 23) - 1, 2'd1);
    run_job(-(1 << 23), 0, 0, -(1 << 23), 2'd1);
    run_job(-(1 << 23), (1 << 23) - 1, (1 << 23) - 1, -(1 << 23), 2'd2);
    for (int i = 0; i < 20; i++)
      run_job($urandom_range(64) - 32, $urandom_range(64) - 32, $urandom_range(64) - 32,
              $urandom_range(64) - 32, 2'd3);
    drain();

    ill_count = status_count[RES_JAC_ILL];
    if (ill_count == 0 || status_count[RES_JAC_OK] == 0)
      fail($sformatf("job statuses not both seen: %0d ok, %0d ill", status_count[RES_JAC_OK],
                     ill_count));
  endtask

  // Sums seen at the top level with the default plant, phase of g1 near zero
  task automatic test_directed();
    longint sums[3][9] = '{
      '{17486791, 75529365, 823, 515226242, 15619337, 39522, 67182512, 282709, 13956730},
      '{17670308, 71460737, 214, 415615556, 15789816, 25214, 63658987, 179320, 14114497},
      '{16382598, 62127308, -199, 336888004, 14651769, 35049, 55406774, 206432, 13108965}
    };
    snapshot_t snap;

    for (int i = 0; i < 3; i++) begin
      snap.tag   = '{seq: next_seq, elem: '0, log2n: LOG2N_W'(10), phi_shift: '0};
      snap.a     = sums[i][0][ACC_W-1:0];
      snap.b_re  = sums[i][1][ACC_W-1:0];
      snap.b_im  = sums[i][2][ACC_W-1:0];
      snap.c     = sums[i][3][ACC_W-1:0];
      snap.c1_re = sums[i][4][ACC_W-1:0];
      snap.c1_im = sums[i][5][ACC_W-1:0];
      snap.c2_re = sums[i][6][ACC_W-1:0];
      snap.c2_im = sums[i][7][ACC_W-1:0];
      snap.py    = sums[i][8][ACC_W-1:0];
      next_seq++;
      run_window(snap, 1'b1, 1'b0, 2);
    end

    // the same kind of window from the generator, g1 phase close to zero
    for (int i = 0; i < 40; i++)
      window(10, KIND_GAUSS, 0.25, -0.06, 0.02, 35.0);
    drain();
  endtask

  // Jobs and windows meeting, back to back
  task automatic test_latency();
    fork
      begin
        for (int i = 0; i < 30; i++) begin
          window($urandom_range(16, 10), KIND_GAUSS, uniform(0.15, 0.4), uniform(-0.5, 0.5),
                 uniform(-0.5, 0.5), 35.0);
        end
      end
      begin
        for (int i = 0; i < 30; i++) begin
          repeat ($urandom_range(300)) @(posedge clk);
          run_job(random_jac_entry(), random_jac_entry(), random_jac_entry(),
                  random_jac_entry(), ELEM_W'($urandom_range(3)));
        end
      end
    join
    drain();
  endtask

  // Reset in mid-solve and mid-job, then a verdict in the first cycle after reset
  task automatic test_reset();
    snapshot_t snap;

    for (int i = 0; i < 6; i++) begin
      snap = make_snapshot($urandom(), 12, KIND_GAUSS, 0.3, 0.1, 0.1, 35.0, 0.0, 0);
      fork
        begin
          @(negedge clk);
          corr_snap_valid = 1'b1;
          corr_snap       = snap;
          send_verdict(snap.tag, 1'b1);
        end
        begin
          if (i % 2 == 1)
            run_job(random_jac_entry(), random_jac_entry(), random_jac_entry(),
                    random_jac_entry(), 2'd0);
        end
      join_any
      repeat ($urandom_range(120, 1)) @(posedge clk);
      disable fork;
      @(negedge clk);
      rst_n           = 1'b0;
      corr_snap_valid = 1'b0;
      qual_verdict    = '0;
      ctrl_jac_req    = '0;
      window_queue.delete();
      job_queue.delete();
      reference_reset();
      repeat (3) @(negedge clk);
      if (solver_result.valid || solver_corr_release || solver_jac_ready || solver_busy)
        fail("solver output active in reset");
      rst_n = 1'b1;

      // first cycle after reset
      snap = make_snapshot($urandom(), 12, KIND_GAUSS, 0.3, 0.1, 0.1, 35.0, 0.0, 0);
      corr_snap_valid     = 1'b1;
      corr_snap           = snap;
      qual_verdict.valid  = 1'b1;
      qual_verdict.accept = 1'b1;
      qual_verdict.tag    = snap.tag;
      @(negedge clk);
      qual_verdict = '0;
      while (!solver_corr_release) @(posedge clk);
      void'(expect_window(snap, 1'b0, cycle));
      @(negedge clk);
      corr_snap_valid = 1'b0;
      drain();
    end
  endtask

  // Phi scales 0 to 15 at weak and strong input, and the front end's own choice
  task automatic test_phi_scale();
    real amplitudes[7] = '{0.03, 0.05, 0.07, 0.10, 0.15, 0.25, 0.40};
    snapshot_t snap;

    foreach (amplitudes[i]) begin
      for (int phi_shift = -1; phi_shift < 16; phi_shift++) begin
        for (int k = 0; k < 2; k++) begin
          snap = make_scaled_snapshot($urandom_range(14, 12), amplitudes[i], uniform(-0.3, 0.3),
                                      uniform(-0.3, 0.3), uniform(30.0, 45.0), phi_shift);
          run_window(snap, 1'b1, $urandom_range(1) == 1, $urandom_range(8));
        end
      end
    end
    drain();
    if (status_count[RES_OK] < 60)
      fail($sformatf("only %0d solved windows", status_count[RES_OK]));
    if (worst_ref_error > EIGHTH)
      fail($sformatf("r3 %.4f LSB-equivalent from the double-precision solve, limit 1/8",
                     worst_ref_error));
  endtask

  // Block-step verdicts against every other status
  task automatic test_block_step();
    cfg.resid_ref_log2 = 3'd2;
    cfg.resid_max      = 16'd128;
    for (int i = 0; i < 8; i++) begin
      window(12, KIND_GAUSS, 0.3, 0.1, 0.0, 35.0, 0.0, 0, 1'b1, RES_BLOCK_STEP, 1'b1);
      window(12, KIND_CONSTANT, 0.3, 0.2, -0.1, 40.0, 0.0, 0, 1'b1, RES_SINGULAR, 1'b1);
      window(12, KIND_GAUSS, 0.06, 20.0, 0.0, 60.0, 0.0, 0, 1'b1, RES_RANGE, 1'b1);
      window(10, KIND_GAUSS, 0.3, 0.1, 0.0, 35.0, 6.0, 20, 1'b1, RES_BLOCK_STEP, 1'b1);
      window(12, KIND_GAUSS, 0.3, 0.1, 0.0, 35.0, 0.0, 0, 1'b1, -1, 1'b0);
      window(12, KIND_GAUSS, 0.3, 0.1, 0.0, 35.0, 0.0, 0, 1'b0, -1, 1'b1);
    end
    drain();
    if (block_results == 0) fail("no block-step result");
  endtask

  // Seeds of 2^r solved windows for r = 0 to 4, poor fits in between
  task automatic test_ref_seed();
    cfg.resid_max = 16'd128;
    for (int r = 0; r < 5; r++) begin
      cfg.resid_ref_log2 = 3'(r);
      clear_references('1);
      for (int i = 0; i < ((1 << r) + (1 << r) / 4 + 4) * 4; i++) begin
        if (i % 5 == 2)
          window(10, KIND_GAUSS, 0.3, 0.1, 0.0, 35.0, 6.0, 20, 1'b1, RES_RESIDUAL, 1'b0, i % 4);
        else
          window($urandom_range(12, 10), KIND_GAUSS, 0.3, 0.1, 0.0, uniform(32.0, 38.0), 0.0, 0,
                 1'b1, -1, 1'b0, i % 4);
      end
      drain();
    end
    if (seeding_results == 0) fail("no seeding result");
    for (int e = 0; e < ELEMENTS; e++)
      if (!references[e].valid) fail($sformatf("element %0d reference never seeded", e));
  endtask

  // Filter after the seed, with the noise level moving
  task automatic test_ref_filter();
    cfg.resid_max = 16'd65535;
    for (int r = 1; r < 8; r += 3) begin
      cfg.resid_ref_log2      = 3'(r);
      cfg.resid_ref_gain_log2 = 3'd3;
      clear_references('1);
      for (int i = 0; i < (1 << r) * ELEMENTS + 40; i++)
        window($urandom_range(12, 10), KIND_GAUSS, 0.3, uniform(-0.2, 0.2), 0.0,
               uniform(28.0, 45.0));
      drain();
    end
  endtask

  // Both sides of min(resid_max, ref * 2^lambda_r)
  task automatic test_ref_limit();
    for (int gain = 0; gain < 4; gain++) begin
      cfg.resid_ref_gain_log2 = 3'(gain);
      cfg.resid_ref_log2      = 3'd2;

      // clean reference well below the limit, so the reference binds
      cfg.resid_max = 16'd65535;
      clear_references('1);
      for (int i = 0; i < 4 * ELEMENTS; i++) window(12, KIND_GAUSS, 0.3, 0.1, 0.0, 42.0);
      for (int i = 0; i < 12; i++)
        window(10, KIND_GAUSS, 0.3, 0.1, 0.0, 42.0, uniform(1.0, 6.0), $urandom_range(100, 1));

      // noisy reference above the limit, so the limit binds
      cfg.resid_max = 16'd400;
      clear_references('1);
      for (int i = 0; i < 4 * ELEMENTS; i++) window(12, KIND_GAUSS, 0.3, 0.1, 0.0, 26.0);
      cfg.resid_max = 16'd128;
      for (int i = 0; i < 12; i++) window(12, KIND_GAUSS, 0.3, 0.1, 0.0, uniform(24.0, 30.0));
      drain();
    end
    if (reference_poor == 0 || absolute_poor == 0)
      fail($sformatf("poor fits by the reference %0d and by the limit %0d, both must occur",
                     reference_poor, absolute_poor));
  endtask

  // Consecutive poor fits reseed, a solved window restarts the count, 0 never reseeds
  task automatic test_ref_reseed();
    cfg.resid_max           = 16'd65535;
    cfg.resid_ref_log2      = 3'd2;
    cfg.resid_ref_gain_log2 = 3'd1;
    foreach (reseed_values[i]) begin
      cfg.poor_fit_reseed = 8'(reseed_values[i]);
      clear_references('1);
      for (int i = 0; i < 4; i++) window(12, KIND_GAUSS, 0.3, 0.1, 0.0, 40.0, 0.0, 0, 1'b1, -1, 1'b0, 1);
      for (int i = 0; i < 2; i++) window(10, KIND_GAUSS, 0.3, 0.1, 0.0, 40.0, 6.0, 20, 1'b1, -1, 1'b0, 1);
      window(12, KIND_GAUSS, 0.3, 0.1, 0.0, 40.0, 0.0, 0, 1'b1, -1, 1'b0, 1);
      for (int i = 0; i < 10; i++) window(10, KIND_GAUSS, 0.3, 0.1, 0.0, 40.0, 6.0, 20, 1'b1, -1, 1'b0, 1);
      for (int i = 0; i < 6; i++) window(12, KIND_GAUSS, 0.3, 0.1, 0.0, 40.0, 0.0, 0, 1'b1, -1, 1'b0, 1);
      drain();
    end
    if (reseed_results == 0) fail("no reseed result");
  endtask

  // Clears at idle and in mid-solve, one element at a time or several
  task automatic test_ref_clear();
    snapshot_t snap;
    int element;

    cfg.resid_ref_log2 = 3'd1;
    cfg.resid_max      = 16'd128;
    for (int i = 0; i < 160; i++) begin
      snap = make_snapshot($urandom(), $urandom_range(12, 10), KIND_GAUSS, 0.3, 0.1, 0.0,
                           uniform(30.0, 40.0), ($urandom_range(5) == 0) ? 6.0 : 0.0, 20);
      element = element_of(snap.tag);
      case ($urandom_range(3))
        0: begin
          clear_references(ELEMENTS'($urandom()));
          run_window(snap, 1'b1, 1'b0, $urandom_range(4));
        end
        1: begin
          fork
            run_window(snap, 1'b1, 1'b0, $urandom_range(4));
            begin
              while (!solver_corr_release) @(posedge clk);
              repeat ($urandom_range(140)) @(posedge clk);
              clear_references(($urandom_range(1) == 1) ? ELEMENTS'(1) << element
                                                        : ELEMENTS'($urandom()));
            end
          join
        end
        default: run_window(snap, 1'b1, 1'b0, $urandom_range(4));
      endcase
    end
    drain();
    if (cancelled_results == 0) fail("no clear fell inside a solve");
  endtask

  // Clears while the last result held is a poor fit one short of a reseed
  task automatic test_ref_clear_poor();
    int poor;

    cfg.resid_max           = 16'd65535;
    cfg.resid_ref_log2      = 3'd1;
    cfg.resid_ref_gain_log2 = 3'd1;
    cfg.poor_fit_reseed     = 8'd2;
    for (int round = 0; round < 12; round++) begin
      for (int e = 0; e < ELEMENTS; e++) begin
        for (int i = 0; i < 2; i++) window(12, KIND_GAUSS, 0.3, 0.1, 0.0, 40.0, 0.0, 0, 1'b1, -1, 1'b0, e);
      end
      poor = $urandom_range(ELEMENTS - 1);
      window(10, KIND_GAUSS, 0.3, 0.1, 0.0, 40.0, 6.0, 20, 1'b1, -1, 1'b0, poor);
      drain();
      repeat ($urandom_range(8)) @(negedge clk);
      clear_references((ELEMENTS == 1) ? ELEMENTS'(1) : ELEMENTS'($urandom_range((1 << ELEMENTS) - 1, 1)));
      repeat (2) @(negedge clk);
    end
    if (status_count[RES_RESIDUAL] == 0) fail("no poor fit");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    cycle = 0;
    errors = 0;
    next_seq = '0;
    job_done_cycle = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "solver_random";
    if (!$value$plusargs("name=%s", report_name)) report_name = test_name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    cfg             = '0;
    cfg.det_tau     = 16'd64;
    cfg.resid_max   = 16'd65535;
    cfg.jac_tau     = 16'd655;
    qual_verdict    = '0;
    corr_snap_valid = 1'b0;
    corr_snap       = '0;
    ctrl_jac_req    = '0;
    cfg.resid_ref_log2      = 3'd3;
    cfg.resid_ref_gain_log2 = 3'd2;
    cfg.poor_fit_reseed     = 8'd16;
    hold_clear              = 1'b0;
    ctrl_solver_ref_clear   = '0;
    reference_reset();
    rst_n           = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Tests whose windows call for a status judged by the absolute limit hold
    // every reference clear.
    if (test_name inside {"solver_singular", "solver_range", "solver_poor_fit", "solver_phi_scale"})
      set_hold_clear(1'b1);

    case (test_name)
      "solver_random":   test_random(300);
      "solver_singular": test_singular();
      "solver_range":    test_range();
      "solver_poor_fit": test_poor_fit();
      "solver_extremes": test_extremes();
      "solver_jacobian": test_jacobian();
      "solver_latency":  test_latency();
      "solver_reset":    test_reset();
      "solver_directed": test_directed();
      "solver_phi_scale": test_phi_scale();
      "solver_block_step": test_block_step();
      "solver_ref_seed": test_ref_seed();
      "solver_ref_filter": test_ref_filter();
      "solver_ref_limit": test_ref_limit();
      "solver_ref_reseed": test_ref_reseed();
      "solver_ref_clear": test_ref_clear();
      "solver_ref_clear_poor": test_ref_clear_poor();
      default:           fail($sformatf("unknown test %s", test_name));
    endcase

    $display("%s: %0d window and %0d job results, %0d ok, %0d singular, %0d range, %0d poor fit,",
             test_name, window_results, job_results, status_count[RES_OK],
             status_count[RES_SINGULAR], status_count[RES_RANGE], status_count[RES_RESIDUAL]);
    $display("%s: %0d job ok, %0d job ill, longest solve %0d, longest job %0d, %0d cycles",
             test_name, status_count[RES_JAC_OK], status_count[RES_JAC_ILL], max_solve_latency,
             max_job_latency, cycle);
    $display("%s: worst r3 distance from the double-precision solve %.4f LSB-equivalent",
             test_name, worst_ref_error);
    $display("%s: %0d block step, %0d seeding, %0d reseed, poor fit %0d by the reference and %0d by the limit",
             test_name, block_results, seeding_results, reseed_results, reference_poor,
             absolute_poor);
    if (errors == 0) $display("TEST PASSED %s", report_name);
    else $display("TEST FAILED %s %0d mismatches", report_name, errors);
    $finish;
  end

endmodule
