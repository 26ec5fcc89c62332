// =============================================================================
// nsd_tests_cover2.svh
// Directed tests of cover points and revised logic
// =============================================================================

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam real COVER2_STIM_RMS     = 0.2512;  // -12 dBFS of the generated stream
  localparam int  COVER2_PHI_MAX      = 15;
  localparam int  COVER2_TONE_PAIRS   = 4096;
  localparam real COVER2_TONE_LEVEL   = 0.625;  // 2.5 times the stimulus rms
  localparam int  COVER2_DC_LOG2N     = 11;
  localparam real COVER2_DC_COUNTS    = 60.0;
  localparam int  COVER2_DC_PAIRS     = 256;
  localparam int  COVER2_PHASE_DROPS  = 400;
  localparam int  COVER2_DROP_SPACING = 300;
  localparam int  COVER2_BOUND_I      = 140;
  localparam int  COVER2_START        = 128;
  localparam int  COVER2_CODE_ONE     = 1 << CODE_FRAC;
  localparam int  COVER2_FLOOR_F_LOW  = 'h2000;  // 2 codes
  localparam int  COVER2_FLOOR_F_MAX  = 'hFFFF;  // 16 codes
  localparam int  COVER2_SHORT_LOG2N  = 12;
  localparam int  COVER2_GAP_SHORT    = 24;
  localparam int  COVER2_GAP_LONG     = 40;
  localparam real COVER2_TONE_SHORT   = 0.25;
  localparam int  COVER2_TONE_SPAN    = 700;
  localparam int  COVER2_TONE_LEAD    = 32;
  localparam int  COVER2_LEVEL_PAIRS  = 128;
  localparam real COVER2_LEVEL_GAIN   = 0.3;
  localparam int  COVER2_CLIP_PAIRS   = 8;
  localparam real COVER2_CLIP_OFFSET  = 1000.0;
  localparam int  COVER2_GAP_BLOCK    = 160;
  localparam int  COVER2_CLIP_LEAD    = 5;  // two pairs plus the capture delay
  localparam int  COVER2_CLIP_SPAN    = 12;
  localparam real COVER2_WEAK_RMS     = 0.05;
  localparam real COVER2_STRONG_RMS   = 0.2;
  localparam real COVER2_QUIET_RMS    = 0.005;
  localparam real COVER2_LOUD_RMS     = 0.36;
  localparam real COVER2_LOUDER_RMS   = 0.5;
  localparam int  COVER2_TX_GAP       = 2000;
  localparam int  COVER2_ADAPT_LIMIT  = 3;
  localparam int  COVER2_JAC_TAU      = 'h4000;  // 1/4
  localparam int  COVER2_RUN_LOG2N    = 14;
  localparam int  COVER2_GAP_RUN_MAX  = 1023;
  localparam int  COVER2_STATUS_GAPS  = 3;

  // ---------------------------------------------------------------------------
  // Core signals watched by the tests
  // ---------------------------------------------------------------------------
  sample_bus_t cover2_fe_bus;
  tail_event_t cover2_fe_tail;
  verdict_t    cover2_verdict;
  corr_close_t cover2_close;
  logic        cover2_release;
  logic        cover2_snap_valid;
  ctrl_event_t cover2_event;

  if (ELEMENTS == 4) begin : g_cover2_dpd4
    assign cover2_fe_bus     = g_dpd4.u_dut.u_core.fe_bus;
    assign cover2_fe_tail    = g_dpd4.u_dut.u_core.fe_tail;
    assign cover2_verdict    = g_dpd4.u_dut.u_core.qual_verdict;
    assign cover2_close      = g_dpd4.u_dut.u_core.corr_close;
    assign cover2_release    = g_dpd4.u_dut.u_core.solver_corr_release;
    assign cover2_snap_valid = g_dpd4.u_dut.u_core.corr_snap_valid;
    assign cover2_event      = g_dpd4.u_dut.u_core.ctrl_event;
  end else begin : g_cover2_dpd1
    assign cover2_fe_bus     = g_dpd1.u_dut.u_core.fe_bus;
    assign cover2_fe_tail    = g_dpd1.u_dut.u_core.fe_tail;
    assign cover2_verdict    = g_dpd1.u_dut.u_core.qual_verdict;
    assign cover2_close      = g_dpd1.u_dut.u_core.corr_close;
    assign cover2_release    = g_dpd1.u_dut.u_core.solver_corr_release;
    assign cover2_snap_valid = g_dpd1.u_dut.u_core.corr_snap_valid;
    assign cover2_event      = g_dpd1.u_dut.u_core.ctrl_event;
  end

  // ---------------------------------------------------------------------------
  // Window records and event counts
  // ---------------------------------------------------------------------------
  typedef struct {
    bit          seen;
    win_tag_t    tag;
    bit          accept;
    cause_e      cause;
    cause_mask_t mask;
  } cover2_verdict_t;

  cover2_verdict_t cover2_verdicts[256];
  int              cover2_order[$];

  // Scale block and scale entry of every window, from fe_bus
  typedef struct {
    bit     done;
    int     log2n;
    longint block_sum;
    int     phi_shift;
    int     margin;
  } cover2_scale_t;

  localparam int COVER2_SCALE_LOG2  = phi_block_log2(LOG2N_LOW);
  localparam int COVER2_SCALE_PAIRS = 1 << COVER2_SCALE_LOG2;

  cover2_scale_t   cover2_scales[256];
  int              cover2_scale_last[ELEMENTS];
  int              cover2_entry;
  int unsigned     cover2_open_after_service;
  int unsigned     cover2_tail_at_close;
  int unsigned     cover2_capture_at_release;
  int unsigned     cover2_close_with_release;
  int unsigned     cover2_first_clipped;
  int unsigned     cover2_load_cycles;
  int unsigned     cover2_stale;
  int              cover2_last_open;
  logic            cover2_service_before;
  logic            cover2_snap_before;

  function automatic void cover2_clear();
    foreach (cover2_verdicts[seq]) cover2_verdicts[seq] = '{cause: cause_e'(0), default: 0};
    cover2_order.delete();
    cover2_open_after_service = 0;
    cover2_tail_at_close      = 0;
    cover2_capture_at_release = 0;
    cover2_close_with_release = 0;
    cover2_first_clipped      = 0;
    cover2_load_cycles        = 0;
    cover2_stale              = 0;
    cover2_last_open          = -1;
    foreach (cover2_scales[seq]) cover2_scales[seq] = '{default: 0};
  endfunction

  always @(posedge clk) begin
    if (core_rst_n_sync === 1'b1) begin
      if (cover2_verdict.valid === 1'b1) begin
        automatic int seq = int'(cover2_verdict.tag.seq);
        cover2_verdicts[seq] = '{seen: 1'b1, tag: cover2_verdict.tag,
                                 accept: cover2_verdict.accept, cause: cover2_verdict.cause,
                                 mask: cover2_verdict.cause_mask};
        cover2_order.push_back(seq);
      end
      if (cover2_service_before === 1'b1 && cover2_fe_bus.first === 1'b1)
        cover2_open_after_service++;
      if (cover2_fe_tail.valid === 1'b1 && cover2_fe_bus.last === 1'b1) cover2_tail_at_close++;
      if (cover2_close.valid === 1'b1 && !cover2_close.overrun && cover2_snap_before === 1'b1)
        cover2_capture_at_release++;
      if (cover2_close.valid === 1'b1 && cover2_release === 1'b1) cover2_close_with_release++;
      if (cover2_fe_bus.first === 1'b1 && cover2_fe_bus.clip === 1'b1) cover2_first_clipped++;
      if (cover2_fe_bus.first === 1'b1) cover2_last_open = int'(cover2_fe_bus.tag.seq);
      if (cover2_fe_bus.pair === 1'b1 || cover2_fe_bus.abort === 1'b1) begin
        automatic int seq = int'(cover2_fe_bus.tag.seq);
        if (cover2_fe_bus.first === 1'b1) begin
          cover2_entry        = 0;
          cover2_scales[seq]  = '{default: 0};
          cover2_scales[seq].log2n = int'(cover2_fe_bus.tag.log2n);
        end
        if (cover2_entry < COVER2_SCALE_PAIRS && cover2_fe_bus.pair === 1'b1)
          cover2_scales[seq].block_sum += longint'(cover2_fe_bus.x_pow);
        if (cover2_entry == COVER2_SCALE_PAIRS) begin
          cover2_scales[seq].done      = 1'b1;
          cover2_scales[seq].phi_shift = int'(cover2_fe_bus.tag.phi_shift);
          cover2_scales[seq].margin    = int'(cover2_fe_bus.phi_margin);
          cover2_scale_last[int'(cover2_fe_bus.tag.elem)] = cover2_scales[seq].phi_shift;
        end
        if (cover2_fe_bus.pair === 1'b1) cover2_entry++;
      end
      if (|dac_load === 1'b1) cover2_load_cycles++;
      if (cover2_event.stale === 1'b1) cover2_stale++;
      cover2_service_before = cover2_fe_bus.service && !cover2_fe_bus.pair;
      cover2_snap_before    = cover2_snap_valid;
    end else begin
      cover2_service_before = 1'b0;
      cover2_snap_before    = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  task automatic cover2_wait_seq(input int seq, input longint limit);
    longint stop = cycle + limit;
    while (!cover2_verdicts[seq&8'hFF].seen && cycle < stop) @(posedge clk);
    if (!cover2_verdicts[seq&8'hFF].seen)
      fail($sformatf("no verdict of window %0d within %0d cycles", seq, limit));
  endtask

  function automatic void cover2_report(input int seq);
    cover2_verdict_t record = cover2_verdicts[seq&8'hFF];
    $display("%s: window %0d, L %0d, p %0d, %s, mask 0x%05h", test_name, seq, record.tag.log2n,
             record.tag.phi_shift, cause_name(int'(record.cause)), record.mask);
  endfunction

  function automatic void cover2_expect_alone(input int seq, input cause_e cause);
    cover2_verdict_t record = cover2_verdicts[seq&8'hFF];
    expect_true(record.seen && record.cause == cause && record.mask == cause_mask_t'(1) << cause,
                $sformatf("window %0d ended with %s, mask 0x%05h, expected %s alone", seq,
                          cause_name(int'(record.cause)), record.mask, cause.name()));
  endfunction

  // Unclamped scale q of a window's scale block
  localparam int COVER2_PEAK_TO_MEAN[17] = '{0, 0, 0, 0, 28, 33, 36, 40, 42, 45, 47, 49, 51, 53,
                                             54, 56, 57};

  function automatic int cover2_scale_q(input int seq);
    cover2_scale_t record = cover2_scales[seq&8'hFF];
    int     exponent;
    longint mantissa;
    int     level = 0;
    int     numerator;

    if (record.block_sum > 0) begin
      exponent = $clog2(record.block_sum + 1) - 1;
      mantissa = exponent <= 4 ? record.block_sum << (4 - exponent) :
                                 record.block_sum >> (exponent - 4);
      level = 16 * exponent + int'(mantissa) - 16;
    end
    numerator = 832 - 3 * (level - 16 * COVER2_SCALE_LOG2 + COVER2_PEAK_TO_MEAN[record.log2n]);
    return numerator >= 0 ? numerator / 32 : -((-numerator + 31) / 32);
  endfunction

  // fe_bus and the verdict carry the p and m of the window's own scale block
  function automatic void cover2_expect_own_scale(input int seq);
    cover2_scale_t   record = cover2_scales[seq&8'hFF];
    cover2_verdict_t verdict = cover2_verdicts[seq&8'hFF];
    int q = cover2_scale_q(seq);
    int p = q < 0 ? 0 : (q > COVER2_PHI_MAX ? COVER2_PHI_MAX : q);
    int m = q > 0 ? 0 : (q < -2 ? 2 : -q);
    expect_true(record.done && record.phi_shift == p && record.margin == m &&
                int'(verdict.tag.phi_shift) == p, $sformatf(
                "window %0d has p %0d, m %0d on fe_bus and p %0d at its verdict, its scale block gives q %0d",
                seq, record.phi_shift, record.margin, verdict.tag.phi_shift, q));
  endfunction

  task automatic cover2_expect_counter(input cause_e cause);
    int unsigned value;
    reg_read(reg_cause_counter(int'(cause)), value);
    $display("%s: CNT_CAUSE(%s) reads %0d", test_name, cause.name(), value);
    expect_true(value != 0 && value == obs_cause_count[cause], $sformatf(
                "CNT_CAUSE(%s) reads %0d, %0d verdicts", cause.name(), value,
                obs_cause_count[cause]));
  endtask

  // Fields of the last verdict, read under TLM_HOLD so that they belong together
  task automatic cover2_read_verdict(output int unsigned verdict, output int unsigned verdict_seq,
                                     output int unsigned mask_high);
    cfg.tlm_hold = 1'b1;
    reg_write(REG_CTRL, ctrl_word());
    reg_read(REG_VERDICT, verdict);
    reg_read(REG_VERDICT_SEQ, verdict_seq);
    reg_read(REG_CAUSE_MASK_HI, mask_high);
    cfg.tlm_hold = 1'b0;
    reg_write(REG_CTRL, ctrl_word());
  endtask

  // Observation tests run with the engine disabled, one element observed
  task automatic cover2_observe();
    write_config();
    set_tx(1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Controller helpers
  // ---------------------------------------------------------------------------
  // Identification from two windows per point, so that a trip and the
  // identification after it fit in a short run. The one-window watchdog test
  // is off unless a test turns it on, because a plant step would trip it
  // before the test under study.
  function automatic void cover2_loop_cfg(input int filter_log2);
    loop_cfg(10);
    cfg.ident_avg_log2 = 3'd1;
    cfg.conv_filt_log2 = 3'(filter_log2);
    cfg.wd_floor       = '1;
    loop_strobe_on     = 1'b1;
    nsd_loop_pkg::loop_update_log_on = 1'b1;
  endfunction

  // Element 0 alone is enabled, so that the receiver stays on it in both
  // builds
  task automatic cover2_start();
    write_config();
    cfg.enable = 1;
    reg_write(REG_CTRL, ctrl_word());
    set_tx(1'b1);
  endtask

  // b3 is moved until the plant's least-squares optimum of element 0 lands on
  // the target codes
  function automatic void cover2_place(input real target_i, input real target_q);
    for (int pass = 0; pass < 8; pass++) begin
      void'(nsd_plant_set_elem(0, "b3_re", nsd_plant_get(0, "b3_re") +
                               (nsd_plant_get(0, "lsq_opt_i") - target_i) * LOOP_A3_LSB));
      void'(nsd_plant_set_elem(0, "b3_im", nsd_plant_get(0, "b3_im") +
                               (nsd_plant_get(0, "lsq_opt_q") - target_q) * LOOP_A3_LSB));
    end
  endfunction

  // Signed fields are taken from their own width
  task automatic cover2_read_elem(input int offset, output int value, input int width = 32);
    int unsigned word;
    reg_read(elem_addr(0, offset), word);
    value = int'(word << (32 - width)) >>> (32 - width);
  endtask

  // Codes committed by the last tripping update of element 0
  function automatic void cover2_trip_codes(output int code_i, output int code_q);
    code_i = -1;
    code_q = -1;
    foreach (nsd_loop_pkg::loop_update_log[index]) begin
      nsd_loop_pkg::loop_update_t item = nsd_loop_pkg::loop_update_log[index];
      if (item.elem != 0 || !(item.events[9] || item.events[10])) continue;
      code_i = item.code_after[0];
      code_q = item.code_after[1];
    end
  endfunction

  task automatic cover2_wait_updates(input int count, input longint limit);
    int unsigned target = nsd_loop_pkg::loop_updates + count;
    longint      stop = cycle + limit;
    while (nsd_loop_pkg::loop_updates < target && cover2_trips() == 0 && cycle < stop)
      @(posedge clk);
  endtask

  task automatic cover2_wait_trip(input int trips, input longint limit);
    longint stop = cycle + limit;
    while (cover2_trips() < trips && cycle < stop) @(posedge clk);
    if (cover2_trips() < trips) fail($sformatf("no trip %0d within %0d cycles", trips, limit));
    cycles(4);
  endtask

  task automatic cover2_wait_save(input longint limit);
    longint stop = cycle + limit;
    while (nsd_loop_pkg::loop_saves[0] == 0 && cycle < stop) @(posedge clk);
    if (nsd_loop_pkg::loop_saves[0] == 0) fail($sformatf("no save within %0d cycles", limit));
    cycles(4);
  endtask

  function automatic int cover2_trips();
    return int'(nsd_loop_pkg::loop_rollbacks[0] + nsd_loop_pkg::loop_parks[0]);
  endfunction

  task automatic cover2_expect_trip_cause(input trip_cause_e cause);
    int value;
    cover2_read_elem(ELEM_TRIP_CAUSE_OFFSET, value);
    $display("%s: TRIP_CAUSE reads %0d, last trip cause %0d, trips by cause %0d %0d %0d %0d",
             test_name, value, nsd_loop_pkg::loop_last_trip_cause[0],
             nsd_loop_pkg::loop_trip_causes[0][1], nsd_loop_pkg::loop_trip_causes[0][2],
             nsd_loop_pkg::loop_trip_causes[0][3], nsd_loop_pkg::loop_trip_causes[0][4]);
    expect_true(value == int'(cause), $sformatf("TRIP_CAUSE reads %0d, expected %s", value,
                                                cause.name()));
  endtask

  // ---------------------------------------------------------------------------
  // Phi scale at both clamps
  // ---------------------------------------------------------------------------
  // At 0.005 of full scale rms the scale block asks for p above 15, so every
  // window, the first included, takes p = 15. Such a window never sets
  // phi_low, so it is not refused by PHI_SCALE. After a gap in tx_en x rises
  // to 0.36 and then 0.5 of full scale rms, where q falls below 0, so the
  // windows take p = 0 with a margin of 1 or 2. The power, gap and occupancy
  // limits are off so that the windows reach the solver.
  localparam int COVER2_LOUD_WINDOWS = 4;

  task automatic cover2_phi_level(input real rms_fs, input int windows);
    set_tx(1'b0);
    cycles(COVER2_TX_GAP);
    void'(nsd_plant_set("x_gain", rms_fs / COVER2_STIM_RMS));
    set_tx(1'b1);
    wait_verdicts(windows, longint'(windows + 2) * (window_cycles() + 200) + 20_000);
  endtask

  task automatic test_cover2_phi_clamp(input int windows);
    int          first;
    int          closed;
    int          clamped;
    int          margins[3];
    int unsigned verdict;
    int unsigned verdict_seq;
    int unsigned mask_high;
    int unsigned stored;

    void'(nsd_plant_set("x_gain", COVER2_QUIET_RMS / COVER2_STIM_RMS));
    cfg.pwr_min   = '0;
    cfg.occ_min   = '0;
    cfg.gap_floor = '0;
    cfg.gap_run   = '0;
    cover2_clear();
    cover2_observe();
    wait_verdicts(windows, longint'(windows + 2) * (window_cycles() + 200) + 20_000);

    // Upper clamp
    closed  = 0;
    clamped = 0;
    foreach (cover2_order[index]) begin
      cover2_verdict_t record = cover2_verdicts[cover2_order[index]];
      cover2_report(int'(record.tag.seq));
      if (record.cause == CAUSE_ABORT) continue;
      closed++;
      cover2_expect_own_scale(int'(record.tag.seq));
      if (int'(record.tag.phi_shift) == COVER2_PHI_MAX) clamped++;
      expect_true(int'(record.tag.phi_shift) == COVER2_PHI_MAX, $sformatf(
                  "window %0d has p %0d, expected the clamp %0d", record.tag.seq,
                  record.tag.phi_shift, COVER2_PHI_MAX));
      expect_true(!record.mask[CAUSE_PHI_SCALE] && !record.mask[CAUSE_PHI_SAT], $sformatf(
                  "window %0d at p 15 refused by the phi scale, mask 0x%05h", record.tag.seq,
                  record.mask));
    end
    expect_true(clamped >= windows - 1, $sformatf("only %0d windows at p 15", clamped));

    cover2_read_verdict(verdict, verdict_seq, mask_high);
    reg_read(elem_addr(0, ELEM_PHI_SHIFT_OFFSET), stored);
    $display("%s: %0d windows at p 15 of %0d closed, VERDICT_SEQ 0x%03h, PHI_SHIFT %0d", test_name,
             clamped, closed, verdict_seq, stored);
    expect_true(int'(verdict_seq >> VERDICT_SEQ_PHI_SHIFT_LSB) == COVER2_PHI_MAX, $sformatf(
                "VERDICT_SEQ reads p %0d", verdict_seq >> VERDICT_SEQ_PHI_SHIFT_LSB));
    expect_true(stored == COVER2_PHI_MAX, $sformatf("PHI_SHIFT(0) reads %0d", stored));

    // Lower clamp with a margin
    first = cover2_order.size();
    cover2_phi_level(COVER2_LOUD_RMS, COVER2_LOUD_WINDOWS);
    cover2_phi_level(COVER2_LOUDER_RMS, COVER2_LOUD_WINDOWS);
    margins = '{default: 0};
    for (int index = first; index < cover2_order.size(); index++) begin
      cover2_verdict_t record = cover2_verdicts[cover2_order[index]];
      cover2_scale_t   scale = cover2_scales[cover2_order[index]];
      if (record.cause == CAUSE_ABORT) continue;
      cover2_report(int'(record.tag.seq));
      $display("%s: window %0d, scale block q %0d, m %0d", test_name, record.tag.seq,
               cover2_scale_q(int'(record.tag.seq)), scale.margin);
      cover2_expect_own_scale(int'(record.tag.seq));
      margins[scale.margin]++;
      expect_true(int'(record.tag.phi_shift) == 0 && scale.margin != 0, $sformatf(
                  "loud window %0d has p %0d, m %0d, expected p 0 with a margin",
                  record.tag.seq, record.tag.phi_shift, scale.margin));
      expect_true(!record.mask[CAUSE_PHI_SCALE], $sformatf(
                  "loud window %0d refused by PHI_SCALE, mask 0x%05h", record.tag.seq,
                  record.mask));
    end
    cover2_read_verdict(verdict, verdict_seq, mask_high);
    reg_read(elem_addr(0, ELEM_PHI_SHIFT_OFFSET), stored);
    $display("%s: loud windows with m 1: %0d, with m 2: %0d, VERDICT_SEQ 0x%03h, PHI_SHIFT %0d",
             test_name, margins[1], margins[2], verdict_seq, stored);
    expect_true(margins[1] != 0 && margins[2] != 0, $sformatf(
                "loud windows with m 1: %0d, with m 2: %0d, expected both", margins[1],
                margins[2]));
    expect_true(int'(verdict_seq >> VERDICT_SEQ_PHI_SHIFT_LSB) == 0, $sformatf(
                "VERDICT_SEQ reads p %0d after the loud windows",
                verdict_seq >> VERDICT_SEQ_PHI_SHIFT_LSB));
    expect_true(stored == 0, $sformatf("PHI_SHIFT(0) reads %0d after the loud windows", stored));
  endtask

  // ---------------------------------------------------------------------------
  // Phi scale over TX gaps
  // ---------------------------------------------------------------------------
  // Bursts alternate between 0.05 and 0.2 of full scale rms, where p is about
  // 7 and 1. PHI_SHIFT(0) keeps the p of the last window that completed its
  // scale block through each gap of 2,000 cycles, HOLD included. The first
  // closed window after the gap takes the p of its own scale block, not the
  // one kept, and is accepted.
  task automatic test_cover2_phi_gap(input int gaps);
    longint n = window_cycles();
    int     stored;

    void'(nsd_plant_set("x_gain", COVER2_WEAK_RMS / COVER2_STIM_RMS));
    cfg.occ_min = '0;
    cover2_clear();
    cover2_observe();
    wait_verdicts(3, 4 * n + 20_000);

    for (int gap = 0; gap < gaps && !test_failed; gap++) begin
      real level = gap % 2 == 0 ? COVER2_STRONG_RMS : COVER2_WEAK_RMS;
      int  first;
      bit  found = 1'b0;

      set_tx(1'b0);
      cycles(COVER2_TX_GAP);
      cover2_read_elem(ELEM_PHI_SHIFT_OFFSET, stored);
      $display("%s: PHI_SHIFT(0) reads %0d in gap %0d, the last scale block gave %0d", test_name,
               stored, gap, cover2_scale_last[0]);
      expect_true(stored == cover2_scale_last[0], $sformatf(
                  "PHI_SHIFT(0) reads %0d in gap %0d, the last scale block gave p %0d", stored,
                  gap, cover2_scale_last[0]));
      void'(nsd_plant_set("x_gain", level / COVER2_STIM_RMS));
      first = cover2_order.size();
      set_tx(1'b1);
      wait_verdicts(2, 3 * n + 20_000);

      for (int index = first; index < cover2_order.size() && !found; index++) begin
        cover2_verdict_t record = cover2_verdicts[cover2_order[index]];
        if (record.cause == CAUSE_ABORT) continue;
        found = 1'b1;
        cover2_report(int'(record.tag.seq));
        cover2_expect_own_scale(int'(record.tag.seq));
        expect_true(int'(record.tag.phi_shift) != stored, $sformatf(
                    "first window after gap %0d at %0.2f FS rms has p %0d, the p kept in the gap",
                    gap, level, record.tag.phi_shift));
        expect_true(record.accept, $sformatf("first window after gap %0d at p %0d ended with %s",
                                             gap, record.tag.phi_shift,
                                             cause_name(int'(record.cause))));
      end
      expect_true(found, $sformatf("no closed window after gap %0d", gap));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tail guard of zero slots
  // ---------------------------------------------------------------------------
  // With guard_off = 0 the tail event of a window is issued in its close slot.
  // tx_en then falls right after a close, so the next window aborts and the
  // closed one is accepted, because no tail guard is left to reject it and
  // the look-ahead holds fewer than 16 pairs.
  task automatic test_cover2_guard_zero(input int bursts);
    int unsigned tail;

    cfg.guard_off = '0;
    cover2_clear();
    cover2_observe();
    wait_verdicts(2, 3 * window_cycles() + 20_000);

    for (int burst = 0; burst < bursts && !test_failed; burst++) begin
      int     seq;
      longint stop = cycle + 3 * window_cycles();

      while (cover2_fe_bus.last !== 1'b1 && cycle < stop) @(posedge clk);
      seq = int'(cover2_fe_bus.tag.seq);
      #1 tx_en = 1'b0;
      cover2_wait_seq(seq, 4000);
      cycles(400);
      cover2_report(seq);
      expect_true(cover2_verdicts[seq & 8'hFF].accept, $sformatf(
                  "window %0d closed before the burst ended was rejected with %s", seq,
                  cause_name(int'(cover2_verdicts[seq & 8'hFF].cause))));
      set_tx(1'b1);
      wait_verdicts(2, 3 * window_cycles() + 20_000);
    end

    reg_read(reg_cause_counter(int'(CAUSE_TAIL)), tail);
    $display("%s: %0d tail events at a close, CNT_CAUSE(TAIL) %0d", test_name,
             cover2_tail_at_close, tail);
    expect_true(cover2_tail_at_close >= bursts, "no tail event in the cycle of a close");
    expect_true(tail == 0, $sformatf("CNT_CAUSE(TAIL) reads %0d with guard_off 0", tail));
  endtask

  // ---------------------------------------------------------------------------
  // Windows of 32 pairs, reduced build
  // ---------------------------------------------------------------------------
  // Every verdict carries L = 5 in its tag and in VERDICT. The limits are
  // opened as for the other reduced-build tests, so that windows reach the
  // solver and some close while the snapshot is held.
  task automatic test_cover2_n32(input int windows);
    int unsigned verdict;
    int unsigned verdict_seq;
    int unsigned mask_high;
    int          wrong;

    if (LOG2N_LOW != LOG2N_MIN_SMALL) begin
      fail("the test needs the reduced build");
      return;
    end
    cfg.win_log2  = 5'd5;
    cfg.guard_off = 8'd4;
    cfg.occ_min   = '0;
    cfg.papr_min  = '0;
    cfg.papr_max  = '1;
    cfg.gain_tol  = '1;
    cfg.clip_frac = '1;
    cover2_clear();
    cover2_observe();
    wait_verdicts(windows, longint'(windows) * 400 + 4000);

    wrong = 0;
    foreach (cover2_order[index])
      if (int'(cover2_verdicts[cover2_order[index]].tag.log2n) != 5) wrong++;
    cover2_read_verdict(verdict, verdict_seq, mask_high);
    $display("%s: %0d verdicts, %0d accepted, %0d overruns, VERDICT 0x%04h", test_name,
             obs_verdicts, obs_accepts, obs_overruns, verdict);
    expect_true(wrong == 0, $sformatf("%0d verdicts without L = 5", wrong));
    expect_true(int'((verdict >> VERDICT_LOG2N_LSB) & ((1 << VERDICT_LOG2N_W) - 1)) == 5,
                $sformatf("VERDICT reads L %0d", verdict >> VERDICT_LOG2N_LSB));
    expect_true(obs_accepts != 0, "no window of 32 pairs accepted");
  endtask

  // ---------------------------------------------------------------------------
  // Snapshot release against the close, reduced build
  // ---------------------------------------------------------------------------
  // At N = 16 the solver keeps the snapshot longer than a window, and with
  // windows back to back the release falls at a fixed offset from the closes.
  // One-cycle drops of adc_valid at seeded random times move the closes
  // against the release, until a close meets the release in the cycle before
  // its report (captured, not an overrun) and in the cycle of its report.
  task automatic test_cover2_release_phase(input int drops);
    int made;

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
    cfg.level_tol = '0;
    cfg.block_tol = '1;
    cover2_clear();
    cover2_observe();
    wait_verdicts(20, 4000);

    made = 0;
    while (made < drops && (cover2_capture_at_release == 0 || cover2_close_with_release == 0)) begin
      cycles(int'(nsd_random_range(COVER2_DROP_SPACING, 16)));
      adc_valid <= 1'b0;
      @(posedge clk);
      adc_valid <= 1'b1;
      made++;
    end
    cycles(500);
    $display("%s: %0d drops, %0d captures at a release, %0d closes with a release, %0d verdicts, %0d overruns",
             test_name, made, cover2_capture_at_release, cover2_close_with_release, obs_verdicts,
             obs_overruns);
    expect_true(cover2_capture_at_release != 0, "no capture in the cycle after a release");
    expect_true(cover2_close_with_release != 0, "no close report in the cycle of a release");
    expect_true(obs_overruns != 0 && obs_snapshots != 0, "no mix of captures and overruns");
  endtask

  // ---------------------------------------------------------------------------
  // Ill-conditioned window at the top level
  // ---------------------------------------------------------------------------
  // A tone replaces x from the first pair of a window to past its close, so
  // phi is x times a constant and the Gram matrix is singular. The tone is
  // 2.5 times the rms of the block before the open, which keeps its peak phi
  // inside the two octaves of headroom and above the PHI_SCALE threshold. The
  // PAPR, crest and occupancy limits are off, because they refuse a tone
  // first.
  task automatic test_cover2_singular();
    framer_t     state;
    longint      n = window_cycles();
    longint      plant_at;
    int          seq;
    int          first;
    int unsigned info;
    int unsigned tlm_seq;
    int unsigned counter;
    bit          found;

    cfg.papr_min  = '0;
    cfg.crest_min = '0;
    cfg.occ_min   = '0;
    cover2_clear();
    cover2_observe();
    wait_verdicts(2, 4 * n + 20_000);

    wait_open_window(int'(n) - 300, int'(n) - 200, state, 4 * n);
    seq      = state.seq + 1;
    plant_at = plant_cycle() + longint'(int'(n) - state.count) - 3;
    first    = nsd_loop_pkg::loop_results.size();
    void'(nsd_plant_fault("const_env", 0, plant_at, COVER2_TONE_PAIRS, COVER2_TONE_LEVEL));
    cover2_wait_seq(seq, 3 * n + 20_000);
    cycles(1000);
    cover2_report(seq - 1);
    cover2_report(seq);

    // The qualifier passes the window and the solver finds it ill-conditioned
    expect_true(cover2_verdicts[seq & 8'hFF].accept, $sformatf(
                "tone window %0d rejected with %s", seq,
                cause_name(int'(cover2_verdicts[seq & 8'hFF].cause))));
    found = 1'b0;
    for (int i = first; i < nsd_loop_pkg::loop_results.size(); i++) begin
      if (nsd_loop_pkg::loop_results[i].seq != (seq & 8'hFF)) continue;
      found = 1'b1;
      expect_true(nsd_loop_pkg::loop_results[i].status == int'(RES_SINGULAR), $sformatf(
                  "tone window %0d solved with status %0d", seq,
                  nsd_loop_pkg::loop_results[i].status));
    end
    expect_true(found, $sformatf("no solver result of tone window %0d", seq));

    // Telemetry and the status counter
    reg_read(REG_TLM_INFO, info);
    reg_read(REG_TLM_SEQ, tlm_seq);
    reg_read(REG_CNT_STATUS_BASE + reg_addr_t'(2 * int'(RES_SINGULAR)), counter);
    $display("%s: TLM_INFO 0x%04h, TLM_SEQ %0d, CNT_STATUS(SINGULAR) %0d", test_name, info,
             tlm_seq, counter);
    expect_true(counter != 0, "CNT_STATUS(SINGULAR) reads 0");
    if (int'(tlm_seq) == (seq & 8'hFF))
      expect_true(int'(info & ((1 << TLM_STATUS_W) - 1)) == int'(RES_SINGULAR), $sformatf(
                  "TLM_INFO reads status %0d for the tone window", info & 7));
  endtask

  // ---------------------------------------------------------------------------
  // DC sum of one segment at an odd window exponent
  // ---------------------------------------------------------------------------
  // N = 2,048, so the segment limit D(8) takes the factor 181/128. An offset of
  // 60 counts on obs_i over 256 pairs puts about 15,000 into one segment sum,
  // above D(8) = 11,584 and below the window limit D(11) = 23,168. The other
  // short-fault tests are off, and the window is refused by DC alone.
  task automatic test_cover2_dc_odd();
    framer_t     state;
    longint      plant_at;
    longint      n;
    int          seq;
    int unsigned verdict;
    int unsigned verdict_seq;
    int unsigned mask_high;

    cfg.win_log2  = 5'(COVER2_DC_LOG2N);
    cfg.gap_run   = '0;
    cfg.crest_min = '0;
    cfg.level_tol = '0;
    n             = window_cycles();
    cover2_clear();
    cover2_observe();
    wait_verdicts(2, 4 * n + 20_000);

    wait_open_window(int'(n / 4), int'(n / 4) + 100, state, 4 * n);
    seq      = state.seq;
    plant_at = plant_cycle() + longint'(int'(n / 2) - state.count);
    void'(nsd_plant_fault("dc_jump", RAIL_OBS_I, plant_at, COVER2_DC_PAIRS, COVER2_DC_COUNTS));
    cover2_wait_seq(seq, 2 * n + 20_000);

    // Verdict registers while the faulty window is the last one judged
    cover2_read_verdict(verdict, verdict_seq, mask_high);
    cover2_wait_seq(seq + 1, 2 * n + 20_000);
    cover2_report(seq - 1);
    cover2_report(seq);
    cover2_report(seq + 1);
    cover2_expect_alone(seq, CAUSE_DC);
    expect_true(cover2_verdicts[(seq - 1) & 8'hFF].accept, "window before the offset rejected");
    expect_true(cover2_verdicts[(seq + 1) & 8'hFF].accept, "window after the offset rejected");
    $display("%s: VERDICT 0x%04h, VERDICT_SEQ 0x%03h, CAUSE_MASK_HI 0x%0h", test_name, verdict,
             verdict_seq, mask_high);
    if (int'(verdict_seq & 8'hFF) == (seq & 8'hFF)) begin
      expect_true(verdict_cause(verdict) == int'(CAUSE_DC), "VERDICT does not hold cause DC");
      expect_true(mask_high == 1 << (int'(CAUSE_DC) - CAUSE_MASK_LOW_W), $sformatf(
                  "CAUSE_MASK_HI reads 0x%0h", mask_high));
    end else begin
      fail($sformatf("VERDICT_SEQ reads %0d under hold, the faulty window is %0d",
                     verdict_seq & 8'hFF, seq & 8'hFF));
    end
    cover2_expect_counter(CAUSE_DC);
  endtask

  // ---------------------------------------------------------------------------
  // Short-fault tests at N = 4,096
  // ---------------------------------------------------------------------------
  // At L = 12 the run limit is gap_run * 2 = 32 pairs. A 24-pair gap in one
  // window passes, a 40-pair gap in the next fails GAP_RUN alone, and a tone
  // over 700 pairs of the third, from 32 pairs before its second segment,
  // covers that segment whatever the capture delay and fails CREST alone.
  // The block level test is off for these three windows, because a 40-pair
  // gap lowers its block by about its tolerance. It is then turned on, and x
  // lowered to 0.3 of its level over 128 pairs of a fourth window lowers one
  // whole block by about 220 units, past the 90 of L = 12, and fails
  // BLOCK_LEVEL alone.
  task automatic cover2_fault_at(input int pair, input string kind, input int length,
                                 input real value, output int seq);
    framer_t state;
    longint  n = window_cycles();
    longint  plant_at;

    wait_open_window(pair - 300, pair - 200, state, 4 * n);
    seq      = state.seq;
    plant_at = plant_cycle() + longint'(pair - state.count);
    void'(nsd_plant_fault(kind, 0, plant_at, length, value));
    cover2_wait_seq(seq, 2 * n + 20_000);
    cover2_report(seq);
  endtask

  task automatic test_cover2_short_4k();
    longint      n;
    int          seq[4];
    int unsigned mask;
    int unsigned mask_high;
    int unsigned verdict;
    int unsigned verdict_seq;

    cfg.win_log2  = 5'(COVER2_SHORT_LOG2N);
    cfg.level_tol = '0;
    n             = window_cycles();
    cover2_clear();
    cover2_observe();
    wait_verdicts(2, 4 * n + 20_000);

    cover2_fault_at(int'(n / 2), "gap", COVER2_GAP_SHORT, 0.0, seq[0]);
    cover2_fault_at(int'(n / 2), "gap", COVER2_GAP_LONG, 0.0, seq[1]);
    cover2_fault_at(int'(n / 4) - COVER2_TONE_LEAD, "const_env", COVER2_TONE_SPAN,
                    COVER2_TONE_SHORT, seq[2]);
    cover2_read_verdict(verdict, verdict_seq, mask_high);
    reg_read(REG_CAUSE_MASK, mask);

    // Block level test back on from the next window
    cfg.level_tol = 8'(RESET_LEVEL_TOL);
    reg_write(REG_LEVEL_TOL, cfg.level_tol);
    wait_verdicts(1, 2 * n + 20_000);
    cover2_fault_at(int'(n / 2), "idle", COVER2_LEVEL_PAIRS, COVER2_LEVEL_GAIN, seq[3]);

    expect_true(cover2_verdicts[seq[0]].accept, $sformatf(
                "window %0d with a %0d-pair gap rejected with %s", seq[0], COVER2_GAP_SHORT,
                cause_name(int'(cover2_verdicts[seq[0]].cause))));
    cover2_expect_alone(seq[1], CAUSE_GAP_RUN);
    cover2_expect_alone(seq[2], CAUSE_CREST);
    cover2_expect_alone(seq[3], CAUSE_BLOCK_LEVEL);
    $display("%s: VERDICT_SEQ 0x%03h, CAUSE_MASK 0x%04h, CAUSE_MASK_HI 0x%0h", test_name,
             verdict_seq, mask, mask_high);
    if (int'(verdict_seq & 8'hFF) == (seq[2] & 8'hFF))
      expect_true(mask == 0 && mask_high == 1 << (int'(CAUSE_CREST) - CAUSE_MASK_LOW_W),
                  "CAUSE_MASK and CAUSE_MASK_HI do not show CREST alone");
    cover2_expect_counter(CAUSE_GAP_RUN);
    cover2_expect_counter(CAUSE_CREST);
    cover2_expect_counter(CAUSE_BLOCK_LEVEL);
  endtask

  // ---------------------------------------------------------------------------
  // CLIP and GAP as the only failed test
  // ---------------------------------------------------------------------------
  // An offset of 1,000 counts on obs_i for 8 pairs clips those pairs only,
  // more than the 4 that clip_frac allows at N = 1,024, and the sums leave
  // clipped pairs out, so CLIP is the only failed test. CLIP_PAIR and
  // CLIP_RAIL(2) count the 8 pairs. With the gap-run and block level tests
  // off, a 160-pair gap in a later window covers a whole block, which is
  // skipped, and GAP is the only failed test. Last, the offset from two
  // pairs before a close for 12 pairs leaves the closing window within its
  // clip limit and clips the first pairs of the next, which fails CLIP.
  task automatic test_cover2_alone();
    longint      n = window_cycles();
    int          seq[3];
    int unsigned verdict;
    int unsigned verdict_seq;
    int unsigned mask_high;
    int unsigned clip_pair;
    int unsigned clip_rail;

    cfg.gap_run   = '0;
    cfg.level_tol = '0;
    cover2_clear();
    cover2_observe();
    wait_verdicts(2, 4 * n + 20_000);

    begin
      framer_t state;
      wait_open_window(int'(n / 2) - 300, int'(n / 2) - 200, state, 4 * n);
      seq[0] = state.seq;
      void'(nsd_plant_fault("dc_jump", RAIL_OBS_I,
                            plant_cycle() + longint'(int'(n / 2) - state.count),
                            COVER2_CLIP_PAIRS, COVER2_CLIP_OFFSET));
      cover2_wait_seq(seq[0], 2 * n + 20_000);
    end
    cover2_read_verdict(verdict, verdict_seq, mask_high);
    cfg.tlm_hold = 1'b1;
    reg_write(REG_CTRL, ctrl_word());
    reg_read(REG_CLIP_PAIR, clip_pair);
    reg_read(REG_CLIP_RAIL_2, clip_rail);
    cfg.tlm_hold = 1'b0;
    reg_write(REG_CTRL, ctrl_word());
    cover2_report(seq[0]);
    cover2_expect_alone(seq[0], CAUSE_CLIP);
    $display("%s: VERDICT_SEQ 0x%03h, CLIP_PAIR %0d, CLIP_RAIL(2) %0d", test_name, verdict_seq,
             clip_pair, clip_rail);
    if (int'(verdict_seq & 8'hFF) == (seq[0] & 8'hFF))
      expect_true(clip_pair == COVER2_CLIP_PAIRS && clip_rail == COVER2_CLIP_PAIRS, $sformatf(
                  "CLIP_PAIR reads %0d and CLIP_RAIL(2) %0d, %0d pairs clipped", clip_pair,
                  clip_rail, COVER2_CLIP_PAIRS));
    else fail("the verdict registers moved on before the hold");

    cover2_fault_at(int'(n / 2), "gap", COVER2_GAP_BLOCK, 0.0, seq[1]);
    cover2_expect_alone(seq[1], CAUSE_GAP);

    // Clipped pairs from two pairs before a close into the next window
    begin
      framer_t state;
      longint  plant_at;
      wait_open_window(int'(n) - 300, int'(n) - 200, state, 4 * n);
      seq[2]   = state.seq + 1;
      plant_at = plant_cycle() + longint'(int'(n) - state.count) - COVER2_CLIP_LEAD;
      void'(nsd_plant_fault("dc_jump", RAIL_OBS_I, plant_at, COVER2_CLIP_SPAN, COVER2_CLIP_OFFSET));
      cover2_wait_seq(seq[2], 2 * n + 20_000);
      cover2_report(seq[2] - 1);
      cover2_report(seq[2]);
    end
    expect_true(cover2_first_clipped != 0, "no window opened with a clipped pair");
    expect_true(cover2_verdicts[(seq[2] - 1) & 8'hFF].accept,
                "the window with two clipped pairs before its close was rejected");
    cover2_expect_alone(seq[2], CAUSE_CLIP);
    cover2_expect_counter(CAUSE_CLIP);
    cover2_expect_counter(CAUSE_GAP);
  endtask

  // ---------------------------------------------------------------------------
  // Rejected Jacobian and the identification hold-off
  // ---------------------------------------------------------------------------
  // With the Q DAC level at zero the Q column holds only the noise of the
  // measurement, and with JAC_TAU at 1/4 the Jacobian fails its determinant
  // test whatever that noise, while a true column passes it at about 1/2. The identification fails, raises
  // IDENT_FAIL and ALARM and waits IDENT_HOLDOFF window results. The Q axis
  // is then restored, and the retry identifies and enters ADAPT.
  task automatic test_cover2_ident_fail();
    longint      n;
    int unsigned irq_status;
    int unsigned fails;
    int          state;

    cover2_loop_cfg(6);
    cfg.ident_holdoff  = 8'd4;
    cfg.ident_avg_log2 = 3'd2;
    cfg.jac_tau        = 16'(COVER2_JAC_TAU);
    void'(nsd_plant_set_elem(0, "q_axis_gain", 0.0));
    cover2_start();
    n = window_cycles();
    wait_step(0, int'(IDENT_HOLDOFF), 40 * n);
    if (test_failed) return;
    cycles(200);
    cover2_read_elem(ELEM_STATE_OFFSET, state);
    reg_read(REG_IRQ_STATUS, irq_status);
    reg_read(REG_CNT_IDENT_FAIL, fails);
    $display("%s: STATE 0x%04h, IRQ_STATUS 0x%02h, CNT_IDENT_FAIL %0d", test_name, state,
             irq_status, fails);
    expect_true(((state >> STATE_IDENT_STEP_LSB) & 7) == int'(IDENT_HOLDOFF) &&
                (state & 7) == int'(MODE_IDENTIFY) && state[STATE_ALARM_BIT],
                "STATE does not show the hold-off of IDENTIFY with ALARM");
    expect_true(irq_status[IRQ_IDENT_FAIL_BIT] && irq_status[IRQ_ALARM_BIT] &&
                !irq_status[IRQ_IDENT_DONE_BIT],
                "IRQ_STATUS does not show a failed identification");
    expect_true(fails == 1, $sformatf("CNT_IDENT_FAIL reads %0d", fails));

    void'(nsd_plant_set_elem(0, "q_axis_gain", 1.0));
    wait_mode(0, MODE_ADAPT, 60 * n);
    reg_read(REG_IRQ_STATUS, irq_status);
    expect_true(irq_status[IRQ_IDENT_DONE_BIT], "IDENT_DONE not set by the retry");
    loop_summary(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // Growth floor at N = 4,096 with k = 0
  // ---------------------------------------------------------------------------
  // With keff = 0 the square of the floor falls by 2^-(L - 10 - k), so
  // WD_FLOOR_F of 16 codes acts as 8 codes at L = 12. An optimum 6 codes from
  // the creeping code does not trip over eight updates, and one moved to 12
  // codes trips the growth test, which at L = 10 it would not.
  task automatic test_cover2_floor_4k();
    longint n;

    cover2_loop_cfg(0);
    cfg.win_log2      = 5'(COVER2_SHORT_LOG2N);
    cfg.wd_floor_f    = 16'(COVER2_FLOOR_F_MAX);
    cfg.mu_adapt_log2 = 3'd6;
    cover2_place(real'(COVER2_START + 2) + 0.2, real'(COVER2_START) + 0.3);
    cover2_start();
    n = window_cycles();
    wait_mode(0, MODE_ADAPT, 40 * n);
    cover2_wait_updates(1, 4 * n);
    cover2_place(real'(COVER2_START + 6) + 0.2, real'(COVER2_START) + 0.3);
    cover2_wait_updates(8, 12 * n);
    expect_true(cover2_trips() == 0, "tripped with the optimum 6 codes away");
    if (test_failed) return;

    cover2_place(real'(COVER2_START + 12) + 0.2, real'(COVER2_START) + 0.3);
    cover2_wait_trip(1, 8 * n);
    if (test_failed) return;
    cover2_expect_trip_cause(TRIP_GROWTH);
    loop_summary(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // Window opened right after a service slot, four elements
  // ---------------------------------------------------------------------------
  // With settle_cycles = 0 no blank follows a switch. The slots of a switch
  // drain are in service but carry no pair, because the framer is stopped,
  // so the first window of the next element opens in the slot after one.
  // Short dwells make a switch every few windows.
  task automatic test_cover2_switch_open(input int switches);
    int     start;
    bit     visited[MAX_ELEMENTS];
    longint stop;

    if (!elem_build_ok()) return;
    loop_cfg(10);
    cfg.settle_cycles = '0;
    cfg.dwell_results = 8'd2;
    cfg.dwell_windows = 8'd2;
    loop_strobe_on    = 1'b1;
    cover2_clear();
    start_engine();
    start = int'(nsd_elem_pkg::elem_switches);
    stop  = cycle + longint'(switches) * 8 * (window_cycles() + 500);
    visited = '{default: 0};
    while (int'(nsd_elem_pkg::elem_switches) - start < switches && cycle < stop) begin
      @(posedge clk);
      visited[obs_sel] = 1'b1;
    end
    $display("%s: %0d switches, %0d windows opened after a service slot", test_name,
             int'(nsd_elem_pkg::elem_switches) - start, cover2_open_after_service);
    expect_true(int'(nsd_elem_pkg::elem_switches) - start >= switches, "too few switches");
    expect_true(cover2_open_after_service != 0, "no window opened after a service slot");
    for (int e = 0; e < ELEMENTS; e++)
      expect_true(visited[e], $sformatf("element %0d never observed", e));
    elem_report(test_name);
    loop_summary(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // ADAPT limit, rollback and parking
  // ---------------------------------------------------------------------------
  // With the optimum 30 codes away and k = 6, adapt_limit = 3 acts as
  // 3 * 2^(keff - 5) = 6 updates and trips at the sixth ADAPT update, long
  // before TRACK can be entered. The first trip rolls back to the start codes
  // and identifies again, and the second parks the element with
  // trip_limit = 2.
  task automatic test_cover2_trip_limit();
    longint      n;
    int          value;
    int unsigned irq_status;
    int unsigned rollbacks;

    cover2_loop_cfg(6);
    cfg.wd_floor    = METRIC_W'(RESET_WD_FLOOR);
    cfg.adapt_limit = 8'(COVER2_ADAPT_LIMIT);
    cfg.trip_limit  = 4'd2;
    cover2_place(real'(COVER2_START + 30) + 0.3, real'(COVER2_START - 20) + 0.4);
    cover2_start();
    n = window_cycles();
    cover2_wait_trip(2, 120 * n);
    if (test_failed) return;
    cycles(2000);

    cover2_expect_trip_cause(TRIP_LIMIT);
    cover2_read_elem(ELEM_STATE_OFFSET, value);
    reg_read(REG_IRQ_STATUS, irq_status);
    reg_read(REG_CNT_ROLLBACKS, rollbacks);
    $display("%s: STATE 0x%04h, DAC %0d %0d, IRQ_STATUS 0x%02h, CNT_ROLLBACKS %0d", test_name,
             value, dac_i[0], dac_q[0], irq_status, rollbacks);
    expect_true(nsd_loop_pkg::loop_rollbacks[0] == 1 && nsd_loop_pkg::loop_parks[0] == 1,
                "expected one rollback and then parking");
    expect_true(nsd_loop_pkg::loop_trip_causes[0][int'(TRIP_LIMIT)] == 2,
                "both trips were not by the ADAPT limit");
    expect_true((value & 7) == int'(MODE_PARKED) && value[STATE_ALARM_BIT],
                "STATE does not show PARKED with ALARM");
    expect_true(int'(dac_i[0]) == COVER2_START && int'(dac_q[0]) == COVER2_START,
                "DAC not restored to the start codes");
    expect_true(irq_status[IRQ_ROLLBACK_BIT] && irq_status[IRQ_ALARM_BIT],
                "IRQ_STATUS lacks ROLLBACK or ALARM");
    expect_true(rollbacks == 2, $sformatf("CNT_ROLLBACKS reads %0d after two trips", rollbacks));

    // ADAPT updates up to and including the first trip
    begin
      int adapt_updates = 0;
      foreach (nsd_loop_pkg::loop_update_log[index]) begin
        nsd_loop_pkg::loop_update_t item = nsd_loop_pkg::loop_update_log[index];
        if (item.elem != 0 || item.mode != int'(MODE_ADAPT)) continue;
        adapt_updates++;
        if (item.events[9] || item.events[10]) break;
      end
      $display("%s: first trip at ADAPT update %0d", test_name, adapt_updates);
      expect_true(adapt_updates == COVER2_ADAPT_LIMIT * 2, $sformatf(
                  "first trip at ADAPT update %0d, limit %0d scaled by 2", adapt_updates,
                  COVER2_ADAPT_LIMIT));
    end
    loop_summary(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // One-window metric test in ADAPT
  // ---------------------------------------------------------------------------
  // The optimum lies 3 codes from the centre, and the ADAPT step is 1/64, so
  // the code creeps. A b3 step then moves the optimum 40 codes, and the
  // metric exceeds four times its reference at every update. The growth
  // floor is at its largest, so the one-window test trips alone.
  task automatic test_cover2_trip_metric();
    longint n;
    int     code_i;
    int     code_q;

    cover2_loop_cfg(3);
    cfg.wd_floor      = METRIC_W'(RESET_WD_FLOOR);
    cfg.wd_floor_f    = 16'(COVER2_FLOOR_F_MAX);
    cfg.mu_adapt_log2 = 3'd6;
    cover2_place(real'(COVER2_START + 3) + 0.2, real'(COVER2_START) + 0.3);
    cover2_start();
    n = window_cycles();
    wait_mode(0, MODE_ADAPT, 60 * n);
    cover2_wait_updates(2, 8 * n);
    expect_true(cover2_trips() == 0, "tripped before the step");
    if (test_failed) return;

    cover2_place(real'(COVER2_START + 40) + 0.2, real'(COVER2_START) + 0.3);
    cover2_wait_trip(1, 12 * n);
    if (test_failed) return;
    cover2_expect_trip_cause(TRIP_METRIC);
    cover2_trip_codes(code_i, code_q);
    expect_true(code_i == COVER2_START && code_q == COVER2_START, $sformatf(
                "the trip committed %0d %0d, last good is the start codes", code_i, code_q));
    loop_summary(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // Growth floor WD_FLOOR_F in ADAPT
  // ---------------------------------------------------------------------------
  // k = 0, so f is one window's error. The centre error is about 3 codes, and
  // a b3 step moves the optimum to 12 codes from the creeping code. The
  // growth threshold is max(floor_f, 6 codes). With WD_FLOOR_F at 16 codes
  // nothing trips over eight updates. WD_FLOOR_F is then written to 2 codes,
  // and the growth test trips within W updates.
  task automatic test_cover2_trip_growth();
    longint      n;
    int unsigned updates_before;
    int          value;

    cover2_loop_cfg(0);
    cfg.wd_floor_f    = 16'(COVER2_FLOOR_F_MAX);
    cfg.mu_adapt_log2 = 3'd6;
    cover2_place(real'(COVER2_START + 3) + 0.2, real'(COVER2_START) + 0.3);
    cover2_start();
    n = window_cycles();
    wait_mode(0, MODE_ADAPT, 60 * n);
    cover2_wait_updates(2, 8 * n);
    cover2_place(real'(COVER2_START + 12) + 0.2, real'(COVER2_START) + 0.3);
    cover2_wait_updates(8, 16 * n);
    cover2_read_elem(ELEM_FILT_I_OFFSET, value, 21);
    $display("%s: FILT_I %.2f codes after the step, %0d trips", test_name,
             real'(value) / COVER2_CODE_ONE, cover2_trips());
    expect_true(cover2_trips() == 0, "tripped with the growth floor at 16 codes");
    if (test_failed) return;

    updates_before = nsd_loop_pkg::loop_updates;
    reg_write(REG_WD_FLOOR_F, COVER2_FLOOR_F_LOW);
    cover2_wait_trip(1, 8 * n);
    if (test_failed) return;
    $display("%s: trip %0d updates after the floor write", test_name,
             nsd_loop_pkg::loop_updates - updates_before);
    expect_true(nsd_loop_pkg::loop_updates - updates_before <= int'(cfg.wd_count) + 2,
                "the growth test took too many updates after the floor write");
    cover2_expect_trip_cause(TRIP_GROWTH);
    loop_summary(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // Bound cases
  // ---------------------------------------------------------------------------
  // An upper bound of 140 or a lower bound of 116 on the I or the Q axis,
  // 12 codes from the centre. The other axis keeps its optimum near 128.
  function automatic int cover2_bound(input bit upper);
    return upper ? COVER2_BOUND_I : 2 * COVER2_START - COVER2_BOUND_I;
  endfunction

  function automatic void cover2_set_bound(input int axis, input bit upper);
    if (axis == 0 && upper) cfg.code_max_i = CODE_W'(cover2_bound(upper));
    if (axis == 0 && !upper) cfg.code_min_i = CODE_W'(cover2_bound(upper));
    if (axis == 1 && upper) cfg.code_max_q = CODE_W'(cover2_bound(upper));
    if (axis == 1 && !upper) cfg.code_min_q = CODE_W'(cover2_bound(upper));
  endfunction

  // Optimum of one axis at a code, the other axis 0.3 code above the centre
  function automatic void cover2_place_axis(input int axis, input real code);
    real other = real'(COVER2_START) + 0.3;
    if (axis == 0) cover2_place(code, other);
    else cover2_place(other, code);
  endfunction

  // ---------------------------------------------------------------------------
  // Bound test
  // ---------------------------------------------------------------------------
  // The optimum of the axis lies 4 codes from the centre away from its
  // bound, so the centre error points away from it. A b3 step at ADAPT entry
  // moves the optimum to 10 codes beyond the bound. ADAPT drives the code
  // into the bound, where f points outward against the sign of the centre
  // error, so the axis is not held and the bound test trips after W updates
  // there.
  task automatic test_cover2_trip_bound(input int axis, input bit upper);
    longint n;
    int     value;
    int     code_i;
    int     code_q;
    int     bound = cover2_bound(upper);
    int     side = upper ? 1 : -1;
    longint stop;
    bit     pinned;

    cover2_loop_cfg(0);
    cfg.wd_floor_f = 16'(COVER2_FLOOR_F_MAX);
    cover2_set_bound(axis, upper);
    cover2_place_axis(axis, real'(COVER2_START - 4 * side) + 0.3);
    cover2_start();
    n = window_cycles();
    wait_mode(0, MODE_ADAPT, 60 * n);
    cover2_place_axis(axis, real'(bound + 10 * side) + 0.3);

    pinned = 1'b0;
    stop   = cycle + 40 * n;
    while (cover2_trips() == 0 && cycle < stop) begin
      @(posedge clk);
      if (nsd_loop_pkg::loop_code[0][axis] == bound) pinned = 1'b1;
    end
    cycles(4);
    expect_true(pinned, $sformatf("axis %0d never reached its bound %0d", axis, bound));
    expect_true(cover2_trips() == 1, "no trip at the bound");
    if (test_failed) return;
    cover2_expect_trip_cause(TRIP_BOUND);
    cover2_trip_codes(code_i, code_q);
    expect_true(code_i == COVER2_START && code_q == COVER2_START, $sformatf(
                "the trip committed %0d %0d, last good is the start codes", code_i, code_q));
    cover2_read_elem(ELEM_STATE_OFFSET, value);
    expect_true(!value[axis == 0 ? STATE_HELD_I_BIT : STATE_HELD_Q_BIT],
                "held flag set at the tripping update");
    cover2_read_elem(axis == 0 ? ELEM_CENTRE_ERR_I_OFFSET : ELEM_CENTRE_ERR_Q_OFFSET, value, 21);
    $display("%s: centre error of axis %0d %.2f codes", test_name, axis,
             real'(value) / COVER2_CODE_ONE);
    expect_true(value * side < 0, "the centre error does not point away from the bound");
    loop_summary(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // Held at a bound, TRACK and the TRACK growth test
  // ---------------------------------------------------------------------------
  // The optimum of the axis lies 5 codes beyond its bound, 12 codes from the
  // centre. The axis reaches its bound with f well below the centre error
  // and the same sign, so it is held, and the element enters TRACK and saves
  // the bound as last good. A b3 step then moves the optimum by step codes
  // outward (inward when negative). f grows past twice its value at the
  // save, and the TRACK growth test trips and restores the saved codes. When
  // the optimum moves further outward the axis stays at its bound with f
  // outward, and it must lose its held flag at the first update above the
  // growth threshold, before the trip.
  task automatic test_cover2_held_track(input int axis, input bit upper, input int step);
    longint n;
    int     state;
    int     centre;
    int     good;
    int     code_i;
    int     code_q;
    int     first;
    int     bound = cover2_bound(upper);
    int     side = upper ? 1 : -1;
    int     held_bit = axis == 0 ? STATE_HELD_I_BIT : STATE_HELD_Q_BIT;

    cover2_loop_cfg(3);
    cover2_set_bound(axis, upper);
    cover2_place_axis(axis, real'(bound + 5 * side) + 0.3);
    cover2_start();
    n = window_cycles();
    wait_mode(0, MODE_TRACK, 120 * n);
    cover2_wait_save(80 * n);
    if (test_failed) return;

    cover2_read_elem(ELEM_STATE_OFFSET, state);
    cover2_read_elem(axis == 0 ? ELEM_CENTRE_ERR_I_OFFSET : ELEM_CENTRE_ERR_Q_OFFSET, centre, 21);
    cover2_read_elem(axis == 0 ? ELEM_GOOD_I_OFFSET : ELEM_GOOD_Q_OFFSET, good);
    $display("%s: STATE 0x%04h, centre error of axis %0d %.2f codes, last good %0d, DAC %0d %0d",
             test_name, state, axis, real'(centre) / COVER2_CODE_ONE, good, dac_i[0], dac_q[0]);
    expect_true((state & 7) == int'(MODE_TRACK) && state[held_bit],
                "not in TRACK with the held flag set");
    expect_true(centre * side > 10 * COVER2_CODE_ONE,
                "the centre error is not 10 codes or more toward the bound");
    expect_true(good == bound, $sformatf("last good reads %0d, bound %0d", good, bound));
    expect_true(cover2_trips() == 0, "tripped before the step");
    if (test_failed) return;

    first = nsd_loop_pkg::loop_update_log.size();
    cover2_place_axis(axis, real'(bound + (5 + step) * side) + 0.3);
    cover2_wait_trip(1, 40 * n);
    if (test_failed) return;
    cover2_expect_trip_cause(TRIP_GROWTH);
    cover2_trip_codes(code_i, code_q);
    expect_true((axis == 0 ? code_i : code_q) == bound, $sformatf(
                "the trip committed %0d %0d, last good %0d on axis %0d", code_i, code_q, good,
                axis));

    // Held flags of the updates between the step and the trip
    if (step > 0) begin
      int lost = 0;
      for (int i = first; i < nsd_loop_pkg::loop_update_log.size(); i++) begin
        nsd_loop_pkg::loop_update_t item = nsd_loop_pkg::loop_update_log[i];
        if (item.elem != 0) continue;
        $display("%s: update at %0d, code %0d, f %.2f codes, held %0d", test_name, item.cycle,
                 item.code_before[axis], real'(item.filt[axis]) / COVER2_CODE_ONE,
                 item.held[axis]);
        if (item.code_before[axis] == bound && !item.held[axis]) lost++;
      end
      expect_true(lost != 0, "the axis kept its held flag up to the trip");
    end
    loop_summary(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // Gap run over a whole window of 16,384 pairs
  // ---------------------------------------------------------------------------
  // With gap_run at its largest, 1,023, the run limit at L = 14 is 4,092
  // pairs. x = 0 over more than a whole window makes every pair low, so the
  // run passes the limit and then the longest run a window can hold, and the
  // window fails GAP_RUN beside GAP. The windows before and after pass.
  task automatic test_cover2_gap_run_long();
    framer_t state;
    longint  n;
    longint  plant_at;
    int      seq;

    cfg.win_log2 = 5'(COVER2_RUN_LOG2N);
    cfg.gap_run  = 10'(COVER2_GAP_RUN_MAX);
    n            = window_cycles();
    cover2_clear();
    cover2_observe();
    wait_verdicts(2, 3 * n + 20_000);

    wait_open_window(int'(n) - 300, int'(n) - 200, state, 2 * n);
    seq      = state.seq + 1;
    plant_at = plant_cycle() + longint'(int'(n) - state.count) - COVER2_TONE_LEAD;
    void'(nsd_plant_fault("gap", 0, plant_at, n + 2 * COVER2_TONE_LEAD, 0.0));
    cover2_wait_seq(seq + 1, 3 * n + 20_000);
    cover2_report(seq - 1);
    cover2_report(seq);
    cover2_report(seq + 1);
    expect_true(cover2_verdicts[(seq - 1) & 8'hFF].accept, "window before the gap rejected");
    expect_true(cover2_verdicts[seq & 8'hFF].mask[CAUSE_GAP_RUN] &&
                cover2_verdicts[seq & 8'hFF].mask[CAUSE_GAP], $sformatf(
                "window %0d of zeros has mask 0x%05h without GAP and GAP_RUN", seq,
                cover2_verdicts[seq & 8'hFF].mask));
  endtask

  // ---------------------------------------------------------------------------
  // Status registers and event counters
  // ---------------------------------------------------------------------------
  // Every element is enabled with DWELL_RESULTS = 0, which acts as one
  // result per dwell, and the burst is cut by three gaps. RUN_STATUS is read
  // in RUN and in HOLD, NEXT_SEQ in HOLD, and the counters of switches,
  // holds, loads, stale results and reseeds are compared with the element
  // checker, the loop model and the ports.
  task automatic test_cover2_status();
    longint      n;
    int unsigned value;
    int unsigned switches;
    int unsigned holds;
    int unsigned loads;
    int unsigned stale;
    int unsigned reseeds;
    int unsigned model_reseeds;

    loop_cfg(10);
    cfg.dwell_results = '0;
    loop_strobe_on    = 1'b1;
    cover2_clear();
    start_engine();
    n = window_cycles();

    for (int gap = 0; gap < COVER2_STATUS_GAPS && !test_failed; gap++) begin
      wait_verdicts(6, 8 * n + 20_000);
      reg_read(REG_RUN_STATUS, value);
      $display("%s: RUN_STATUS 0x%03h in RUN, obs_sel %0d", test_name, value, obs_sel);
      expect_true((value & 3) == int'(RUN_RUN), $sformatf("RUN_STATUS reads state %0d in RUN",
                                                          value & 3));
      set_tx(1'b0);
      cycles(DRAIN_CYCLES);
      reg_read(REG_RUN_STATUS, value);
      $display("%s: RUN_STATUS 0x%03h in HOLD, obs_sel %0d", test_name, value, obs_sel);
      expect_true((value & 3) == int'(RUN_HOLD) &&
                  int'((value >> RUN_OBS_ELEM_LSB) & 3) == int'(obs_sel) &&
                  !value[8] && !value[9], $sformatf(
                  "RUN_STATUS reads 0x%03h in HOLD with obs_sel %0d", value, obs_sel));
      reg_read(REG_NEXT_SEQ, value);
      expect_true(int'(value) == ((cover2_last_open + 1) & 8'hFF), $sformatf(
                  "NEXT_SEQ reads %0d, last window opened %0d", value, cover2_last_open));
      set_tx(1'b1);
    end
    drain();

    reg_read(REG_CNT_SWITCHES, switches);
    reg_read(REG_CNT_HOLDS, holds);
    reg_read(REG_CNT_LOADS, loads);
    reg_read(REG_CNT_STALE, stale);
    reg_read(REG_CNT_RESEEDS, reseeds);
    model_reseeds = 0;
    foreach (nsd_loop_pkg::loop_reseeds[e]) model_reseeds += nsd_loop_pkg::loop_reseeds[e];
    $display("%s: CNT_SWITCHES %0d of %0d, CNT_HOLDS %0d of %0d, CNT_LOADS %0d of %0d, CNT_STALE %0d of %0d, CNT_RESEEDS %0d of %0d, longest dwell %0d results",
             test_name, switches, nsd_elem_pkg::elem_switches, holds,
             nsd_loop_pkg::loop_hold_entries, loads, cover2_load_cycles, stale, cover2_stale,
             reseeds, model_reseeds, nsd_elem_pkg::elem_dwell_results_max);
    expect_true(switches == nsd_elem_pkg::elem_switches, "CNT_SWITCHES differs from the switches");
    expect_true(holds == nsd_loop_pkg::loop_hold_entries, "CNT_HOLDS differs from the HOLD entries");
    expect_true(loads == cover2_load_cycles, "CNT_LOADS differs from the cycles with dac_load");
    expect_true(stale == cover2_stale, "CNT_STALE differs from the stale events");
    expect_true(reseeds == model_reseeds, "CNT_RESEEDS differs from the model's reseeds");
    if (ELEMENTS > 1) begin
      expect_true(switches != 0, "no switch");
      expect_true(nsd_elem_pkg::elem_dwell_results_max <= 1, $sformatf(
                  "a dwell took %0d results with DWELL_RESULTS = 0",
                  nsd_elem_pkg::elem_dwell_results_max));
    end
    loop_summary(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // Stale result after a run of aborted windows
  // ---------------------------------------------------------------------------
  // In ADAPT with boundary loads and guard_off = 0, a load is granted so that
  // the last pair of window n is the last slot sampled at the old codes and
  // the settle blank starts on the slot after it. adc_valid then alternates,
  // so that a window opens and aborts every two slots after the blank. More
  // than 64 windows open before the result of window n arrives, and the
  // stale test must still refuse it.
  localparam int COVER2_STALE_SPAN  = 1200;
  localparam int COVER2_STALE_AFTER = 40;

  // Windows opened by the result, more than a disarm after 64 would allow
  localparam int COVER2_OPENED_MIN = 65;
  localparam int COVER2_OPENED_MAX = 126;

  // The DAC codes change at the end of the grant cycle G, so slot G + 1 + d
  // is the first one sampled at the new codes, and it reaches fe_bus five
  // cycles later. The strobe is driven two cycles of the testbench count
  // ahead of G, one for the port and one for the opportunity.
  localparam int COVER2_GRANT_TO_BUS = 5;
  localparam int COVER2_STROBE_LEAD  = 2;

  result_t                 cover2_result;
  logic [SEQ_W-1:0]        cover2_next_seq;
  logic [ELEMENTS-1:0]     cover2_grant;

  if (ELEMENTS == 4) begin : g_cover2_stale_dpd4
    assign cover2_result   = g_dpd4.u_dut.u_core.solver_result;
    assign cover2_next_seq = g_dpd4.u_dut.u_core.fe_status.next_seq;
    assign cover2_grant    = g_dpd4.u_dut.u_core.seq_ctrl_grant;
  end else begin : g_cover2_stale_dpd1
    assign cover2_result   = g_dpd1.u_dut.u_core.solver_result;
    assign cover2_next_seq = g_dpd1.u_dut.u_core.fe_status.next_seq;
    assign cover2_grant    = g_dpd1.u_dut.u_core.seq_ctrl_grant;
  end

  task automatic test_cover2_stale_aborts();
    longint      n;
    longint      stop;
    int          delay;
    int          seq = -1;
    longint      first_at = -1;
    longint      last_at = -1;
    longint      strobe_at;
    longint      grant_at = -1;
    longint      blank_at = -1;
    longint      reopen_at = -1;
    longint      result_at = -1;
    longint      stale_at = -1;
    longint      update_at = -1;
    int          load_seq = -1;
    int          opened = -1;
    int          aborts = 0;
    int          stale_events = 0;
    int          updates = 0;
    int          mode_at_result = -1;
    res_status_e status = RES_OK;
    bit          closed = 1'b0;
    bit          after_last = 1'b0;
    int          code_before[2];
    int unsigned stale_before;
    int unsigned stale_after;

    // Element 0 in ADAPT, its first update held back as a pending load
    cover2_loop_cfg(3);
    cfg.guard_off = '0;
    cover2_place(real'(COVER2_START + 10) + 0.2, real'(COVER2_START - 6) + 0.3);
    cover2_clear();
    cover2_start();
    n     = window_cycles();
    delay = int'(cfg.tx_delay);
    wait_mode(0, MODE_ADAPT, 60 * n);
    loop_strobe_on = 1'b0;
    stop = cycle + 20 * n;
    while (nsd_loop_pkg::loop_load_pending[0] !== 1'b1 && cycle < stop) @(posedge clk);
    if (nsd_loop_pkg::loop_load_pending[0] !== 1'b1) begin
      fail("no ADAPT load pending within 20 windows");
      return;
    end
    reg_read(REG_CNT_STALE, stale_before);

    // Window n opens, and the strobe is timed from its first pair
    stop = cycle + 3 * n;
    while (cycle < stop) begin
      @(posedge clk);
      if (cover2_fe_bus.pair === 1'b1 && cover2_fe_bus.first === 1'b1) begin
        seq      = int'(cover2_fe_bus.tag.seq);
        first_at = cycle;
        break;
      end
    end
    if (seq < 0) begin
      fail("no window opened");
      return;
    end
    strobe_at = first_at + n - 1 - COVER2_GRANT_TO_BUS - delay - COVER2_STROBE_LEAD;

    // Strobe, blank, alternating adc_valid and every event up to the result
    stop = first_at + n + COVER2_STALE_SPAN;
    while (cycle < stop) begin
      @(posedge clk);

      if (cover2_grant[0] === 1'b1 && grant_at < 0) begin
        grant_at = cycle;
        load_seq = int'(cover2_next_seq);
        code_before = '{nsd_loop_pkg::loop_code[0][0], nsd_loop_pkg::loop_code[0][1]};
      end
      if (int'(cover2_fe_bus.tag.seq) == seq && cover2_fe_bus.pair === 1'b1 &&
          cover2_fe_bus.last === 1'b1) begin
        last_at = cycle;
        closed  = 1'b1;
      end else if (closed && !after_last) begin
        after_last = 1'b1;
        if (cover2_fe_bus.service !== 1'b1 && cover2_fe_bus.pair !== 1'b1) blank_at = cycle;
      end
      if (blank_at >= 0 && reopen_at < 0 && cover2_fe_bus.first === 1'b1) reopen_at = cycle;
      if (reopen_at >= 0 && result_at < 0 && cover2_fe_bus.abort === 1'b1) aborts++;

      if (cover2_result.valid === 1'b1 && cover2_result.jacobian !== 1'b1 &&
          int'(cover2_result.tag.seq) == seq) begin
        result_at      = cycle;
        status         = cover2_result.status;
        opened         = int'(SEQ_W'(cover2_next_seq - SEQ_W'(load_seq)));
        mode_at_result = nsd_loop_pkg::loop_mode[0];
      end
      if (result_at >= 0 && cycle <= result_at + COVER2_STALE_AFTER &&
          int'(cover2_event.elem) == 0) begin
        if (cover2_event.stale === 1'b1) begin
          stale_events++;
          stale_at = cycle;
        end
        if (cover2_event.update === 1'b1) begin
          updates++;
          update_at = cycle;
        end
      end

      // The blank starts at the slot after the last pair, and adc_valid
      // alternates from inside it so that the first slot after it is valid
      if (cycle == strobe_at) #1 load_strobe = 1'b1;
      else if (cycle == strobe_at + 1) #1 load_strobe = 1'b0;
      if (blank_at >= 0 && (result_at < 0 || cycle < result_at + COVER2_STALE_AFTER))
        #1 adc_valid = (cycle - blank_at) % 2 == 1;
      else #1 adc_valid = 1'b1;
      if (result_at >= 0 && cycle >= result_at + COVER2_STALE_AFTER) break;
    end
    adc_valid = 1'b1;
    cycles(4);

    $display("%s: window %0d opened at %0d, last pair on fe_bus at t = %0d, strobe t - %0d, grant at %0d (t - %0d), load_seq %0d",
             test_name, seq, first_at, last_at, last_at - strobe_at, grant_at, last_at - grant_at,
             load_seq);
    $display("%s: blank from t + %0d, first window after it at t + %0d, result %s at %0d (t + %0d) with %0d windows opened since the load and %0d aborted",
             test_name, blank_at - last_at, reopen_at - last_at, status.name(), result_at,
             result_at - last_at, opened, aborts);
    $display("%s: %0d stale events (last at t + %0d), %0d updates (last at t + %0d), code %0d %0d before, %0d %0d after, load pending %b",
             test_name, stale_events, stale_at - last_at, updates, update_at - last_at,
             code_before[0], code_before[1], nsd_loop_pkg::loop_code[0][0],
             nsd_loop_pkg::loop_code[0][1], nsd_loop_pkg::loop_load_pending[0]);

    // Placement of the case
    expect_true(closed && cover2_verdicts[seq].seen && cover2_verdicts[seq].accept, $sformatf(
                "window %0d did not close and pass the qualifier", seq));
    expect_true(grant_at >= 0 && blank_at == last_at + 1, $sformatf(
                "the load blank does not start right after window %0d", seq));
    expect_true(last_at == grant_at + delay + COVER2_GRANT_TO_BUS, $sformatf(
                "last pair on fe_bus %0d cycles after the grant, expected d + %0d = %0d",
                last_at - grant_at, COVER2_GRANT_TO_BUS, delay + COVER2_GRANT_TO_BUS));
    expect_true(load_seq == ((seq + 1) & 8'hFF), $sformatf(
                "load_seq %0d, expected window %0d + 1", load_seq, seq));
    expect_true(result_at >= 0 && status == RES_OK && mode_at_result == int'(MODE_ADAPT),
                $sformatf("window %0d has no RES_OK result in ADAPT", seq));
    expect_true(reopen_at == blank_at + int'(cfg.settle_cycles), $sformatf(
                "first window after the blank at t + %0d, expected t + %0d", reopen_at - last_at,
                1 + int'(cfg.settle_cycles)));
    expect_true(opened >= COVER2_OPENED_MIN && opened <= COVER2_OPENED_MAX, $sformatf(
                "%0d windows opened before the result, the case needs %0d to %0d", opened,
                COVER2_OPENED_MIN, COVER2_OPENED_MAX));

    // The result is refused and moves nothing
    expect_true(stale_events == 1, $sformatf("%0d stale events for the result of window %0d",
                                             stale_events, seq));
    expect_true(updates == 0, $sformatf("the result of window %0d was applied as an update", seq));
    expect_true(nsd_loop_pkg::loop_code[0][0] == code_before[0] &&
                nsd_loop_pkg::loop_code[0][1] == code_before[1] &&
                nsd_loop_pkg::loop_load_pending[0] !== 1'b1,
                "the committed code moved after the stale result");
    reg_read(REG_CNT_STALE, stale_after);
    expect_true(stale_after > stale_before && stale_after == cover2_stale, $sformatf(
                "CNT_STALE went from %0d to %0d, %0d stale events in all", stale_before,
                stale_after, cover2_stale));
    loop_summary(test_name);
  endtask

  // ---------------------------------------------------------------------------
  // Tests by name
  // ---------------------------------------------------------------------------
  task automatic run_cover2_test(input string name, output bit known);
    known = 1'b1;
    if (!$value$plusargs("repo=%s", loop_repo)) loop_repo = repo_root(`__FILE__);
    nsd_loop_pkg::loop_clear();
    case (name)
      "cover_phi_clamp":     test_cover2_phi_clamp(12);
      "cover_guard_zero":    test_cover2_guard_zero(3);
      "cover_n32":           test_cover2_n32(60);
      "cover_release_phase": test_cover2_release_phase(COVER2_PHASE_DROPS);
      "cover_singular":      test_cover2_singular();
      "cover_dc_odd":        test_cover2_dc_odd();
      "cover_switch_open":   test_cover2_switch_open(6);
      "cover_trip_limit":    test_cover2_trip_limit();
      "cover_trip_metric":   test_cover2_trip_metric();
      "cover_trip_growth":   test_cover2_trip_growth();
      "cover_trip_bound":    test_cover2_trip_bound(0, 1'b1);
      "cover_trip_bound_q":  test_cover2_trip_bound(1, 1'b0);
      "cover_held_track":    test_cover2_held_track(0, 1'b1, -30);
      "cover_held_q":        test_cover2_held_track(1, 1'b0, -30);
      "cover_held_lost":     test_cover2_held_track(0, 1'b1, 25);
      "cover_short_4k":      test_cover2_short_4k();
      "cover_floor_4k":      test_cover2_floor_4k();
      "cover_alone":         test_cover2_alone();
      "cover_ident_fail":    test_cover2_ident_fail();
      "cover_phi_gap":       test_cover2_phi_gap(3);
      "cover_gap_run_long":  test_cover2_gap_run_long();
      "cover_status":        test_cover2_status();
      "stale_after_aborts":  test_cover2_stale_aborts();
      default:               known = 1'b0;
    endcase
  endtask
