// =============================================================================
// nsd_coef_ctrl_tb.sv
// Unit testbench of the coefficient controller against the loop model
// =============================================================================

module nsd_coef_ctrl_tb;
  import nsd_pkg::*;

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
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
  import "DPI-C" function void nsd_loop_cfg_set(
    input string  name,
    input longint value
  );
  import "DPI-C" function void nsd_loop_ctrl_reset(input int elements);
  import "DPI-C" function void nsd_loop_ctrl_enable(input int elem);
  import "DPI-C" function void nsd_loop_ctrl_ident_start(input int elem);
  import "DPI-C" function void nsd_loop_ctrl_abandon(input int elem);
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
  import "DPI-C" function int nsd_loop_ctrl_grant(
    input int elem,
    input int fe_next_seq
  );
  import "DPI-C" function int nsd_loop_ctrl_tick(input int fe_next_seq);
  import "DPI-C" function int nsd_loop_ctrl_clears();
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

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int      ELEMENTS       = 4;
  localparam realtime CLK_PERIOD     = 12.5ns;
  localparam int      UPDATE_LATENCY = 22;
  localparam int      RESULT_SPACING = 40;
  localparam int      JOB_CYCLES     = 43;
  localparam int      WATCHDOG       = 2_000_000;
  localparam int      HALF_CODE      = 1 << (CODE_FRAC - 1);

  localparam int      EV_UPDATE      = 1 << 0;
  localparam int      EV_STALE       = 1 << 1;
  localparam int      EV_IDENT_DONE  = 1 << 2;
  localparam int      EV_IDENT_FAIL  = 1 << 3;
  localparam int      EV_CONVERGE    = 1 << 4;
  localparam int      EV_ROLLBACK    = 1 << 9;
  localparam int      EV_PARK        = 1 << 10;
  localparam int      EVENT_KINDS    = 7;
  localparam int      CLEAR_SETTLE   = 4;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  logic                                  clk;
  logic                                  rst_n;
  cfg_t                                  cfg;
  result_t                               solver_result;
  jac_req_t                              ctrl_jac_req;
  logic                                  solver_jac_ready;
  logic [SEQ_W-1:0]                      fe_next_seq;
  mode_e [ELEMENTS-1:0]                  seq_ctrl_mode;
  logic [ELEMENTS-1:0]                   seq_ctrl_enable;
  logic [ELEMENTS-1:0]                   seq_ctrl_ident_start;
  logic [ELEMENTS-1:0]                   seq_ctrl_abandon;
  logic [ELEMENTS-1:0]                   seq_ctrl_grant;
  logic [ELEM_W-1:0]                     seq_ctrl_obs_elem;
  logic                                  seq_ctrl_obs_settled;
  logic [ELEMENTS-1:0]                   ctrl_seq_ident_done;
  logic [ELEMENTS-1:0]                   ctrl_seq_ident_fail;
  logic [ELEMENTS-1:0]                   ctrl_seq_converge;
  logic [ELEMENTS-1:0]                   ctrl_seq_rollback;
  logic [ELEMENTS-1:0]                   ctrl_seq_park;
  logic [ELEMENTS-1:0]                   ctrl_seq_load_pending;
  logic [ELEMENTS-1:0]                   ctrl_seq_restore_pending;
  logic                                  ctrl_seq_busy;
  logic                                  ctrl_seq_jac_pending;
  logic [ELEMENTS-1:0][CODE_W-1:0]       dac_i;
  logic [ELEMENTS-1:0][CODE_W-1:0]       dac_q;
  logic [ELEMENTS-1:0]                   dac_load;
  bank_status_t [ELEMENTS-1:0]           ctrl_bank_status;
  logic [ELEMENTS-1:0][EVENT_CNT_W-1:0]  ctrl_load_count;
  ctrl_event_t                           ctrl_event;
  logic [ELEMENTS-1:0]                   ctrl_solver_ref_clear;

  nsd_coef_ctrl #(
    .NUM_ELEMENTS(ELEMENTS)
  ) dut (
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
    .ctrl_event              (ctrl_event),
    .ctrl_solver_ref_clear   (ctrl_solver_ref_clear)
  );

  // ---------------------------------------------------------------------------
  // Clock, cycle count and watchdog
  // ---------------------------------------------------------------------------
  longint cycle;
  string  test_name;
  int     seed;
  int     errors;
  bit     debug;

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED %s cycle watchdog at %0d cycles", test_name, cycle);
      $fatal(1, "cycle watchdog");
    end
  end

  function automatic void fail(input string message);
    errors++;
    if (errors < 40) $error("%s at cycle %0d", message, cycle);
  endfunction

  // ---------------------------------------------------------------------------
  // Plant: r3 linear in the DAC codes around an optimum
  // ---------------------------------------------------------------------------
  // Jacobian in 2^-24 r3 per code, optimum in 2^-12 codes
  int  plant_jac[4];
  int  plant_opt_i;
  int  plant_opt_q;
  int  plant_noise;

  function automatic int gauss_noise(input int rms);
    int sum;

    sum = 0;
    for (int i = 0; i < 12; i++) sum += $urandom_range(2000) - 1000;
    return rms == 0 ? 0 : int'((longint'(sum) * rms) / 1000);
  endfunction

  // r3 in 2^-20 units seen at the codes on the DAC pins of element elem
  function automatic void plant_r3(input int elem, output int r3_re, output int r3_im);
    longint dist_i;
    longint dist_q;

    dist_i = longint'(dac_i[elem]) * 4096 - plant_opt_i;
    dist_q = longint'(dac_q[elem]) * 4096 - plant_opt_q;
    r3_re  = int'((plant_jac[0] * dist_i + plant_jac[1] * dist_q) / 65536) + gauss_noise(plant_noise);
    r3_im  = int'((plant_jac[2] * dist_i + plant_jac[3] * dist_q) / 65536) + gauss_noise(plant_noise);
    if (r3_re > 8388607) r3_re = 8388607;
    if (r3_re < -8388608) r3_re = -8388608;
    if (r3_im > 8388607) r3_im = 8388607;
    if (r3_im < -8388608) r3_im = -8388608;
  endfunction

  function automatic void plant_set(input real magnitude, input real angle_deg, input bit swap,
                                    input real opt_i, input real opt_q, input int noise);
    real angle;

    angle = angle_deg * 3.14159265358979 / 180.0;
    plant_jac[0] = int'(magnitude * $cos(angle));
    plant_jac[1] = int'(-magnitude * $sin(angle));
    plant_jac[2] = int'(magnitude * $sin(angle));
    plant_jac[3] = int'(magnitude * $cos(angle));
    if (swap) begin
      int column;
      column = plant_jac[0];
      plant_jac[0] = plant_jac[1];
      plant_jac[1] = column;
      column = plant_jac[2];
      plant_jac[2] = plant_jac[3];
      plant_jac[3] = column;
    end
    plant_opt_i = int'(opt_i * 4096.0);
    plant_opt_q = int'(opt_q * 4096.0);
    plant_noise = noise;
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration, mirrored into the model
  // ---------------------------------------------------------------------------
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
    nsd_loop_cfg_set("conv_filt_log2", longint'(cfg.conv_filt_log2));
    for (int e = 0; e < MAX_ELEMENTS; e++) begin
      nsd_loop_cfg_set($sformatf("start_i%0d", e), longint'(cfg.start_i[e]));
      nsd_loop_cfg_set($sformatf("start_q%0d", e), longint'(cfg.start_q[e]));
    end
  endfunction

  function automatic void default_cfg();
    cfg                  = '0;
    cfg.code_min_i       = 8'd0;
    cfg.code_max_i       = 8'd255;
    cfg.code_min_q       = 8'd0;
    cfg.code_max_q       = 8'd255;
    cfg.step_max         = 4'd8;
    cfg.delta_log2       = 3'd2;
    cfg.ident_avg_log2   = 3'd1;
    cfg.mu_adapt_log2    = 3'd0;
    cfg.mu_track_log2    = 3'd3;
    cfg.mu_halve_updates = 8'd0;
    cfg.track_hyst       = 11'd512;
    cfg.good_thresh      = 16'd1024;
    cfg.track_count      = 8'd3;
    cfg.ident_holdoff    = 8'd2;
    cfg.wd_floor         = 32'd1000;
    cfg.wd_floor_f       = 16'h2000;
    cfg.wd_gain_log2     = 4'd2;
    cfg.jac_tau          = 16'd655;
    for (int e = 0; e < MAX_ELEMENTS; e++) begin
      cfg.start_i[e] = 8'd128;
      cfg.start_q[e] = 8'd128;
    end
    sync_cfg();
  endfunction

  // ---------------------------------------------------------------------------
  // Event counts and continuous checks
  // ---------------------------------------------------------------------------
  int dut_events[ELEMENTS][EVENT_KINDS];
  int model_events[ELEMENTS][EVENT_KINDS];
  int loads_seen[ELEMENTS];
  int dut_clears[ELEMENTS];
  int model_clears[ELEMENTS];
  bit stale_checked;
  bit job_solver_on;
  int updates_seen;
  int worst_residual;
  int residual_limit[ELEMENTS];

  // Event masks of the model, in the order of the count arrays
  localparam int EVENT_MASK[EVENT_KINDS] = '{EV_UPDATE, EV_STALE, EV_IDENT_DONE, EV_IDENT_FAIL,
                                             EV_CONVERGE, EV_ROLLBACK, EV_PARK};

  function automatic int event_index(input int mask);
    for (int i = 0; i < EVENT_KINDS; i++) if (mask == EVENT_MASK[i]) return i;
    return 0;
  endfunction

  // A parking trip is counted as a park only, as the two pulses are exclusive
  function automatic void count_model(input int elem, input int events);
    if (events & EV_PARK) events &= ~EV_ROLLBACK;
    for (int i = 0; i < EVENT_KINDS; i++) if (events & EVENT_MASK[i]) model_events[elem][i]++;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < ELEMENTS; e++) begin
        int hyst;
        int res;
        if (ctrl_seq_ident_done[e]) dut_events[e][event_index(EV_IDENT_DONE)]++;
        if (ctrl_seq_ident_fail[e]) dut_events[e][event_index(EV_IDENT_FAIL)]++;
        if (ctrl_seq_converge[e]) dut_events[e][event_index(EV_CONVERGE)]++;
        if (ctrl_seq_rollback[e]) dut_events[e][event_index(EV_ROLLBACK)]++;
        if (ctrl_seq_park[e]) dut_events[e][event_index(EV_PARK)]++;
        if (ctrl_seq_rollback[e] && ctrl_seq_park[e])
          fail($sformatf("element %0d rollback and park together", e));
        if (ctrl_seq_rollback[e] || ctrl_seq_park[e])
          $display("%s: element %0d trip by %s in %s at cycle %0d", test_name, e,
                   ctrl_bank_status[e].trip_cause.name(), seq_ctrl_mode[e].name(), cycle);

        // Residual invariant and bounds of the committed code. The update
        // event follows the residual write, so the limit takes the larger of
        // the hysteresis at the last update event and the current one.
        hyst = int'(cfg.track_hyst);
        if (residual_limit[e] > hyst) hyst = residual_limit[e];
        res  = int'(ctrl_bank_status[e].res_i);
        if (res < 0) res = -res;
        if (res > worst_residual) worst_residual = res;
        if (res > HALF_CODE + hyst) fail($sformatf("element %0d residual I %0d", e, res));
        res = int'(ctrl_bank_status[e].res_q);
        if (res < 0) res = -res;
        if (res > worst_residual) worst_residual = res;
        if (res > HALF_CODE + hyst) fail($sformatf("element %0d residual Q %0d", e, res));
        if (seq_ctrl_mode[e] inside {MODE_ADAPT, MODE_TRACK} &&
            (ctrl_bank_status[e].code_i < cfg.code_min_i ||
             ctrl_bank_status[e].code_i > cfg.code_max_i ||
             ctrl_bank_status[e].code_q < cfg.code_min_q ||
             ctrl_bank_status[e].code_q > cfg.code_max_q))
          fail($sformatf("element %0d code outside its bounds", e));
        if (dac_load[e]) loads_seen[e]++;
        if (ctrl_solver_ref_clear[e]) dut_clears[e]++;
      end
      if (ctrl_event.update) begin
        dut_events[ctrl_event.elem][event_index(EV_UPDATE)]++;
        residual_limit[ctrl_event.elem] = int'(cfg.track_hyst);
        updates_seen++;
      end
      if (ctrl_event.stale) dut_events[ctrl_event.elem][event_index(EV_STALE)]++;
    end
  end

  // Centre loads complete identification one cycle after the load
  always @(posedge clk) begin
    if (rst_n) begin
      int done;
      int clears;
      done = nsd_loop_ctrl_tick(int'(fe_next_seq));
      for (int e = 0; e < ELEMENTS; e++) if (done[e]) count_model(e, EV_IDENT_DONE);
      clears = nsd_loop_ctrl_clears();
      for (int e = 0; e < ELEMENTS; e++) if (clears[e]) model_clears[e]++;
    end
  end

  // ---------------------------------------------------------------------------
  // Solver stand-in for Jacobian jobs
  // ---------------------------------------------------------------------------
  res_status_e job_force_status;
  bit          job_force;
  int          job_wrong_elem;

  initial begin
    solver_jac_ready = 1'b0;
    forever begin
      @(posedge clk);
      if (rst_n && job_solver_on && ctrl_jac_req.valid && !solver_jac_ready) begin
        int elem;
        int j[4];
        int k[4];
        int k_exp;
        int status;
        jac_req_t request;

        request = ctrl_jac_req;
        if (nsd_loop_ctrl_job_request(elem, j[0], j[1], j[2], j[3]) == 0)
          fail("Jacobian request the model does not make");
        else if (request.elem != ELEM_W'(elem) || request.jac.j00 != JAC_W'(j[0]) ||
                 request.jac.j01 != JAC_W'(j[1]) || request.jac.j10 != JAC_W'(j[2]) ||
                 request.jac.j11 != JAC_W'(j[3]))
          fail($sformatf("Jacobian request %p, expected element %0d J %0d %0d %0d %0d", request,
                         elem, j[0], j[1], j[2], j[3]));
        repeat ($urandom_range(6)) @(negedge clk);
        @(negedge clk);
        solver_jac_ready = 1'b1;
        @(posedge clk);
        nsd_loop_ctrl_job_accept();
        @(negedge clk);
        solver_jac_ready = 1'b0;
        status = nsd_loop_jacobian(int'(request.jac.j00), int'(request.jac.j01),
                                   int'(request.jac.j10), int'(request.jac.j11),
                                   int'(cfg.jac_tau), k[0], k[1], k[2], k[3], k_exp);
        if (job_force) begin
          status = int'(job_force_status);
          job_force = 1'b0;
        end
        repeat (JOB_CYCLES) @(negedge clk);
        send_result(1'b1, res_status_e'(status), request.elem, '0, 0, 0, k, k_exp);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  semaphore result_lock;
  int       result_log2n;
  bit       result_seeding;

  // One result pulse, applied to the model in the cycle the DUT takes it
  task automatic send_result(input bit jacobian, input res_status_e status,
                             input logic [ELEM_W-1:0] elem, input logic [SEQ_W-1:0] seq,
                             input int r3_re, input int r3_im, input int k[4],
                             input int k_exp);
    int events;
    int target;

    result_lock.get(1);
    @(negedge clk);
    solver_result                = '0;
    solver_result.valid          = 1'b1;
    solver_result.jacobian       = jacobian;
    solver_result.status         = status;
    solver_result.tag.elem       = elem;
    solver_result.tag.seq        = seq;
    solver_result.tag.log2n      = LOG2N_W'(result_log2n);
    solver_result.seeding        = !jacobian && result_seeding;
    solver_result.r3_re          = R3_W'(r3_re);
    solver_result.r3_im          = R3_W'(r3_im);
    solver_result.kinv.k00       = K_W'(k[0]);
    solver_result.kinv.k01       = K_W'(k[1]);
    solver_result.kinv.k10       = K_W'(k[2]);
    solver_result.kinv.k11       = K_W'(k[3]);
    solver_result.kinv.k_exp     = K_EXP_W'(k_exp);
    @(posedge clk);
    target = jacobian ? job_target() : int'(elem);
    nsd_loop_cfg_set("ident_avg_log2", longint'(cfg.ident_avg_log2));
    events = nsd_loop_ctrl_take(int'(jacobian), int'(status),
                                int'(!jacobian && result_seeding), int'(elem), int'(seq),
                                result_log2n, r3_re, r3_im, k[0], k[1], k[2], k[3], k_exp,
                                int'(seq_ctrl_mode[target]), int'(seq_ctrl_obs_elem),
                                int'(seq_ctrl_obs_settled), int'(fe_next_seq));
    count_model(target, events);
    @(negedge clk);
    solver_result = '0;
    repeat (RESULT_SPACING) @(negedge clk);
    result_lock.put(1);
  endtask

  int last_job_elem;

  function automatic int job_target();
    return int'(solver_result.tag.elem);
  endfunction

  // One window: opens now, closes later, and its result is taken
  task automatic send_window(input int elem, input res_status_e status = RES_OK);
    int r3_re;
    int r3_im;
    int k[4];
    logic [SEQ_W-1:0] seq;

    seq = fe_next_seq;
    fe_next_seq++;
    plant_r3(elem, r3_re, r3_im);
    k = '{0, 0, 0, 0};
    send_result(1'b0, status, ELEM_W'(elem), seq, r3_re, r3_im, k, 0);
  endtask

  task automatic pulse_command(input int kind, input int elem);
    @(negedge clk);
    case (kind)
      0: seq_ctrl_enable[elem] = 1'b1;
      1: seq_ctrl_ident_start[elem] = 1'b1;
      default: seq_ctrl_abandon[elem] = 1'b1;
    endcase
    @(posedge clk);
    nsd_loop_cfg_set("ident_avg_log2", longint'(cfg.ident_avg_log2));
    case (kind)
      0: nsd_loop_ctrl_enable(elem);
      1: nsd_loop_ctrl_ident_start(elem);
      default: nsd_loop_ctrl_abandon(elem);
    endcase
    @(negedge clk);
    seq_ctrl_enable      = '0;
    seq_ctrl_ident_start = '0;
    seq_ctrl_abandon     = '0;
  endtask

  // Grant every element whose load is pending, as a TX-off gap would
  task automatic grant_pending();
    logic [ELEMENTS-1:0] pending;

    @(negedge clk);
    pending = ctrl_seq_load_pending;
    seq_ctrl_grant = pending;
    @(posedge clk);
    for (int e = 0; e < ELEMENTS; e++)
      if (pending[e]) void'(nsd_loop_ctrl_grant(e, int'(fe_next_seq)));
    @(negedge clk);
    seq_ctrl_grant = '0;
    repeat (2) @(negedge clk);
  endtask

  // A grant to an element with nothing pending must do nothing
  task automatic grant_idle(input int elem);
    @(negedge clk);
    seq_ctrl_grant[elem] = 1'b1;
    @(posedge clk);
    void'(nsd_loop_ctrl_grant(elem, int'(fe_next_seq)));
    @(negedge clk);
    seq_ctrl_grant = '0;
  endtask

  // Sequencer stand-in: modes follow the controller events
  always @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < ELEMENTS; e++) begin
        if (ctrl_seq_park[e] && seq_ctrl_mode[e] inside {MODE_ADAPT, MODE_TRACK})
          seq_ctrl_mode[e] <= MODE_PARKED;
        else if (ctrl_seq_ident_done[e] && seq_ctrl_mode[e] == MODE_IDENTIFY)
          seq_ctrl_mode[e] <= MODE_ADAPT;
        else if (ctrl_seq_rollback[e] && seq_ctrl_mode[e] inside {MODE_ADAPT, MODE_TRACK})
          seq_ctrl_mode[e] <= MODE_IDENTIFY;
        else if (ctrl_seq_converge[e] && seq_ctrl_mode[e] == MODE_ADAPT)
          seq_ctrl_mode[e] <= MODE_TRACK;
      end
    end
  end

  task automatic enable_element(input int elem);
    pulse_command(0, elem);
    seq_ctrl_mode[elem] <= MODE_IDENTIFY;
    pulse_command(1, elem);
  endtask

  // ---------------------------------------------------------------------------
  // Comparison with the model
  // ---------------------------------------------------------------------------
  function automatic void compare_field(input int elem, input string field,
                                        input longint seen);
    longint expected;

    expected = nsd_loop_ctrl_get(elem, field);
    if (seen != expected)
      fail($sformatf("element %0d %s %0d, expected %0d", elem, field, seen, expected));
  endfunction

  task automatic compare_all(input string where);
    int errors_before;

    // Holding the result lock keeps a Jacobian result from landing in the
    // model before the design has taken it.
    result_lock.get(1);
    errors_before = errors;
    while (ctrl_seq_busy) @(posedge clk);
    repeat (CLEAR_SETTLE) @(negedge clk);
    for (int e = 0; e < ELEMENTS; e++) begin
      bank_status_t status;
      status = ctrl_bank_status[e];
      compare_field(e, "code_i", longint'(status.code_i));
      compare_field(e, "code_q", longint'(status.code_q));
      compare_field(e, "res_i", longint'(status.res_i));
      compare_field(e, "res_q", longint'(status.res_q));
      compare_field(e, "err_i", longint'(status.err_i));
      compare_field(e, "err_q", longint'(status.err_q));
      compare_field(e, "filt_i", longint'(status.filt_i));
      compare_field(e, "filt_q", longint'(status.filt_q));
      compare_field(e, "j00", longint'(status.jac.j00));
      compare_field(e, "j01", longint'(status.jac.j01));
      compare_field(e, "j10", longint'(status.jac.j10));
      compare_field(e, "j11", longint'(status.jac.j11));
      compare_field(e, "k00", longint'(status.kinv.k00));
      compare_field(e, "k01", longint'(status.kinv.k01));
      compare_field(e, "k10", longint'(status.kinv.k10));
      compare_field(e, "k11", longint'(status.kinv.k11));
      compare_field(e, "k_exp", longint'(status.kinv.k_exp));
      compare_field(e, "ident_step", longint'(status.ident_step));
      compare_field(e, "mu_log2", longint'(status.mu_log2));
      compare_field(e, "alarm", longint'(status.alarm));
      compare_field(e, "good_i", longint'(status.good_i));
      compare_field(e, "good_q", longint'(status.good_q));
      compare_field(e, "good_metric", longint'(status.good_metric));
      compare_field(e, "held_i", longint'(status.held_i));
      compare_field(e, "held_q", longint'(status.held_q));
      compare_field(e, "load_pending", longint'(ctrl_seq_load_pending[e]));
      compare_field(e, "restore_pending", longint'(ctrl_seq_restore_pending[e]));
      compare_field(e, "dac_i", longint'(dac_i[e]));
      compare_field(e, "dac_q", longint'(dac_q[e]));
      compare_field(e, "load_count", longint'(ctrl_load_count[e]));
      if (e == 0) begin
        bit job_wanted;
        job_wanted = nsd_loop_ctrl_get(0, "job_outstanding") != 0;
        for (int other = 0; other < ELEMENTS; other++)
          if (nsd_loop_ctrl_get(other, "ident_step") == 5) job_wanted = 1'b1;
        if (ctrl_seq_jac_pending != job_wanted)
          fail($sformatf("ctrl_seq_jac_pending %0d, expected %0d", ctrl_seq_jac_pending,
                         job_wanted));
      end
      if (dut_clears[e] != model_clears[e])
        fail($sformatf("element %0d %0d reference clears, expected %0d", e, dut_clears[e],
                       model_clears[e]));
      if (loads_seen[e] != int'(ctrl_load_count[e]))
        fail($sformatf("element %0d %0d dac_load pulses, load count %0d", e, loads_seen[e],
                       ctrl_load_count[e]));
      for (int i = 0; i < EVENT_KINDS; i++) begin
        if (i == event_index(EV_STALE) && !stale_checked) continue;
        if (dut_events[e][i] != model_events[e][i])
          fail($sformatf("element %0d event %0d seen %0d times, expected %0d", e, i,
                         dut_events[e][i], model_events[e][i]));
      end
    end
    if (errors != errors_before) $display("mismatch %s", where);
    result_lock.put(1);
  endtask

  // ---------------------------------------------------------------------------
  // Loop helpers
  // ---------------------------------------------------------------------------
  // Windows until the element leaves identification, with loads in gaps
  task automatic identify(input int elem, input int max_windows = 200);
    for (int i = 0; i < max_windows && seq_ctrl_mode[elem] == MODE_IDENTIFY; i++) begin
      if (ctrl_seq_load_pending[elem]) grant_pending();
      else if (!ctrl_seq_jac_pending) send_window(elem);
      else repeat (20) @(negedge clk);
      compare_all($sformatf("identification window %0d", i));
    end
    if (seq_ctrl_mode[elem] == MODE_IDENTIFY)
      fail($sformatf("element %0d still identifying", elem));
  endtask

  task automatic adapt(input int elem, input int windows);
    for (int i = 0; i < windows; i++) begin
      if (ctrl_seq_load_pending[elem]) grant_pending();
      send_window(elem);
      compare_all($sformatf("update %0d", i));
      if (debug)
        $display("update %0d mode %s dut mu %0d code %0d %0d res %0d %0d, model mu %0d code %0d %0d",
                 i, seq_ctrl_mode[elem].name(), ctrl_bank_status[elem].mu_log2,
                 ctrl_bank_status[elem].code_i, ctrl_bank_status[elem].code_q,
                 ctrl_bank_status[elem].res_i, ctrl_bank_status[elem].res_q,
                 nsd_loop_ctrl_get(elem, "mu_log2"), nsd_loop_ctrl_get(elem, "code_i"),
                 nsd_loop_ctrl_get(elem, "code_q"));
    end
  endtask

  task automatic start_test();
    nsd_loop_ctrl_reset(ELEMENTS);
    void'(nsd_loop_ctrl_clears());
    sync_cfg();
    result_log2n   = LOG2N_MIN;
    result_seeding = 1'b0;
    job_solver_on = 1'b1;
    seq_ctrl_obs_elem = '0;
    seq_ctrl_mode <= {ELEMENTS{MODE_DISABLED}};
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    for (int e = 0; e < ELEMENTS; e++) begin
      loads_seen[e]     = 0;
      dut_clears[e]     = 0;
      model_clears[e]   = 0;
      residual_limit[e] = 0;
      for (int i = 0; i < EVENT_KINDS; i++) begin
        dut_events[e][i]   = 0;
        model_events[e][i] = 0;
      end
    end
  endtask

  function automatic int code_distance(input int elem, input real opt_i, input real opt_q);
    real di;
    real dq;

    di = real'(ctrl_bank_status[elem].code_i) - opt_i;
    dq = real'(ctrl_bank_status[elem].code_q) - opt_q;
    if (di < 0) di = -di;
    if (dq < 0) dq = -dq;
    return di > dq ? int'(di) : int'(dq);
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // Identification with rotated and swapped axes, then NLMS to the optimum
  task automatic test_ident();
    real angles[4] = '{0.0, 35.0, 88.0, -91.0};

    foreach (angles[a]) begin
      start_test();
      plant_set(real'(1 << (13 + a)), angles[a], a == 3, 140.3, 110.5, 20);
      enable_element(0);
      compare_all("enable");
      identify(0);
      adapt(0, 30);
      if (code_distance(0, 140.3, 110.5) > 1)
        fail($sformatf("angle %.0f: codes %0d %0d far from the optimum", angles[a],
                       ctrl_bank_status[0].code_i, ctrl_bank_status[0].code_q));
    end
  endtask

  // Optimum beyond each rail and at a rail, narrow bounds and small step limit
  task automatic test_rails();
    real opt_i[4] = '{300.0, -40.0, 249.0, 3.2};
    real opt_q[4] = '{-25.0, 280.0, 2.0, 253.0};

    foreach (opt_i[a]) begin
      start_test();
      cfg.step_max   = 4'(a + 2);
      cfg.code_min_i = 8'(a * 3);
      cfg.code_max_i = 8'(255 - a * 2);
      cfg.start_i[0] = 8'(200 - a * 40);
      cfg.start_q[0] = 8'(60 + a * 40);
      sync_cfg();
      plant_set(real'(1 << 14), 20.0 * a, 1'b0, opt_i[a], opt_q[a], 10);
      enable_element(0);
      identify(0);
      adapt(0, 80);
      if (seq_ctrl_mode[0] != MODE_TRACK)
        fail($sformatf("optimum %.1f %.1f: element did not reach TRACK", opt_i[a], opt_q[a]));
    end
  endtask

  // Random bounds, steps, schedules and noise
  task automatic test_steps();
    for (int run = 0; run < 8; run++) begin
      start_test();
      cfg.step_max         = 4'($urandom_range(15));
      cfg.code_min_i       = 8'($urandom_range(100));
      cfg.code_max_i       = 8'($urandom_range(255, 150));
      cfg.code_min_q       = 8'($urandom_range(100));
      cfg.code_max_q       = 8'($urandom_range(255, 150));
      cfg.start_i[0]       = 8'($urandom_range(150, 100));
      cfg.start_q[0]       = 8'($urandom_range(150, 100));
      cfg.delta_log2       = 3'($urandom_range(5));
      cfg.ident_avg_log2   = 3'($urandom_range(2));
      cfg.mu_adapt_log2    = 3'($urandom_range(3));
      cfg.mu_track_log2    = 3'($urandom_range(7, 3));
      cfg.track_hyst       = 11'($urandom_range(2047));
      cfg.good_thresh      = 16'($urandom_range(4096));
      cfg.track_count      = 8'($urandom_range(4));
      sync_cfg();
      plant_set(real'($urandom_range(1 << 17, 1 << 13)), real'($urandom_range(360)),
                $urandom_range(1) == 1, real'($urandom_range(300)) - 20.0,
                real'($urandom_range(300)) - 20.0, $urandom_range(600));
      enable_element(0);
      identify(0);
      adapt(0, 40);
    end
  endtask

  // Step schedule: halving in ADAPT, then the track exponent
  task automatic test_schedule();
    int periods[4] = '{1, 2, 4, 7};

    foreach (periods[p]) begin
      start_test();
      cfg.mu_adapt_log2    = 3'(p);
      cfg.mu_track_log2    = 3'(p + 3);
      cfg.mu_halve_updates = 8'(periods[p]);
      cfg.good_thresh      = 16'd16;
      sync_cfg();
      plant_set(real'(1 << 14), 30.0, 1'b0, 170.2, 90.7, 200);
      enable_element(0);
      identify(0);
      adapt(0, 24);
    end
  endtask

  // Stale rule: pending loads, windows older than the load, sequence wrap
  task automatic test_stale();
    int k[4];
    int r3_re;
    int r3_im;
    logic [SEQ_W-1:0] old_seq;

    stale_checked = 1'b1;
    start_test();
    plant_set(real'(1 << 14), 10.0, 1'b0, 150.0, 100.0, 0);
    enable_element(0);

    // results while the start codes wait for their load
    for (int i = 0; i < 3; i++) send_window(0);
    compare_all("pending load");
    identify(0);

    // a window that opened before the last load
    adapt(0, 3);
    old_seq = fe_next_seq;
    fe_next_seq++;
    for (int i = 0; i < 50 && !ctrl_seq_load_pending[0]; i++) send_window(0);
    grant_pending();
    plant_r3(0, r3_re, r3_im);
    k = '{0, 0, 0, 0};
    send_result(1'b0, RES_OK, 2'd0, old_seq, r3_re, r3_im, k, 0);
    compare_all("window older than the load");

    // many windows after a load: sequence numbers wrap without false stale
    for (int i = 0; i < 300; i++) begin
      fe_next_seq++;
      @(negedge clk);
    end
    adapt(0, 10);
  endtask

  // Identification corner cases
  task automatic test_ident_cases();
    int k[4];

    start_test();
    plant_set(real'(1 << 15), 60.0, 1'b0, 120.0, 135.0, 30);
    cfg.ident_holdoff = 8'd3;
    sync_cfg();
    enable_element(0);

    // non-OK results and other elements' results change nothing
    grant_pending();
    send_window(0, RES_SINGULAR);
    send_window(0, RES_RANGE);
    send_window(0, RES_RESIDUAL);
    send_window(1);
    seq_ctrl_obs_settled = 1'b0;
    send_window(0);
    seq_ctrl_obs_settled = 1'b1;
    compare_all("ignored results");

    // rejected Jacobian, hold-off and restart
    job_force        = 1'b1;
    job_force_status = RES_JAC_ILL;
    identify(0);
    compare_all("after a rejected Jacobian");

    // Jacobian result while the switch sits on another element
    start_test();
    enable_element(0);
    job_solver_on = 1'b0;
    for (int i = 0; i < 40 && !ctrl_seq_jac_pending; i++) begin
      if (ctrl_seq_load_pending[0]) grant_pending();
      else send_window(0);
    end
    seq_ctrl_obs_elem = 2'd1;
    job_solver_on = 1'b1;
    repeat (80) @(negedge clk);
    seq_ctrl_obs_elem = 2'd0;
    identify(0);
    compare_all("Jacobian result for an unsettled element");

    // abandon at each identification step, restart during a running one
    for (int step = 1; step <= 6; step++) begin
      start_test();
      enable_element(0);
      for (int i = 0; i < 60 && int'(ctrl_bank_status[0].ident_step) < step; i++) begin
        if (ctrl_seq_load_pending[0]) grant_pending();
        else if (!ctrl_seq_jac_pending) send_window(0);
        else repeat (10) @(negedge clk);
      end
      // The model writes K and the centre error at once, so the abandon
      // waits for the centre error computation to end.
      while (ctrl_seq_busy) @(negedge clk);
      pulse_command(2, 0);
      repeat (60) @(negedge clk);
      compare_all($sformatf("abandon at step %0d", step));
      grant_pending();
      pulse_command(1, 0);
      send_window(0);
      grant_pending();
      pulse_command(1, 0);
      compare_all($sformatf("restart after step %0d", step));
      identify(0);
    end
    k = '{0, 0, 0, 0};
  endtask

  // Four elements, the switch moving between them
  task automatic test_elements();
    start_test();
    plant_set(real'(1 << 14), 45.0, 1'b0, 100.0, 160.0, 40);
    for (int e = 0; e < ELEMENTS; e++) begin
      cfg.start_i[e] = 8'(90 + 10 * e);
      cfg.start_q[e] = 8'(150 - 10 * e);
    end
    sync_cfg();
    for (int e = 0; e < ELEMENTS; e++) enable_element(e);
    grant_idle(0);
    for (int round = 0; round < 6; round++) begin
      for (int e = 0; e < ELEMENTS; e++) begin
        observe(e);
        for (int i = 0; i < 12; i++) begin
          if (ctrl_seq_load_pending[e]) grant_pending();
          else if (!ctrl_seq_jac_pending || seq_ctrl_mode[e] != MODE_IDENTIFY) send_window(e);
          else repeat (20) @(negedge clk);
          compare_all($sformatf("element %0d round %0d", e, round));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Configuration writes during identification and TRACK
  // ---------------------------------------------------------------------------
  // Windows of one element until it has taken results at step
  task automatic ident_to(input int elem, input ident_step_e step, input int results);
    int taken;

    taken = 0;
    for (int i = 0; i < 300 && taken < results; i++) begin
      if (ctrl_seq_load_pending[elem]) begin
        grant_pending();
      end else if (ctrl_seq_jac_pending) begin
        repeat (20) @(negedge clk);
      end else begin
        if (ctrl_bank_status[elem].ident_step == step) taken++;
        send_window(elem);
      end
      compare_all($sformatf("element %0d toward step %0d", elem, step));
    end
    if (ctrl_bank_status[elem].ident_step != step || taken != results)
      fail($sformatf("element %0d at step %0d after %0d results, expected step %0d after %0d",
                     elem, ctrl_bank_status[elem].ident_step, taken, step, results));
  endtask

  task automatic observe(input int elem);
    seq_ctrl_obs_elem = ELEM_W'(elem);
    repeat (4) @(negedge clk);
  endtask

  // IDENT_AVG_LOG2 lowered and raised in mid-point, each element keeping the
  // value it sampled at its start
  task automatic test_ident_avg();
    start_test();
    plant_set(real'(1 << 15), 30.0, 1'b0, 131.3, 126.6, 500);
    for (int e = 0; e < ELEMENTS; e++) begin
      cfg.start_i[e] = 8'(120 + 4 * e);
      cfg.start_q[e] = 8'(130 - 4 * e);
    end
    cfg.ident_avg_log2 = 3'd3;
    sync_cfg();

    // lowered from 3 to 1 after three results at PLUS_I
    enable_element(0);
    ident_to(0, IDENT_PLUS_I, 3);
    cfg.ident_avg_log2 = 3'd1;
    identify(0, 40);
    adapt(0, 4);

    // raised from 1 to 3 after one result at PLUS_Q
    observe(1);
    enable_element(1);
    ident_to(1, IDENT_PLUS_Q, 1);
    cfg.ident_avg_log2 = 3'd3;
    identify(1, 80);
    adapt(1, 4);

    // lowered from 4 to 0 after 13 results at MINUS_Q, while element 3
    // starts under the new value
    cfg.ident_avg_log2 = 3'd4;
    observe(2);
    enable_element(2);
    ident_to(2, IDENT_MINUS_Q, 13);
    cfg.ident_avg_log2 = 3'd0;
    observe(3);
    enable_element(3);
    identify(3, 20);
    observe(2);
    identify(2, 40);
    adapt(2, 4);

    // the next identification of element 0 takes the new value
    observe(0);
    seq_ctrl_mode[0] <= MODE_IDENTIFY;
    pulse_command(1, 0);
    identify(0, 20);
    adapt(0, 4);
  endtask

  // TRACK_HYST lowered below the residual of an element in TRACK
  task automatic test_track_hyst();
    int res;

    start_test();
    cfg.track_hyst     = 11'h7FF;
    cfg.conv_filt_log2 = 3'd2;
    cfg.good_thresh    = 16'h0C00;
    sync_cfg();
    plant_set(real'(1 << 15), 20.0, 1'b0, 140.0, 120.0, 100);
    enable_element(0);
    identify(0);
    for (int i = 0; i < 100 && seq_ctrl_mode[0] != MODE_TRACK; i++) adapt(0, 1);
    if (seq_ctrl_mode[0] != MODE_TRACK) fail("element did not reach TRACK");

    // drift of 0.8 code, held by the wide hysteresis
    plant_opt_i -= 3277;
    res = 0;
    for (int i = 0; i < 60 && res <= HALF_CODE + 256; i++) begin
      adapt(0, 1);
      res = -int'(ctrl_bank_status[0].res_i);
    end
    if (res <= HALF_CODE + 256 || seq_ctrl_mode[0] != MODE_TRACK)
      fail($sformatf("I residual %0d in %s, expected beyond 0.5 + 1/16 code in TRACK",
                     -res, seq_ctrl_mode[0].name()));

    cfg.track_hyst = 11'h100;
    sync_cfg();
    repeat (20) @(negedge clk);
    adapt(0, 1);
    res = int'(ctrl_bank_status[0].res_i);
    if (res > HALF_CODE + 256 || res < -(HALF_CODE + 256))
      fail($sformatf("I residual %0d after the update, beyond 0.5 + 1/16 code", res));
    adapt(0, 10);
  endtask

  // Reset in mid-update, then a result in the first cycle after reset
  task automatic test_reset();
    start_test();
    plant_set(real'(1 << 14), 0.0, 1'b0, 140.0, 120.0, 0);
    enable_element(0);
    identify(0);
    @(negedge clk);
    solver_result.valid  = 1'b1;
    solver_result.status = RES_OK;
    solver_result.r3_re  = 24'd30000;
    @(negedge clk);
    solver_result = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    if (|dac_load || ctrl_seq_busy || ctrl_jac_req.valid || |ctrl_seq_ident_done)
      fail("controller output active in reset");
    rst_n = 1'b1;
    nsd_loop_ctrl_reset(ELEMENTS);
    void'(nsd_loop_ctrl_clears());
    seq_ctrl_mode <= {ELEMENTS{MODE_DISABLED}};
    for (int e = 0; e < ELEMENTS; e++) begin
      loads_seen[e]     = 0;
      dut_clears[e]     = 0;
      model_clears[e]   = 0;
      residual_limit[e] = 0;
      for (int i = 0; i < EVENT_KINDS; i++) begin
        dut_events[e][i]   = 0;
        model_events[e][i] = 0;
      end
    end
    send_window(0);
    compare_all("after reset");
    enable_element(0);
    identify(0);
    adapt(0, 10);
  endtask

  // ---------------------------------------------------------------------------
  // Watchdog tests
  // ---------------------------------------------------------------------------
  function automatic void watchdog_cfg();
    cfg.save_count   = 8'd8;
    cfg.wd_count     = 8'd4;
    cfg.adapt_limit  = 8'd64;
    cfg.trip_limit   = 4'd3;
    cfg.wd_floor     = 32'd256;
    cfg.wd_gain_log2 = 4'd2;
    cfg.good_thresh  = 16'd2048;
    sync_cfg();
  endfunction

  function automatic int trips_seen(input int elem);
    return dut_events[elem][event_index(EV_ROLLBACK)] + dut_events[elem][event_index(EV_PARK)];
  endfunction

  function automatic int updates_of(input int elem);
    return dut_events[elem][event_index(EV_UPDATE)];
  endfunction

  // A trip leaves exactly the last-good codes, zero residuals and a restoring load
  function automatic void check_trip(input int elem);
    bank_status_t status;

    status = ctrl_bank_status[elem];
    if (status.code_i != status.good_i || status.code_q != status.good_q)
      fail($sformatf("trip left codes %0d %0d, last good %0d %0d", status.code_i, status.code_q,
                     status.good_i, status.good_q));
    if (status.res_i != 0 || status.res_q != 0)
      fail($sformatf("trip left residuals %0d %0d", status.res_i, status.res_q));
    if (!status.alarm) fail("trip without the alarm");
    if (ctrl_seq_restore_pending[elem] != ctrl_seq_load_pending[elem])
      fail("load after a trip not marked restoring");
  endfunction

  // Windows with loads in gaps and a new identification after each rollback
  task automatic run_windows(input int elem, input int windows);
    for (int i = 0; i < windows && seq_ctrl_mode[elem] != MODE_PARKED; i++) begin
      int trips;
      trips = trips_seen(elem);
      if (ctrl_seq_load_pending[elem]) grant_pending();
      else if (seq_ctrl_mode[elem] == MODE_IDENTIFY &&
               ctrl_bank_status[elem].ident_step == IDENT_IDLE)
        pulse_command(1, elem);
      else if (ctrl_seq_jac_pending) repeat (20) @(negedge clk);
      else send_window(elem);
      compare_all($sformatf("window %0d", i));
      if (trips_seen(elem) != trips) check_trip(elem);
      if (debug)
        $display("window %0d mode %s step %0d code %0d %0d err %0d %0d good %0d %0d metric %0d armed %0d trips %0d",
                 i, seq_ctrl_mode[elem].name(), ctrl_bank_status[elem].ident_step,
                 ctrl_bank_status[elem].code_i, ctrl_bank_status[elem].code_q,
                 ctrl_bank_status[elem].err_i, ctrl_bank_status[elem].err_q,
                 ctrl_bank_status[elem].good_i, ctrl_bank_status[elem].good_q,
                 ctrl_bank_status[elem].good_metric, nsd_loop_ctrl_get(elem, "wd_armed"),
                 trips_seen(elem));
    end
  endtask

  task automatic run_until_trip(input int elem, input int windows);
    int trips;

    trips = trips_seen(elem);
    for (int i = 0; i < windows && trips_seen(elem) == trips; i++) run_windows(elem, 1);
    if (trips_seen(elem) == trips) fail($sformatf("no trip within %0d windows", windows));
  endtask

  // Large start errors, also with an optimum beyond a bound: nothing trips
  task automatic test_wd_start();
    real opt_i[4]   = '{250.0, 3.0, 200.4, 300.0};
    real opt_q[4]   = '{20.0, 251.0, 40.7, 60.0};
    int  start_i[4] = '{128, 240, 10, 20};
    int  start_q[4] = '{128, 10, 230, 200};

    foreach (opt_i[a]) begin
      start_test();
      watchdog_cfg();
      cfg.start_i[0] = 8'(start_i[a]);
      cfg.start_q[0] = 8'(start_q[a]);
      sync_cfg();
      plant_set(real'(1 << 14), 40.0 * a, a == 2, opt_i[a], opt_q[a], 20);
      enable_element(0);
      run_windows(0, 160);
      if (trips_seen(0) != 0) fail($sformatf("start %0d %0d: %0d trips", start_i[a], start_q[a],
                                             trips_seen(0)));
      if (seq_ctrl_mode[0] != MODE_TRACK)
        fail($sformatf("start %0d %0d: mode %s", start_i[a], start_q[a], seq_ctrl_mode[0].name()));
      if (nsd_loop_ctrl_get(0, "wd_armed") == 0)
        fail($sformatf("start %0d %0d: no save in TRACK", start_i[a], start_q[a]));
      if (code_distance(0, opt_i[a] > 255.0 ? 255.0 : opt_i[a], opt_q[a]) > 1)
        fail($sformatf("start %0d %0d: codes %0d %0d", start_i[a], start_q[a],
                       ctrl_bank_status[0].code_i, ctrl_bank_status[0].code_q));
    end
  endtask

  // TRACK save, then a plant step: the metric test restores the saved codes
  task automatic test_wd_restore();
    int saved_i;
    int saved_q;

    start_test();
    watchdog_cfg();
    plant_set(real'(1 << 14), 25.0, 1'b0, 150.3, 100.6, 20);
    enable_element(0);
    for (int i = 0; i < 200 && nsd_loop_ctrl_get(0, "wd_armed") == 0; i++) run_windows(0, 1);
    if (seq_ctrl_mode[0] != MODE_TRACK || ctrl_bank_status[0].good_metric == 0 &&
        nsd_loop_ctrl_get(0, "wd_armed") == 0)
      fail("no save in TRACK");
    saved_i = int'(ctrl_bank_status[0].good_i);
    saved_q = int'(ctrl_bank_status[0].good_q);

    // optimum moves by 40 codes
    plant_opt_i += 40 * 4096;
    run_until_trip(0, 40);
    if (dut_events[0][event_index(EV_ROLLBACK)] != 1) fail("plant step gave no rollback");
    if (int'(ctrl_bank_status[0].code_i) != saved_i || int'(ctrl_bank_status[0].code_q) != saved_q)
      fail($sformatf("codes %0d %0d after the trip, saved %0d %0d", ctrl_bank_status[0].code_i,
                     ctrl_bank_status[0].code_q, saved_i, saved_q));
    grant_pending();
    if (int'(dac_i[0]) != saved_i || int'(dac_q[0]) != saved_q)
      fail($sformatf("DAC %0d %0d after the restoring load, saved %0d %0d", dac_i[0], dac_q[0],
                     saved_i, saved_q));

    // identification again, convergence and a new last good
    run_windows(0, 200);
    if (trips_seen(0) != 1) fail($sformatf("%0d trips after the plant step", trips_seen(0)));
    if (seq_ctrl_mode[0] != MODE_TRACK) fail("no TRACK after the rollback");
    if (code_distance(0, 190.3, 100.6) > 1 || int'(ctrl_bank_status[0].good_i) < 189)
      fail($sformatf("codes %0d %0d and last good %0d %0d after the rollback",
                     ctrl_bank_status[0].code_i, ctrl_bank_status[0].code_q,
                     ctrl_bank_status[0].good_i, ctrl_bank_status[0].good_q));
  endtask

  // ADAPT trips: the update limit, then a Jacobian of the wrong sign
  task automatic test_wd_adapt();
    int first;

    // limit test alone, TRACK never reached
    start_test();
    watchdog_cfg();
    cfg.wd_count    = 8'd0;
    cfg.adapt_limit = 8'd12;
    cfg.good_thresh = 16'd0;
    sync_cfg();
    plant_set(real'(1 << 14), 10.0, 1'b0, 140.0, 110.0, 400);
    enable_element(0);
    identify(0);
    first = updates_of(0);
    run_until_trip(0, 40);
    if (updates_of(0) - first != 12)
      fail($sformatf("limit trip after %0d updates, limit 12", updates_of(0) - first));
    if (ctrl_bank_status[0].code_i != 8'd128 || ctrl_bank_status[0].code_q != 8'd128)
      fail("limit trip did not restore the start codes");

    // limit in units of 2^(keff - 5) updates, keff = 7 at N = 1,024
    start_test();
    watchdog_cfg();
    cfg.wd_count       = 8'd0;
    cfg.adapt_limit    = 8'd12;
    cfg.good_thresh    = 16'd0;
    cfg.conv_filt_log2 = 3'd7;
    sync_cfg();
    plant_set(real'(1 << 14), 10.0, 1'b0, 140.0, 110.0, 400);
    enable_element(0);
    identify(0);
    first = updates_of(0);
    run_until_trip(0, 200);
    if (updates_of(0) - first != 48)
      fail($sformatf("limit trip after %0d updates, limit 12 in units of 4", updates_of(0) - first));

    // identified J, then the plant's J changes sign
    start_test();
    watchdog_cfg();
    plant_set(real'(1 << 14), 10.0, 1'b0, 150.0, 110.0, 20);
    enable_element(0);
    identify(0);
    foreach (plant_jac[i]) plant_jac[i] = -plant_jac[i];
    first = updates_of(0);
    run_until_trip(0, 40);
    if (updates_of(0) - first >= 64) fail("wrong-sign Jacobian tripped only at the limit");
    if (dut_events[0][event_index(EV_CONVERGE)] != 0) fail("wrong-sign Jacobian reached TRACK");
    if (ctrl_bank_status[0].code_i != 8'd128 || ctrl_bank_status[0].code_q != 8'd128)
      fail("metric trip did not restore the start codes");
  endtask

  // trip_limit trips without a save park the element at its last-good codes
  task automatic test_wd_park();
    start_test();
    watchdog_cfg();
    cfg.wd_count    = 8'd0;
    cfg.adapt_limit = 8'd8;
    cfg.good_thresh = 16'd0;
    cfg.start_i[0]  = 8'd120;
    cfg.start_q[0]  = 8'd135;
    sync_cfg();
    plant_set(real'(1 << 14), 50.0, 1'b0, 140.0, 110.0, 400);
    enable_element(0);
    run_windows(0, 400);
    if (seq_ctrl_mode[0] != MODE_PARKED) fail("element not parked");
    if (dut_events[0][event_index(EV_ROLLBACK)] != 2 || dut_events[0][event_index(EV_PARK)] != 1)
      fail($sformatf("%0d rollbacks and %0d parks, expected 2 and 1",
                     dut_events[0][event_index(EV_ROLLBACK)],
                     dut_events[0][event_index(EV_PARK)]));
    grant_pending();
    if (dac_i[0] != 8'd120 || dac_q[0] != 8'd135 || !ctrl_bank_status[0].alarm)
      fail($sformatf("parked with DAC %0d %0d alarm %0d", dac_i[0], dac_q[0],
                     ctrl_bank_status[0].alarm));

    // a parked element takes no results
    for (int i = 0; i < 6; i++) begin
      send_window(0);
      compare_all($sformatf("parked window %0d", i));
    end
    if (ctrl_seq_load_pending[0] || dac_i[0] != 8'd120 || dac_q[0] != 8'd135)
      fail("parked element changed its codes");
  endtask

  // trip_limit = 0: repeated trips never park
  task automatic test_wd_no_park();
    start_test();
    watchdog_cfg();
    cfg.wd_count    = 8'd0;
    cfg.adapt_limit = 8'd6;
    cfg.good_thresh = 16'd0;
    cfg.trip_limit  = 4'd0;
    sync_cfg();
    plant_set(real'(1 << 14), -30.0, 1'b0, 160.0, 100.0, 400);
    enable_element(0);
    for (int i = 0; i < 800 && trips_seen(0) < 6; i++) run_windows(0, 1);
    if (dut_events[0][event_index(EV_ROLLBACK)] < 6) fail("fewer than 6 rollbacks");
    if (dut_events[0][event_index(EV_PARK)] != 0 || seq_ctrl_mode[0] == MODE_PARKED)
      fail("element parked with trip_limit 0");
  endtask


  // ---------------------------------------------------------------------------
  // Filtered convergence judgement
  // ---------------------------------------------------------------------------
  // Filter exponents and window sizes at random, so that keff takes every
  // value, and the switch between sizes in mid-run
  task automatic test_filter();
    int sizes[7] = '{4, 10, 11, 12, 13, 14, 16};

    for (int run = 0; run < 8; run++) begin
      start_test();
      cfg.conv_filt_log2   = 3'(run);
      cfg.good_thresh      = 16'($urandom_range(4096, 1024));
      cfg.track_count      = 8'($urandom_range(4));
      cfg.mu_halve_updates = 8'(4);
      cfg.mu_track_log2    = 3'(6);
      cfg.step_max         = 4'(15);
      cfg.adapt_limit      = 8'(0);
      sync_cfg();
      plant_set(real'(1 << 15), real'($urandom_range(360)), 1'b0,
                real'($urandom_range(200, 60)) + 0.45, real'($urandom_range(200, 60)) + 0.1,
                $urandom_range(1500));
      result_log2n = sizes[$urandom_range(6)];
      enable_element(0);
      identify(0);
      for (int i = 0; i < 60; i++) begin
        if (i % 20 == 19) result_log2n = sizes[$urandom_range(6)];
        adapt(0, 1);
      end
    end
  endtask

  // Seeding results identify but never update
  task automatic test_seeding();
    int first;

    start_test();
    cfg.good_thresh    = 16'h0C00;
    cfg.conv_filt_log2 = 3'd2;
    sync_cfg();
    plant_set(real'(1 << 15), 20.0, 1'b0, 150.3, 110.6, 100);
    enable_element(0);
    result_seeding = 1'b1;
    identify(0);
    compare_all("identification from seeding results");
    first = updates_of(0);
    for (int i = 0; i < 12; i++) begin
      if (ctrl_seq_load_pending[0]) grant_pending();
      send_window(0);
      compare_all($sformatf("seeding window %0d", i));
    end
    if (updates_of(0) != first) fail("a seeding result was applied as an update");
    result_seeding = 1'b0;
    adapt(0, 6);
    if (updates_of(0) == first) fail("no update after seeding ended");

    // seeding results in TRACK
    adapt(0, 60);
    if (seq_ctrl_mode[0] != MODE_TRACK) fail("element did not reach TRACK");
    first = updates_of(0);
    result_seeding = 1'b1;
    adapt(0, 8);
    result_seeding = 1'b0;
    if (updates_of(0) != first) fail("a seeding result was applied in TRACK");
  endtask

  // ---------------------------------------------------------------------------
  // Reset values
  // ---------------------------------------------------------------------------
  // The plant has 1/512 full-scale r3 per code (2^15 in J units) and one LSB
  // of r3 noise is 2^11 r3 units. gauss_noise(rms) has a deviation of 2 rms.
  localparam int R3_PER_CODE = 1 << 11;

  function automatic void reset_cfg();
    cfg.code_min_i       = CODE_W'(nsd_reg_pkg::RESET_CODE_MIN);
    cfg.code_max_i       = CODE_W'(nsd_reg_pkg::RESET_CODE_MAX);
    cfg.code_min_q       = CODE_W'(nsd_reg_pkg::RESET_CODE_MIN);
    cfg.code_max_q       = CODE_W'(nsd_reg_pkg::RESET_CODE_MAX);
    cfg.step_max         = 4'(nsd_reg_pkg::RESET_STEP_MAX);
    cfg.delta_log2       = 3'(nsd_reg_pkg::RESET_DELTA_LOG2);
    cfg.ident_avg_log2   = 3'(nsd_reg_pkg::RESET_IDENT_AVG_LOG2);
    cfg.mu_adapt_log2    = 3'(nsd_reg_pkg::RESET_MU_ADAPT_LOG2);
    cfg.mu_track_log2    = 3'(nsd_reg_pkg::RESET_MU_TRACK_LOG2);
    cfg.mu_halve_updates = 8'(nsd_reg_pkg::RESET_MU_HALVE_UPDATES);
    cfg.track_hyst       = 11'(nsd_reg_pkg::RESET_TRACK_HYST);
    cfg.good_thresh      = 16'(nsd_reg_pkg::RESET_GOOD_THRESH);
    cfg.track_count      = 8'(nsd_reg_pkg::RESET_TRACK_COUNT);
    cfg.conv_filt_log2   = 3'(nsd_reg_pkg::RESET_CONV_FILT_LOG2);
    cfg.save_count       = 8'(nsd_reg_pkg::RESET_SAVE_COUNT);
    cfg.ident_holdoff    = 8'(nsd_reg_pkg::RESET_IDENT_HOLDOFF);
    cfg.wd_floor         = METRIC_W'(nsd_reg_pkg::RESET_WD_FLOOR);
    cfg.wd_floor_f       = 16'(nsd_reg_pkg::RESET_WD_FLOOR_F);
    cfg.wd_gain_log2     = 4'(nsd_reg_pkg::RESET_WD_GAIN_LOG2);
    cfg.wd_count         = 8'(nsd_reg_pkg::RESET_WD_COUNT);
    cfg.adapt_limit      = 8'(nsd_reg_pkg::RESET_ADAPT_LIMIT);
    cfg.trip_limit       = 4'(nsd_reg_pkg::RESET_TRIP_LIMIT);
    for (int e = 0; e < MAX_ELEMENTS; e++) begin
      cfg.start_i[e] = CODE_W'(nsd_reg_pkg::RESET_START_CODE);
      cfg.start_q[e] = CODE_W'(nsd_reg_pkg::RESET_START_CODE);
    end
    sync_cfg();
  endfunction

  function automatic bit at_floor(input int elem, input real opt_i, input real opt_q);
    real di;
    real dq;

    di = real'(dac_i[elem]) - opt_i;
    dq = real'(dac_q[elem]) - opt_q;
    return di <= 0.5 && di >= -0.5 && dq <= 0.5 && dq >= -0.5;
  endfunction

  // From mid-scale to optima 50 codes away at N = 16,384 (0.5 LSB of noise)
  task automatic test_reset_converge();
    int worst;

    worst = 0;
    for (int run = 0; run < 8; run++) begin
      real angle;
      real opt_i;
      real opt_q;
      int  first;
      int  reached;

      start_test();
      reset_cfg();
      angle = 45.0 * run + 10.0;
      opt_i = 128.0 + 50.0 * $cos(angle * 3.14159265358979 / 180.0);
      opt_q = 128.0 + 50.0 * $sin(angle * 3.14159265358979 / 180.0);
      plant_set(real'(1 << 15), real'($urandom_range(360)), 1'b0, opt_i, opt_q,
                R3_PER_CODE / 4);
      result_log2n = 14;
      enable_element(0);
      identify(0);
      first = updates_of(0);
      reached = -1;
      for (int i = 0; i < 40 && reached < 0; i++) begin
        if (ctrl_seq_load_pending[0]) grant_pending();
        if (at_floor(0, opt_i, opt_q)) reached = updates_of(0) - first;
        else adapt(0, 1);
      end
      $display("%s: optimum %.2f %.2f, %0d updates to the half-LSB floor", test_name, opt_i,
               opt_q, reached);
      if (reached < 0) fail($sformatf("optimum %.2f %.2f never reached", opt_i, opt_q));
      else if (reached > worst) worst = reached;
    end
    $display("%s: worst %0d updates to the half-LSB floor (target 10)", test_name, worst);
    if (worst > 10) fail($sformatf("%0d updates to the half-LSB floor, target 10", worst));
  endtask

  // Clean data at N = 1,024 and 16,384 and error noise of -15 to -9 dBFS:
  // no trip, TRACK reached, at most one code change per 64 windows in TRACK
  task automatic test_reset_clean();
    int sizes[2]  = '{10, 14};
    real sigma[3] = '{4.0, 2.0, 1.0};

    foreach (sizes[n]) begin
      foreach (sigma[level]) begin
        int  changes[$];
        int  code_i;
        int  code_q;
        int  worst;
        int  windows;
        real noise;

        start_test();
        reset_cfg();
        noise = sigma[level] / real'(1 << ((sizes[n] - 10) / 2));
        plant_set(real'(1 << 15), 30.0, 1'b0, 131.45, 126.4, int'(noise * R3_PER_CODE / 2.0));
        result_log2n = sizes[n];
        enable_element(0);
        identify(0);
        windows = 0;
        for (int i = 0; i < 500; i++) begin
          if (ctrl_seq_load_pending[0]) grant_pending();
          code_i = int'(ctrl_bank_status[0].code_i);
          code_q = int'(ctrl_bank_status[0].code_q);
          adapt(0, 1);
          if (seq_ctrl_mode[0] == MODE_TRACK) begin
            windows++;
            if (int'(ctrl_bank_status[0].code_i) != code_i ||
                int'(ctrl_bank_status[0].code_q) != code_q)
              changes.push_back(windows);
          end
        end
        worst = 0;
        foreach (changes[i]) begin
          int count;
          count = 0;
          foreach (changes[j]) if (changes[j] >= changes[i] && changes[j] < changes[i] + 64) count++;
          if (count > worst) worst = count;
        end
        $display("%s: N = 2^%0d, error noise %.2f LSB: %0d trips, %0d TRACK windows, at most %0d code changes in 64",
                 test_name, sizes[n], noise, trips_seen(0), windows, worst);
        if (trips_seen(0) != 0) fail($sformatf("N = 2^%0d noise %.2f: %0d trips", sizes[n], noise,
                                               trips_seen(0)));
        if (windows == 0) fail($sformatf("N = 2^%0d noise %.2f: no TRACK", sizes[n], noise));
        if (worst > 1 && sigma[level] <= 2.0)
          fail($sformatf("N = 2^%0d noise %.2f: %0d code changes in 64 windows", sizes[n], noise,
                         worst));
      end
    end
  endtask


  // Plant steps of 51 LSB in ADAPT and 24 LSB in TRACK after a save trip
  task automatic test_reset_step();
    start_test();
    reset_cfg();
    plant_set(real'(1 << 15), 15.0, 1'b0, 131.3, 126.6, R3_PER_CODE / 4);
    result_log2n = 14;
    enable_element(0);
    identify(0);
    adapt(0, 1);
    plant_opt_i += 51 * 4096;
    for (int i = 0; i < 30 && trips_seen(0) == 0; i++) run_windows(0, 1);
    if (dut_events[0][event_index(EV_ROLLBACK)] != 1)
      fail($sformatf("ADAPT step of 51 LSB: %0d rollbacks", dut_events[0][event_index(EV_ROLLBACK)]));

    start_test();
    reset_cfg();
    plant_set(real'(1 << 15), 15.0, 1'b0, 131.3, 126.6, R3_PER_CODE / 4);
    result_log2n = 14;
    enable_element(0);
    for (int i = 0; i < 200 && nsd_loop_ctrl_get(0, "wd_armed") == 0; i++) run_windows(0, 1);
    if (nsd_loop_ctrl_get(0, "wd_armed") == 0) fail("no save in TRACK");
    plant_opt_q -= 24 * 4096;
    for (int i = 0; i < 40 && trips_seen(0) == 0; i++) run_windows(0, 1);
    if (dut_events[0][event_index(EV_ROLLBACK)] != 1)
      fail($sformatf("TRACK step of 24 LSB: %0d rollbacks", dut_events[0][event_index(EV_ROLLBACK)]));
  endtask


  // A plant slope 22 percent below the identified one at N = 1,024 and 0.5 LSB
  // of error noise, and a drift of the optimum by 2.6 codes in TRACK: the
  // codes follow and settle within one LSB of the optimum
  task automatic test_reset_gain();
    real opt_i;
    real opt_q;
    real worst;

    start_test();
    reset_cfg();
    opt_i = 131.45;
    opt_q = 126.4;
    plant_set(real'(1 << 15), 30.0, 1'b0, opt_i, opt_q, R3_PER_CODE / 4);
    result_log2n = 10;
    enable_element(0);
    identify(0);
    foreach (plant_jac[i]) plant_jac[i] = plant_jac[i] * 78 / 100;
    for (int i = 0; i < 300 && seq_ctrl_mode[0] != MODE_TRACK; i++) begin
      if (ctrl_seq_load_pending[0]) grant_pending();
      adapt(0, 1);
    end
    if (seq_ctrl_mode[0] != MODE_TRACK) fail("element not in TRACK");

    opt_i += 2.6;
    plant_opt_i = int'(opt_i * 4096.0);
    worst = 0.0;
    for (int i = 0; i < 600; i++) begin
      if (ctrl_seq_load_pending[0]) grant_pending();
      adapt(0, 1);
      if (i >= 400) begin
        real di;
        real dq;
        di = real'(ctrl_bank_status[0].code_i) - opt_i;
        dq = real'(ctrl_bank_status[0].code_q) - opt_q;
        if (di < 0.0) di = -di;
        if (dq < 0.0) dq = -dq;
        if (di > worst) worst = di;
        if (dq > worst) worst = dq;
      end
    end
    $display("%s: %0d trips, largest code distance %.2f LSB over the last 200 windows", test_name,
             trips_seen(0), worst);
    if (trips_seen(0) != 0) fail($sformatf("%0d trips", trips_seen(0)));
    if (worst > 1.0) fail($sformatf("code %.2f LSB from the optimum", worst));
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    cycle = 0;
    errors = 0;
    stale_checked = 1'b0;
    updates_seen = 0;
    worst_residual = 0;
    result_lock = new(1);
    result_log2n = LOG2N_MIN;
    result_seeding = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "ctrl_ident";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    debug = $test$plusargs("debug");
    void'($urandom(seed));

    default_cfg();
    solver_result        = '0;
    fe_next_seq          = '0;
    seq_ctrl_mode       <= {ELEMENTS{MODE_DISABLED}};
    seq_ctrl_enable      = '0;
    seq_ctrl_ident_start = '0;
    seq_ctrl_abandon     = '0;
    seq_ctrl_grant       = '0;
    seq_ctrl_obs_elem    = '0;
    seq_ctrl_obs_settled = 1'b1;
    job_force            = 1'b0;
    rst_n                = 1'b0;

    case (test_name)
      "ctrl_ident":       test_ident();
      "ctrl_rails":       test_rails();
      "ctrl_steps":       test_steps();
      "ctrl_stale":       test_stale();
      "ctrl_schedule":    test_schedule();
      "ctrl_ident_cases": test_ident_cases();
      "ctrl_elements":    test_elements();
      "ctrl_ident_avg":   test_ident_avg();
      "ctrl_track_hyst":  test_track_hyst();
      "ctrl_reset":       test_reset();
      "ctrl_wd_start":    test_wd_start();
      "ctrl_wd_restore":  test_wd_restore();
      "ctrl_wd_adapt":    test_wd_adapt();
      "ctrl_wd_park":     test_wd_park();
      "ctrl_wd_no_park":  test_wd_no_park();
      "ctrl_filter":      test_filter();
      "ctrl_seeding":     test_seeding();
      "ctrl_reset_converge": test_reset_converge();
      "ctrl_reset_clean": test_reset_clean();
      "ctrl_reset_step":  test_reset_step();
      "ctrl_reset_gain":  test_reset_gain();
      default:            fail($sformatf("unknown test %s", test_name));
    endcase

    $display("%s: %0d updates, largest residual %0d of %0d plus hysteresis, %0d cycles",
             test_name, updates_seen, worst_residual, HALF_CODE, cycle);
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s %0d mismatches", test_name, errors);
    $finish;
  end

endmodule
