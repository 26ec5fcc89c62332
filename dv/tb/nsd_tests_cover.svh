// =============================================================================
// nsd_tests_cover.svh
// Review cases and coverage gap tests
// =============================================================================

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam real COVER_B3_STEP     = 0.1;
  localparam int  COVER_BOUND_HIGH  = 200;
  localparam int  COVER_BOUND_LOW   = 56;
  localparam int  COVER_WATCH       = 3000;
  localparam int  COVER_HOLD_BOUND  = 832;

  // ---------------------------------------------------------------------------
  // TX-off in the last identification of element 0, four elements
  // ---------------------------------------------------------------------------
  // at_result = 0 drops tx_en at the accept verdict of element 0's last
  // identification window, so its solve is still running. at_result = 1
  // drops it once that result has been taken and the Jacobian job is
  // requested, with a switch to the next element already pending.
  task automatic test_ident_txoff(input bit at_result);
    longint n;
    longint stop;
    longint off_cycle;
    longint k_cycle;
    longint hold_cycle;
    longint switch_cycle;
    int     needed;
    int     accepts;
    int     jobs;
    int     holds;
    int     switches;
    int     sel;
    bit     in_job;

    if (!elem_build_ok()) return;
    loop_cfg(10);
    cfg.tx_delay   = 6'd63;
    loop_strobe_on = 1'b1;
    start_engine();
    n      = window_cycles();
    needed = 1 << cfg.ident_avg_log2;
    stop   = cycle + 400 * n;

    // Last identification window of element 0
    wait_step(0, int'(IDENT_MINUS_Q), 400 * n);
    if (!at_result) begin
      while (!(obs_sel == 0 && nsd_loop_pkg::loop_ident_step[0] == int'(IDENT_MINUS_Q) &&
               int'(nsd_loop_pkg::nsd_loop_ctrl_get(0, "count")) == needed - 1) && cycle < stop)
        @(posedge clk);
      accepts = int'(obs_accepts);
      while (int'(obs_accepts) == accepts && cycle < stop) @(posedge clk);
      expect_true(obs_sel == 0 && nsd_loop_pkg::loop_ident_step[0] == int'(IDENT_MINUS_Q),
                  "the last identification verdict was not element 0's");
    end else begin
      while (nsd_loop_pkg::loop_ident_step[0] != int'(IDENT_JOB) && cycle < stop) @(posedge clk);
      expect_true(nsd_loop_pkg::loop_ident_step[0] == int'(IDENT_JOB),
                  "element 0 never requested its Jacobian job");
    end
    if (test_failed) return;

    // TX-off and the drain
    jobs     = int'(nsd_loop_pkg::loop_job_results);
    holds    = int'(nsd_loop_pkg::loop_hold_entries);
    switches = int'(nsd_elem_pkg::elem_switches);
    sel      = int'(obs_sel);
    set_tx(1'b0);
    off_cycle    = cycle;
    k_cycle      = -1;
    hold_cycle   = -1;
    switch_cycle = -1;
    in_job       = nsd_loop_pkg::loop_ident_step[0] == int'(IDENT_JOB);
    for (int i = 0; i < COVER_WATCH; i++) begin
      @(posedge clk);
      if (nsd_loop_pkg::loop_ident_step[0] == int'(IDENT_JOB)) in_job = 1'b1;
      else if (in_job && k_cycle < 0) k_cycle = cycle;
      if (hold_cycle < 0 && int'(nsd_loop_pkg::loop_hold_entries) != holds) hold_cycle = cycle;
      if (switch_cycle < 0 && int'(obs_sel) != sel) switch_cycle = cycle;
    end
    $display("%s: TX-off at cycle %0d, K written at %0d, HOLD at %0d, switch at %0d, worst hold %0d of %0d, step %0d, mode %0d",
             test_name, off_cycle, k_cycle, hold_cycle, switch_cycle,
             nsd_loop_pkg::loop_hold_worst, nsd_loop_pkg::loop_hold_bound,
             nsd_loop_pkg::loop_ident_step[0], nsd_loop_pkg::loop_mode[0]);

    expect_true(int'(nsd_loop_pkg::loop_job_results) == jobs + 1, $sformatf(
                "%0d Jacobian job results after TX-off, expected 1",
                int'(nsd_loop_pkg::loop_job_results) - jobs));
    expect_true(k_cycle >= 0, "K of element 0 not written in the drain");
    expect_true(hold_cycle >= 0, "HOLD never reached");
    expect_true(k_cycle < 0 || hold_cycle < 0 || hold_cycle >= k_cycle,
                "HOLD reached before K was written");
    expect_true(hold_cycle < 0 || hold_cycle - off_cycle <= int'(cfg.tx_delay) + COVER_HOLD_BOUND,
                $sformatf("HOLD %0d cycles after TX-off, bound %0d", hold_cycle - off_cycle,
                          int'(cfg.tx_delay) + COVER_HOLD_BOUND));
    expect_true(switch_cycle < 0 || (k_cycle >= 0 && switch_cycle >= k_cycle),
                "obs_sel moved before K of element 0 was written");

    // A switch pending at the hold request completes with the drain
    if (at_result) begin
      expect_true(switch_cycle >= 0, "no switch pending when the job was requested");
      expect_true(switch_cycle < 0 || hold_cycle < 0 ||
                  (switch_cycle - hold_cycle <= 1 && hold_cycle - switch_cycle <= 1),
                  "HOLD and the new obs_sel did not arrive together");
    end else begin
      expect_true(switch_cycle < 0, "obs_sel moved during the drain");
    end

    // Every element identifies after the burst resumes
    set_tx(1'b1);
    for (int e = 0; e < ELEMENTS; e++) wait_mode(e, MODE_ADAPT, 400 * n);
    expect_true(int'(nsd_elem_pkg::elem_switches) > switches, "no switch after the burst resumed");
    elem_report(test_name);
    loop_summary(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // Centre load of element 0 while another element is observed
  // ---------------------------------------------------------------------------
  // Boundary loads stop before element 0's last identification result, so K
  // is written while its centre waits for a load and the receiver moves on.
  // The load that ends the identification then comes with obs_sel elsewhere.
  task automatic test_centre_unobserved();
    longint n;
    longint stop;
    int     needed;
    int     centre_i;
    int     centre_q;
    int     sel_at_load;
    bit     loaded;

    if (!elem_build_ok()) return;
    loop_cfg(10);
    loop_strobe_on = 1'b1;
    start_engine();
    n      = window_cycles();
    needed = 1 << cfg.ident_avg_log2;
    stop   = cycle + 400 * n;

    wait_step(0, int'(IDENT_MINUS_Q), 400 * n);
    while (!(obs_sel == 0 && nsd_loop_pkg::loop_ident_step[0] == int'(IDENT_MINUS_Q) &&
             int'(nsd_loop_pkg::nsd_loop_ctrl_get(0, "count")) == needed - 1) && cycle < stop)
      @(posedge clk);
    loop_strobe_on = 1'b0;

    // K written, centre pending, receiver on another element
    while (!(nsd_loop_pkg::loop_ident_step[0] == int'(IDENT_CENTRE) && obs_sel != 0) &&
           cycle < stop)
      @(posedge clk);
    expect_true(nsd_loop_pkg::loop_ident_step[0] == int'(IDENT_CENTRE) && obs_sel != 0,
                "element 0 never waited in CENTRE with another element observed");
    if (test_failed) return;
    centre_i = int'(nsd_loop_pkg::nsd_loop_ctrl_get(0, "centre_i"));
    centre_q = int'(nsd_loop_pkg::nsd_loop_ctrl_get(0, "centre_q"));
    expect_true(nsd_loop_pkg::loop_mode[0] == int'(MODE_IDENTIFY), "element 0 left IDENTIFY");

    // Load at the next boundary
    loop_strobe_on = 1'b1;
    loaded         = 1'b0;
    sel_at_load    = -1;
    stop           = cycle + 4 * n;
    while (!loaded && cycle < stop) begin
      @(posedge clk);
      if (dac_load[0]) begin
        loaded      = 1'b1;
        sel_at_load = int'(obs_sel);
      end
    end
    $display("%s: centre %0d %0d loaded at cycle %0d with obs_sel %0d, DAC %0d %0d", test_name,
             centre_i, centre_q, cycle, sel_at_load, dac_i[0], dac_q[0]);
    expect_true(loaded, "centre of element 0 never loaded");
    expect_true(sel_at_load > 0, "centre loaded with element 0 observed");
    expect_true(int'(dac_i[0]) == centre_i && int'(dac_q[0]) == centre_q,
                "DAC of element 0 not at its centre");
    wait_mode(0, MODE_ADAPT, 64);
    expect_true(int'(obs_sel) != 0, "identification ended with element 0 observed");

    for (int e = 1; e < ELEMENTS; e++) wait_mode(e, MODE_ADAPT, 400 * n);
    elem_report(test_name);
    loop_summary(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // Every element of Nisida-DPD-4 to TRACK
  // ---------------------------------------------------------------------------
  task automatic test_track_all(input int log2n, input int results);
    longint n;
    int     first;
    real    optimum[2];

    if (!elem_build_ok()) return;
    loop_cfg(log2n);
    loop_strobe_on = 1'b1;
    start_engine();
    n = window_cycles();
    for (int e = 0; e < ELEMENTS; e++) wait_mode(e, MODE_TRACK, 800 * n);
    if (test_failed) return;

    // Codes against the fit optimum of the windows taken in TRACK
    first = nsd_loop_pkg::loop_results.size();
    wait_verdicts(results * ELEMENTS, longint'(results * ELEMENTS + 8) * (n + 3000));
    for (int e = 0; e < ELEMENTS; e++) begin
      int count;
      count = fit_optimum(e, first, optimum);
      $display("%s: element %0d codes %0d %0d, fit optimum %.2f %.2f over %0d windows, mode %0d, %0d rollbacks",
               test_name, e, dac_i[e], dac_q[e], optimum[0], optimum[1], count,
               nsd_loop_pkg::loop_mode[e], nsd_loop_pkg::loop_rollbacks[e]);
      expect_true(count >= 4, $sformatf("element %0d has too few windows near its codes", e));
      expect_true(optimum[0] - real'(dac_i[e]) <= 1.0 && real'(dac_i[e]) - optimum[0] <= 1.0 &&
                  optimum[1] - real'(dac_q[e]) <= 1.0 && real'(dac_q[e]) - optimum[1] <= 1.0,
                  $sformatf("element %0d codes not within one code of the fit optimum", e));
      expect_true(nsd_loop_pkg::loop_mode[e] == int'(MODE_TRACK) &&
                  nsd_loop_pkg::loop_rollbacks[e] == 0,
                  $sformatf("element %0d left TRACK or rolled back", e));
    end
    elem_report(test_name);
    loop_summary(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // Wrong-sign Jacobian column with the centre next to a bound
  // ---------------------------------------------------------------------------
  // Secant steps on b3 until the plant's fit optimum lies within 0.05 code of
  // the target. The fit optimum moves by less than one code per code of b3.
  function automatic void fit_trim(input int elem, input real target_i, input real target_q);
    string names[2]   = '{"b3_re", "b3_im"};
    string readings[2] = '{"lsq_opt_i", "lsq_opt_q"};
    real   target[2];

    target = '{target_i, target_q};
    for (int axis = 0; axis < 2; axis++) begin
      real b_old;
      real b_new;
      real o_old;
      real o_new;

      b_old = plant_value(elem, names[axis]);
      o_old = plant_value(elem, readings[axis]);
      b_new = b_old + (o_old - target[axis]) * LOOP_A3_LSB;
      for (int step = 0; step < 8; step++) begin
        real slope;
        void'(nsd_plant_set_elem(elem, names[axis], b_new));
        o_new = plant_value(elem, readings[axis]);
        if ((o_new - target[axis]) ** 2 < 0.0025 || b_new == b_old) break;
        slope = (o_new - o_old) / (b_new - b_old);
        if (slope == 0.0) break;
        b_old = b_new;
        o_old = o_new;
        b_new = b_new + (target[axis] - o_new) / slope;
      end
    end
  endfunction

  // The centre sits delta inside code_max_i (upper = 1) or code_min_i. The
  // fit optimum before the step lies far beyond the bound, so that a b3
  // step of 0.1 (51 codes) between the plus and minus I points leaves it
  // `distance` codes from the centre on the far side and turns the measured
  // I column. ADAPT then drives the I code into the bound, where
  // the watchdog must trip once. The second identification has no step.
  task automatic test_wrong_sign_bound(input bit upper, input int delta_log2,
                                       input int distance);
    longint n;
    longint stop;
    int     delta;
    int     bound;
    int     centre;
    real    optimum;
    bit     pinned;
    bit     tracked;

    loop_rotation = 0.0;
    loop_swap     = 1'b0;
    loop_cfg(12);
    n     = window_cycles();
    delta = 1 << delta_log2;
    cfg.delta_log2 = 3'(delta_log2);
    if (upper) begin
      bound          = COVER_BOUND_HIGH;
      centre         = bound - delta;
      optimum        = real'(centre - distance);
      cfg.code_max_i = CODE_W'(bound);
    end else begin
      bound          = COVER_BOUND_LOW;
      centre         = bound + delta;
      optimum        = real'(centre + distance);
      cfg.code_min_i = CODE_W'(bound);
    end
    cfg.start_i[0] = CODE_W'(centre);
    cfg.start_q[0] = CODE_W'(128);

    // Fit optimum after the step on the target, then b3 before the step
    void'(nsd_plant_set_elem(0, "b3_re", -(optimum - 128.0) * LOOP_A3_LSB));
    void'(nsd_plant_set_elem(0, "b3_im", 0.0));
    void'(nsd_plant_set_elem(0, "b5_re", 0.0));
    void'(nsd_plant_set_elem(0, "b5_im", 0.0));
    fit_trim(0, optimum, 128.0);
    $display("%s: fit optimum after the step %.2f %.2f", test_name, plant_value(0, "lsq_opt_i"),
             plant_value(0, "lsq_opt_q"));
    void'(nsd_plant_set_elem(0, "b3_re", plant_value(0, "b3_re") - COVER_B3_STEP));
    loop_strobe_on = 1'b1;
    start_engine();

    // Step between the plus and minus I points
    wait_step(0, int'(IDENT_MINUS_I), 60 * n);
    if (test_failed) return;
    void'(nsd_plant_set_elem(0, "b3_re", plant_value(0, "b3_re") + COVER_B3_STEP));
    $display("%s: step at cycle %0d, centre %0d, bound %0d, fit optimum %.2f %.2f", test_name,
             cycle, centre, bound, plant_value(0, "lsq_opt_i"), plant_value(0, "lsq_opt_q"));

    // First ADAPT ends in a trip, never in TRACK
    wait_mode(0, MODE_ADAPT, 60 * n);
    stop    = cycle + 200 * n;
    pinned  = 1'b0;
    tracked = 1'b0;
    while (nsd_loop_pkg::loop_rollbacks[0] + nsd_loop_pkg::loop_parks[0] == 0 && !tracked &&
           cycle < stop) begin
      @(posedge clk);
      if (nsd_loop_pkg::loop_code[0][0] == bound) pinned = 1'b1;
      if (nsd_loop_pkg::loop_mode[0] == int'(MODE_TRACK)) tracked = 1'b1;
    end
    $display("%s: first ADAPT ended at cycle %0d, I code %0d, %s the bound, %s TRACK, %0d rollbacks, %0d updates",
             test_name, cycle, nsd_loop_pkg::loop_code[0][0], pinned ? "reached" : "never at",
             tracked ? "entered" : "never in", nsd_loop_pkg::loop_rollbacks[0],
             nsd_loop_pkg::loop_updates);
    expect_true(pinned, "the wrong-sign column never drove the I code into its bound");
    expect_true(!tracked, $sformatf("TRACK entered with the I code at %0d, fit optimum %.2f",
                                    nsd_loop_pkg::loop_code[0][0], plant_value(0, "lsq_opt_i")));
    expect_true(nsd_loop_pkg::loop_rollbacks[0] == 1 && nsd_loop_pkg::loop_parks[0] == 0,
                "the watchdog did not trip at the bound");
    if (test_failed) return;

    // Second identification converges inside the bounds
    expect_converged();
    expect_true(nsd_loop_pkg::loop_rollbacks[0] == 1 && nsd_loop_pkg::loop_parks[0] == 0,
                $sformatf("%0d rollbacks and %0d parks for one wrong-sign column",
                          nsd_loop_pkg::loop_rollbacks[0], nsd_loop_pkg::loop_parks[0]));
    loop_summary(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // Out-of-range solve
  // ---------------------------------------------------------------------------
  // A cubic term of 12 full-scale units puts r3 past the format's range of 8.
  // The stimulus is lowered by 12 dB so that the PA output stays off the rails.
  task automatic test_out_of_range(input int windows);
    int first;
    int range;
    int other;

    void'(nsd_plant_set("x_gain", 0.25));
    for (int e = 0; e < ELEMENTS; e++) begin
      void'(nsd_plant_set_elem(e, "b3_re", 12.0));
      void'(nsd_plant_set_elem(e, "b3_im", 0.0));
      void'(nsd_plant_set_elem(e, "b5_re", 0.0));
      void'(nsd_plant_set_elem(e, "b5_im", 0.0));
    end
    loop_cfg(10);
    first = nsd_loop_pkg::loop_results.size();
    write_config();
    set_tx(1'b1);
    wait_verdicts(windows, longint'(windows + 2) * (window_cycles() + 2000));
    cycles(1000);

    range = 0;
    other = 0;
    for (int i = first; i < nsd_loop_pkg::loop_results.size(); i++) begin
      if (nsd_loop_pkg::loop_results[i].status == int'(RES_RANGE)) range++;
      else other++;
    end
    $display("%s: %0d window results out of range, %0d of other statuses, %0d accepted", test_name,
             range, other, obs_accepts);
    expect_true(range != 0 && other == 0, $sformatf(
                "%0d of %0d window results out of range", range, range + other));
    loop_summary(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // Register writes in the cycle of an event
  // ---------------------------------------------------------------------------
  // At N = 16 windows close every few tens of cycles and many are overruns,
  // so with STARVE_LIMIT = 1 the STARVE event follows nearly every solved
  // window. W1C writes of the STARVE bit and CNT_CLEAR commands at random
  // gaps then meet an event in the same cycle now and then. The outcome is
  // asserted by the register checker. A locked write closes the test. The counters are cleared once more
  // with the engine idle, because the scoreboard cannot tell which events a
  // clear took.
  task automatic test_regs_coincide(input int writes);
    int unsigned status;

    if (LOG2N_LOW != LOG2N_MIN_SMALL) begin
      fail("the test needs the reduced build");
      return;
    end
    nsd_random_seed(seed);
    cfg.win_log2  = 5'(LOG2N_MIN_SMALL);
    cfg.guard_off = 8'd4;
    cfg.occ_min   = '0;
    cfg.papr_min  = '0;
    cfg.papr_max  = '1;
    cfg.gain_tol  = '1;
    cfg.clip_frac = '1;
    write_config();
    reg_write(REG_STARVE_LIMIT, 1);
    set_tx(1'b1);
    wait_verdicts(20, 4000);

    // W1C writes of STARVE
    repeat (writes) begin
      reg_write(REG_IRQ_STATUS, 1 << IRQ_STARVE_BIT);
      cycles(int'(nsd_random_range(7, 0)));
    end
    wait_verdicts(20, 4000);
    reg_read(REG_IRQ_STATUS, status);
    expect_true(status[IRQ_STARVE_BIT], "STARVE not set again after the writes");

    // Counter clears
    repeat (writes) begin
      reg_write(REG_COMMAND, 1 << COMMAND_CNT_CLEAR_BIT);
      cycles(int'(nsd_random_range(7, 0)));
    end
    $display("%s: %0d W1C writes and %0d clears over %0d verdicts, %0d overruns", test_name,
             writes, writes, obs_verdicts, obs_overruns);
    expect_true(obs_overruns != 0 && obs_accepts != 0, "no mix of overruns and accepts");

    // A bound written while enabled is dropped and flagged
    drain();
    cfg.enable = '1;
    reg_write(REG_CTRL, ctrl_word());
    reg_write(REG_CODE_MIN_I, 16);
    reg_read(REG_CODE_MIN_I, status);
    expect_true(status == int'(cfg.code_min_i), $sformatf(
                "locked CODE_MIN_I took a write, reads %0d", status));
    reg_read(REG_ERROR, status);
    expect_true(status[ERROR_LOCKED_WRITE_BIT], "ERROR.LOCKED_WRITE not set");
    reg_write(REG_ERROR, 1 << ERROR_LOCKED_WRITE_BIT);
    cfg.enable = '0;
    reg_write(REG_CTRL, ctrl_word());
    cycles(DRAIN_CYCLES);

    // Idle clear for the closing counter check
    reg_write(REG_COMMAND, 1 << COMMAND_CNT_CLEAR_BIT);
    reg_write(REG_STARVE_LIMIT, RESET_STARVE_LIMIT);
    scoreboard_clear();
  endtask

  // ---------------------------------------------------------------------------
  // 16-pair windows after a longer window, reduced build
  // ---------------------------------------------------------------------------
  // PWR_MIN above every window's mean power rejects every window, so no
  // accepted window can wait behind a running solve and the hold bound of
  // the product builds applies to the drain.
  localparam int TAIL_SHORT_WINDOWS = 24;
  localparam int TAIL_HOLD_LIMIT    = 50_000;

  task automatic tail_short_round(input int first_log2, input int guard);
    int unsigned entries;
    longint      stop;

    cfg.win_log2  = 5'(first_log2);
    cfg.guard_off = 8'(RESET_GUARD_OFF);
    write_config();

    // Short windows and the guard written while the first window is open
    set_tx(1'b1);
    cfg.win_log2  = 5'(LOG2N_MIN_SMALL);
    cfg.guard_off = 8'(guard);
    reg_write(REG_WIN_LOG2, cfg.win_log2);
    reg_write(REG_GUARD_OFF, cfg.guard_off);
    wait_verdicts(TAIL_SHORT_WINDOWS, (longint'(1) << first_log2) + 200 * TAIL_SHORT_WINDOWS);

    // HOLD within the bound after tx_en falls
    entries = nsd_loop_pkg::loop_hold_entries;
    set_tx(1'b0);
    stop = cycle + TAIL_HOLD_LIMIT;
    while (nsd_loop_pkg::loop_hold_entries == entries && cycle < stop) @(posedge clk);
    if (nsd_loop_pkg::loop_hold_entries == entries) begin
      fail($sformatf(
           "first window of %0d pairs, guard_off %0d: no HOLD within %0d cycles of TX-off",
           1 << first_log2, guard, TAIL_HOLD_LIMIT));
      return;
    end
    $display({"%s: first window of %0d pairs, guard_off %0d: %0d verdicts, ",
              "HOLD after %0d cycles, bound %0d"},
             test_name, 1 << first_log2, guard, obs_verdicts, nsd_loop_pkg::loop_hold_worst,
             nsd_loop_pkg::loop_hold_bound);
    expect_true(nsd_loop_pkg::loop_hold_worst <= nsd_loop_pkg::loop_hold_bound, $sformatf(
                "first window of %0d pairs, guard_off %0d: HOLD %0d cycles after TX-off, bound %0d",
                1 << first_log2, guard, nsd_loop_pkg::loop_hold_worst,
                nsd_loop_pkg::loop_hold_bound));
    cycles(DRAIN_CYCLES);
  endtask

  task automatic test_tail_short();
    if (LOG2N_LOW != LOG2N_MIN_SMALL) begin
      fail("the test needs the reduced build");
      return;
    end
    cfg.pwr_min = '1;
    tail_short_round(LOG2N_MIN, 0);
    tail_short_round(8, 1);
    expect_true(obs_accepts == 0, $sformatf("%0d windows accepted", obs_accepts));
  endtask

  // ---------------------------------------------------------------------------
  // SKEW_AVG_LOG2 lowered during a skew search, Nisida-DPD-1
  // ---------------------------------------------------------------------------
  // The model below follows the Skew Search Specification for element 0 from
  // the unit's own inputs: it takes the same results, keeps the sums and
  // makes each decision from the configuration of its cycle.
  localparam int SKEW_POINTS = 3;
  localparam int SKEW_CENTRE = 0;
  localparam int SKEW_LOWER  = 1;
  localparam int SKEW_UPPER  = 2;

  result_t          skew_result;
  logic [SEQ_W-1:0] skew_next_seq;
  logic             skew_blank_start;
  logic             skew_settled;

  if (ELEMENTS == 1) begin : g_skew_dpd1
    assign skew_result      = g_dpd1.u_dut.u_core.solver_result;
    assign skew_next_seq    = g_dpd1.u_dut.u_core.fe_status.next_seq;
    assign skew_blank_start = g_dpd1.u_dut.u_core.seq_fe_blank_start;
    assign skew_settled     = g_dpd1.u_dut.u_core.seq_ctrl_obs_settled;
  end else begin : g_skew_dpd4
    assign skew_result      = '0;
    assign skew_next_seq    = '0;
    assign skew_blank_start = 1'b0;
    assign skew_settled     = 1'b0;
  end

  bit               skew_model_on;
  bit               skew_active;
  int               skew_c;
  bit               skew_have    [SKEW_POINTS];
  longint           skew_sum     [SKEW_POINTS];
  int               skew_count;
  int               skew_steps;
  logic [SEQ_W-1:0] skew_base_seq;
  bit               skew_seq_check;
  int               skew_taken   [SKEW_POINTS];
  int               skew_path    [$];
  int               skew_seen    [$];
  int               skew_misses;
  int               skew_decisions;

  function automatic bit skew_exists(input int point);
    if (point == SKEW_LOWER) return skew_c > 0;
    if (point == SKEW_UPPER) return skew_c < 63;
    return 1'b1;
  endfunction

  // Point under measurement, or -1 once every existing point is complete
  function automatic int skew_measured();
    for (int point = 0; point < SKEW_POINTS; point++) begin
      if (skew_exists(point) && !skew_have[point]) return point;
    end
    return -1;
  endfunction

  function automatic int skew_code(input int point);
    if (point == SKEW_LOWER) return skew_c - 1;
    if (point == SKEW_UPPER) return skew_c + 1;
    return skew_c;
  endfunction

  function automatic void skew_model_start(input int start);
    skew_active = core_cfg.skew_budget != 0;
    skew_c      = start;
    foreach (skew_have[point]) begin
      skew_have[point]  = 1'b0;
      skew_sum[point]   = 0;
      skew_taken[point] = 0;
    end
    skew_count     = 0;
    skew_steps     = 0;
    skew_misses    = 0;
    skew_decisions = 0;
    skew_path.delete();
    skew_path.push_back(start);
    skew_seen.delete();
    skew_seen.push_back(int'(obs_skew));
  endfunction

  function automatic void skew_decide();
    int     shift  = int'(core_cfg.skew_avg_log2);
    longint margin = longint'(core_cfg.skew_margin);
    longint centre = skew_sum[SKEW_CENTRE] >> shift;
    longint lower  = skew_sum[SKEW_LOWER] >> shift;
    longint upper  = skew_sum[SKEW_UPPER] >> shift;
    bit     lower_wins = skew_exists(SKEW_LOWER) && lower > centre + margin;
    bit     upper_wins = skew_exists(SKEW_UPPER) && upper > centre + margin;

    $display({"%s: decision at %0d, a = %0d, A = %0d %0d %0d ",
              "from sums %0d %0d %0d of %0d %0d %0d results"},
             test_name, skew_c, shift, lower, centre, upper, skew_sum[SKEW_LOWER],
             skew_sum[SKEW_CENTRE], skew_sum[SKEW_UPPER], skew_taken[SKEW_LOWER],
             skew_taken[SKEW_CENTRE], skew_taken[SKEW_UPPER]);
    skew_decisions++;
    if (!lower_wins && !upper_wins) begin
      skew_active = 1'b0;
      return;
    end
    if (upper_wins && (!lower_wins || upper > lower)) begin
      skew_sum[SKEW_LOWER]    = skew_sum[SKEW_CENTRE];
      skew_have[SKEW_LOWER]   = skew_have[SKEW_CENTRE];
      skew_taken[SKEW_LOWER]  = skew_taken[SKEW_CENTRE];
      skew_sum[SKEW_CENTRE]   = skew_sum[SKEW_UPPER];
      skew_have[SKEW_CENTRE]  = skew_have[SKEW_UPPER];
      skew_taken[SKEW_CENTRE] = skew_taken[SKEW_UPPER];
      skew_c++;
      skew_sum[SKEW_UPPER]    = 0;
      skew_have[SKEW_UPPER]   = 1'b0;
      skew_taken[SKEW_UPPER]  = 0;
    end else begin
      skew_sum[SKEW_UPPER]    = skew_sum[SKEW_CENTRE];
      skew_have[SKEW_UPPER]   = skew_have[SKEW_CENTRE];
      skew_taken[SKEW_UPPER]  = skew_taken[SKEW_CENTRE];
      skew_sum[SKEW_CENTRE]   = skew_sum[SKEW_LOWER];
      skew_have[SKEW_CENTRE]  = skew_have[SKEW_LOWER];
      skew_taken[SKEW_CENTRE] = skew_taken[SKEW_LOWER];
      skew_c--;
      skew_sum[SKEW_LOWER]    = 0;
      skew_have[SKEW_LOWER]   = 1'b0;
      skew_taken[SKEW_LOWER]  = 0;
    end
    skew_steps++;
    if (skew_steps == int'(core_cfg.skew_budget)) skew_active = 1'b0;
  endfunction

  // Each clock edge closes cycle t: the decision or the result of cycle t
  // uses the state of cycle t, and the freshness state is updated last
  always @(posedge clk) begin
    if (skew_model_on) begin
      int point;
      int code;

      point = skew_measured();
      if (skew_active && point < 0) begin
        skew_decide();
      end else if (skew_active && skew_result.valid && !skew_result.jacobian &&
                   skew_result.status inside {RES_OK, RES_RESIDUAL, RES_BLOCK_STEP} &&
                   skew_result.tag.elem == 0 && skew_settled &&
                   !(skew_seq_check && SEQ_W'(skew_result.tag.seq - skew_base_seq) >= 128)) begin
        code = skew_code(point);
        if (int'(obs_skew) != code) begin
          if (skew_misses < 10)
            $error("%s: result %0d taken at obs_skew %0d, the search measures %0d", test_name,
                   skew_result.tag.seq, obs_skew, code);
          skew_misses++;
        end
        skew_sum[point] += longint'(skew_result.rho2);
        skew_taken[point]++;
        if (skew_count >= (1 << core_cfg.skew_avg_log2) - 1) begin
          skew_have[point] = 1'b1;
          skew_count       = 0;
        end else begin
          skew_count++;
        end
      end
      point = skew_measured();
      code  = skew_active && point >= 0 ? skew_code(point) : skew_c;
      if (code != skew_path[$]) skew_path.push_back(code);
      if (int'(obs_skew) != skew_seen[$]) skew_seen.push_back(int'(obs_skew));
    end

    if (skew_blank_start) begin
      skew_base_seq  = skew_next_seq;
      skew_seq_check = 1'b1;
    end else if (SEQ_W'(skew_next_seq - skew_base_seq) >= 127) begin
      skew_seq_check = 1'b0;
    end
  end

  task automatic test_skew_avg_lower(input int start, input int best, input real step,
                                     input int lower_after);
    longint      stop;
    int unsigned value;

    if (ELEMENTS != 1) begin
      fail("the test needs Nisida-DPD-1");
      return;
    end
    void'(nsd_plant_set("skew_best", real'(best)));
    void'(nsd_plant_set("skew_step", step));
    cfg.skew_en       = 1'b1;
    cfg.skew_start[0] = SKEW_W'(start);
    cfg.skew_avg_log2 = 3'd3;
    cfg.skew_margin   = '0;
    write_config();
    set_tx(1'b1);
    cfg.enable = 1;
    reg_write(REG_CTRL, ctrl_word());
    stop = cycle + 200 * window_cycles();
    while (nsd_loop_pkg::loop_mode[0] != int'(MODE_SKEW) && cycle < stop) @(posedge clk);
    skew_model_start(start);
    skew_model_on = 1'b1;

    // Lowered by two once the centre and the lower point are complete and
    // the upper point lacks one result
    while (!(skew_have[SKEW_CENTRE] && skew_have[SKEW_LOWER] &&
             skew_taken[SKEW_UPPER] >= lower_after) && skew_active && cycle < stop)
      @(posedge clk);
    expect_true(skew_c == start && skew_taken[SKEW_UPPER] == lower_after, $sformatf(
                "search did not reach %0d results at %0d before the write", lower_after,
                start + 1));
    cfg.skew_avg_log2 = 3'd1;
    reg_write(REG_SKEW_AVG_LOG2, cfg.skew_avg_log2);

    // obs_skew path and end of the search
    while (nsd_loop_pkg::loop_mode[0] == int'(MODE_SKEW) && cycle < stop) @(posedge clk);
    cycles(4);
    skew_model_on = 1'b0;
    reg_read(elem_addr(0, ELEM_SKEW_CODE_OFFSET), value);
    $display("%s: obs_skew path %p, model path %p, end code %0d, model %0d after %0d decisions",
             test_name, skew_seen, skew_path, value, skew_c, skew_decisions);
    expect_true(skew_seen == skew_path, $sformatf("obs_skew path %p, expected %p", skew_seen,
                                                  skew_path));
    expect_true(int'(value) == skew_c, $sformatf("search ended at %0d, expected %0d", value,
                                                 skew_c));
    expect_true(skew_misses == 0, $sformatf("%0d results taken at another code", skew_misses));
    expect_true(nsd_loop_pkg::loop_mode[0] != int'(MODE_SKEW), "search not ended");
    expect_true(!skew_active, "the search ended before the specification ends it");
  endtask

  // ---------------------------------------------------------------------------
  // Tests by name
  // ---------------------------------------------------------------------------
  task automatic run_cover_test(input string name, output bit known);
    known = 1'b1;
    if (!$value$plusargs("repo=%s", loop_repo)) loop_repo = repo_root(`__FILE__);
    nsd_loop_pkg::loop_clear();
    case (name)
      "ident_txoff_solve":         test_ident_txoff(1'b0);
      "ident_txoff_job":           test_ident_txoff(1'b1);
      "ident_centre_unobserved":   test_centre_unobserved();
      "track_all_4k":              test_track_all(12, 8);
      "wd_wrong_sign_max":         test_wrong_sign_bound(1'b1, 4, 6);
      "wd_wrong_sign_min":         test_wrong_sign_bound(1'b0, 4, 6);
      "wd_wrong_sign_max_delta8":  test_wrong_sign_bound(1'b1, 3, 4);
      "solve_out_of_range":        test_out_of_range(8);
      "regs_coincide":             test_regs_coincide(400);
      "tail_short":                test_tail_short();
      "skew_avg_lower":            test_skew_avg_lower(30, 36, 0.125, 7);
      default:                     known = 1'b0;
    endcase
  endtask
