// =============================================================================
// nsd_tests_obs.svh
// Observation path and register tests of the top-level testbench
// =============================================================================

// ---------------------------------------------------------------------------
// Helpers
// ---------------------------------------------------------------------------
typedef struct {
  int open;
  int count;
  int log2n;
  int seq;
  int tail_left;
} framer_t;

// Framer state after the checker's step of the last edge
task automatic framer_now(output framer_t state);
  #1;
  void'(nsd_obs_window(state.open, state.count, state.log2n, state.seq, state.tail_left));
endtask

function automatic longint plant_cycle();
  return longint'(nsd_plant_get(0, "cycle"));
endfunction

task automatic wait_open_window(input int min_count, input int max_count, output framer_t state,
                                input longint limit);
  longint stop = cycle + limit;
  do begin
    @(posedge clk);
    framer_now(state);
  end while (!(state.open != 0 && state.count >= min_count && state.count <= max_count) &&
             cycle < stop);
  if (cycle >= stop) fail("no open window reached the wanted position");
endtask

task automatic wait_tail(input int min_left, input int max_left, output framer_t state,
                         input longint limit);
  longint stop = cycle + limit;
  do begin
    @(posedge clk);
    framer_now(state);
  end while (!(state.tail_left >= min_left && state.tail_left <= max_left) && cycle < stop);
  if (cycle >= stop) fail("no tail guard reached the wanted position");
endtask

function automatic string cause_name(input int cause);
  cause_e value = cause_e'(cause);
  return value.name();
endfunction

function automatic int verdict_cause(input int unsigned verdict);
  return int'((verdict >> VERDICT_CAUSE_LSB) & ((1 << VERDICT_CAUSE_W) - 1));
endfunction

function automatic void expect_primary(input int cause, input bit alone);
  expect_true(obs_cause_count[cause] != 0, $sformatf(
              "no window rejected with primary cause %s", cause_name(cause)));
  if (alone) begin
    expect_true(obs_only_count[cause] != 0, $sformatf(
                "no window rejected by %s alone", cause_name(cause)));
  end
endfunction

function automatic void expect_seq_cause(input int seq, input int cause_a, input int cause_b);
  int seen = obs_cause_by_seq[seq&8'hFF];
  expect_true(seen == cause_a || seen == cause_b, $sformatf(
              "window %0d ended with %s, expected %s or %s",
              seq,
              seen < 0 ? "no verdict" : cause_name(
                  seen
              ),
              cause_name(
                  cause_a
              ),
              cause_name(
                  cause_b
              )
              ));
endfunction

// ---------------------------------------------------------------------------
// Windows refused at the reset phi scale
// ---------------------------------------------------------------------------
// Every element opens its first window at the reset scale, which does not
// fit the level of that window. A clean test allows that window's refusal
// by the phi scale and no other.
localparam int PHI_RESET_SCALE = 0;

verdict_t obs_verdict_seen;
bit       obs_reset_scale_sat[256];
bit       obs_elem_judged[MAX_ELEMENTS];

if (ELEMENTS == 4) begin : g_obs_verdict_dpd4
  assign obs_verdict_seen = g_dpd4.u_dut.u_core.qual_verdict;
end else begin : g_obs_verdict_dpd1
  assign obs_verdict_seen = g_dpd1.u_dut.u_core.qual_verdict;
end

always @(posedge clk) begin
  if (core_rst_n_sync !== 1'b1) begin
    foreach (obs_elem_judged[elem]) obs_elem_judged[elem] = 1'b0;
  end else if (obs_verdict_seen.valid === 1'b1) begin
    obs_reset_scale_sat[obs_verdict_seen.tag.seq] =
        !obs_elem_judged[obs_verdict_seen.tag.elem] &&
        (obs_verdict_seen.cause == CAUSE_PHI_SAT || obs_verdict_seen.cause == CAUSE_PHI_SCALE) &&
        int'(obs_verdict_seen.tag.phi_shift) == PHI_RESET_SCALE;
    if (obs_verdict_seen.cause != CAUSE_ABORT && obs_verdict_seen.cause != CAUSE_HALT)
      obs_elem_judged[obs_verdict_seen.tag.elem] = 1'b1;
  end
end

function automatic int reset_scale_refusals();
  int count = 0;
  foreach (obs_reset_scale_sat[seq]) if (obs_reset_scale_sat[seq]) count++;
  return count;
endfunction

// ---------------------------------------------------------------------------
// Clean windows back to back
// ---------------------------------------------------------------------------
task automatic wait_accepts(input int count, input longint limit);
  int unsigned target = obs_accepts + count;
  longint      stop = cycle + limit;
  while (obs_accepts < target && cycle < stop) @(posedge clk);
  if (obs_accepts < target)
    fail($sformatf("only %0d of %0d accepted windows within %0d cycles",
                   count - (target - obs_accepts), count, limit));
endtask

// A switch halts the window open or in its tail guard when the framer stops,
// and the settle blank aborts a window opened within the tx_en delay after it.
// Every other clean window must pass.
function automatic void expect_switch_outcomes(input bit expect_switch);
  int served = 0;

  for (int seq = 0; seq < 256; seq++) begin
    int cause = obs_cause_by_seq[seq];
    int mark = nsd_elem_pkg::elem_switch_mark[seq];
    if (cause < 0 || cause == int'(CAUSE_NONE) || obs_reset_scale_sat[seq]) continue;
    expect_true((mark == 1 && cause == int'(CAUSE_HALT)) ||
                (mark == 2 && cause == int'(CAUSE_ABORT)), $sformatf(
                "window %0d rejected with %s away from a switch", seq, cause_name(cause)));
  end
  if (expect_switch) begin
    for (int e = 0; e < ELEMENTS; e++) if (nsd_elem_pkg::elem_accepts[e] != 0) served++;
    expect_true(nsd_elem_pkg::elem_switches != 0, "no switch in the round robin");
    expect_true(served > 1, $sformatf("accepted windows of only %0d element", served));
  end
endfunction

task automatic test_clean(input int log2n, input int windows);
  cfg.win_log2 = 5'(log2n);
  start_engine();
  if (ELEMENTS == 1) begin
    wait_verdicts(windows, (windows + 2) * window_cycles() + 20_000);
    expect_true(obs_accepts + reset_scale_refusals() == obs_verdicts, $sformatf(
                "%0d of %0d clean windows rejected, %0d of them at the reset phi scale",
                obs_verdicts - obs_accepts, obs_verdicts, reset_scale_refusals()));
    expect_true(reset_scale_refusals() <= ELEMENTS, $sformatf(
                "%0d windows refused at the reset phi scale", reset_scale_refusals()));
    expect_true(obs_back_to_back + 1 >= obs_verdicts, $sformatf(
                "only %0d of %0d windows back to back", obs_back_to_back, obs_verdicts - 1));
  end else begin
    wait_accepts(windows, (2 * windows + 4) * window_cycles() + 40_000);
    expect_switch_outcomes(windows > int'(cfg.dwell_results));
  end
  expect_true(obs_seq_breaks == 0, "verdicts out of order at the join");
endtask

// ---------------------------------------------------------------------------
// One rejection cause, from a limit or from the plant
// ---------------------------------------------------------------------------
task automatic test_limit(input int cause);
  case (cause)
    CAUSE_POWER_LOW:  cfg.pwr_min = '1;
    CAUSE_POWER_HIGH: cfg.pwr_max = POW_W'(1024);
    CAUSE_PAPR_LOW:   cfg.papr_min = 8'hF8;
    CAUSE_PAPR_HIGH:  cfg.papr_max = 8'h10;
    CAUSE_OCCUPANCY:  cfg.occ_min = '1;
    default:          fail("not a limit cause");
  endcase
  start_engine();
  wait_verdicts(4, 6 * window_cycles() + 20_000);
  expect_primary(cause, 1'b1);
  expect_true(obs_accepts == 0, "a window passed a limit that no window can meet");
endtask

task automatic test_plant_fault(input int cause);
  framer_t state;
  longint  n = window_cycles();

  if (cause == CAUSE_CLIP) cfg.papr_max = 8'hFF;
  start_engine();
  wait_verdicts(1, 3 * n + 20_000);
  wait_open_window(int'(n / 8), int'(n / 4), state, 2 * n);

  case (cause)
    CAUSE_CLIP:      void'(nsd_plant_fault("x_gain", 0, plant_cycle() + n / 4, n / 8, 3.0));
    CAUSE_GAIN_STEP: void'(nsd_plant_fault("gain_step", 0, plant_cycle() + n / 4 + 37, -1, -6.0));
    CAUSE_GAP:       void'(nsd_plant_fault("gap", 0, plant_cycle() + n / 4, n / 4, 0.0));
    default:         fail("not a plant cause");
  endcase

  wait_verdicts(3, 4 * n + 20_000);
  expect_primary(cause, 1'b0);
  expect_seq_cause(state.seq, cause, cause);
endtask

// adc_valid low for one cycle in the middle of a window
task automatic test_abort();
  framer_t state;
  longint  n = window_cycles();

  start_engine();
  wait_verdicts(1, 3 * n + 20_000);
  wait_open_window(int'(n / 2), int'(n / 2 + 8), state, 2 * n);
  adc_valid = 1'b0;
  @(posedge clk);
  #1 adc_valid = 1'b1;
  wait_verdicts(2, 3 * n + 20_000);
  expect_primary(CAUSE_ABORT, 1'b1);
  expect_seq_cause(state.seq, CAUSE_ABORT, CAUSE_ABORT);
endtask

// adc_valid low for one cycle inside the tail guard
task automatic test_tail();
  framer_t state;
  longint  n = window_cycles();

  cfg.guard_off = 8'd32;
  start_engine();
  wait_verdicts(1, 3 * n + 20_000);
  wait_tail(8, 24, state, 2 * n);
  adc_valid = 1'b0;
  @(posedge clk);
  #1 adc_valid = 1'b1;
  wait_verdicts(3, 4 * n + 20_000);
  expect_primary(CAUSE_TAIL, 1'b1);
  expect_seq_cause(state.seq - 1, CAUSE_TAIL, CAUSE_TAIL);
  expect_seq_cause(state.seq, CAUSE_ABORT, CAUSE_ABORT);
endtask

// tx_en falls inside the tail guard. The window enable follows tx_en through
// the same delay and falls later, so the guard sees the reject first.
task automatic test_tx_fall();
  framer_t state;
  longint  n = window_cycles();

  cfg.guard_off = 8'd64;
  start_engine();
  wait_verdicts(1, 3 * n + 20_000);
  wait_tail(40, 56, state, 2 * n);
  tx_en = 1'b0;
  wait_verdicts(2, 2 * n + 20_000);
  expect_seq_cause(state.seq - 1, CAUSE_TAIL, CAUSE_HALT);
  expect_seq_cause(state.seq, CAUSE_ABORT, CAUSE_HALT);
  cycles(2000);
  set_tx(1'b1);
  wait_verdicts(2, 3 * n + 20_000);
endtask

// A freeze during the tail guard halts the closed window and the open one
task automatic test_halt();
  framer_t state;
  longint  n = window_cycles();

  cfg.guard_off = 8'd255;
  start_engine();
  wait_verdicts(1, 3 * n + 20_000);
  wait_tail(240, 254, state, 2 * n);
  cfg.freeze = 1'b1;
  reg_write(REG_CTRL, ctrl_word());
  wait_verdicts(2, 2 * n + 20_000);
  expect_primary(CAUSE_HALT, 1'b1);
  expect_seq_cause(state.seq - 1, CAUSE_HALT, CAUSE_HALT);
  expect_seq_cause(state.seq, CAUSE_HALT, CAUSE_HALT);
  cfg.freeze = 1'b0;
  reg_write(REG_CTRL, ctrl_word());
  wait_verdicts(2, 3 * n + 20_000);
endtask

// ---------------------------------------------------------------------------
// Burst ending one pair before or one pair after the close
// ---------------------------------------------------------------------------
// pairs_after = 0 drops the window's last pair, 2 keeps the first pair after it
task automatic test_burst_end(input int pairs_after);
  framer_t state;
  longint  n = window_cycles();
  int      delay;
  int      wait_cycles;

  cfg.guard_off = 8'd16;
  start_engine();
  wait_verdicts(1, 3 * n + 20_000);
  wait_open_window(int'(n) - 160, int'(n) - 120, state, 2 * n);

  // The pair of the current cycle is pair count + 2 of the window
  delay = int'(cfg.tx_delay);
  wait_cycles = int'(n) - state.count + pairs_after - delay - 3;
  repeat (wait_cycles) @(posedge clk);
  #1 tx_en = 1'b0;
  wait_verdicts(pairs_after == 0 ? 1 : 2, 2 * n + 20_000);

  if (pairs_after == 0) begin
    expect_seq_cause(state.seq, CAUSE_ABORT, CAUSE_ABORT);
  end else begin
    expect_seq_cause(state.seq, CAUSE_TAIL, CAUSE_TAIL);
    expect_seq_cause(state.seq + 1, CAUSE_ABORT, CAUSE_ABORT);
  end
  cycles(2000);
  set_tx(1'b1);
  wait_verdicts(2, 3 * n + 20_000);
endtask

// ---------------------------------------------------------------------------
// Overrun at N = 16 in the reduced build
// ---------------------------------------------------------------------------
task automatic test_overrun();
  if (LOG2N_LOW != LOG2N_MIN_SMALL) begin
    fail("the overrun test needs the reduced build");
    return;
  end
  cfg.win_log2  = 5'(LOG2N_MIN_SMALL);
  cfg.guard_off = 8'd4;
  cfg.occ_min   = '0;
  cfg.papr_min  = '0;
  cfg.papr_max  = '1;
  cfg.gain_tol  = '1;
  cfg.clip_frac = '1;
  start_engine();
  wait_verdicts(400, 40_000);
  expect_true(obs_overruns != 0, "no overrun at N = 16");
  expect_true(obs_seq_breaks == 0, "verdicts out of order at the join or not one per window");
  expect_true(obs_snapshots != 0, "no snapshot captured at N = 16");
endtask

// ---------------------------------------------------------------------------
// DC offset steps on every rail
// ---------------------------------------------------------------------------
// The estimate of a -12 dBFS rail at a 256-pair time constant has a standard
// deviation of about 4 counts. The checker compares it exactly with the model.
localparam int DC_TOLERANCE = 14;

task automatic test_dc_steps();
  longint      n = window_cycles();
  longint      now;
  int unsigned estimate;
  int          expected            [RAILS] = '{40, 25, -35, -60};
  reg_addr_t   address;

  cfg.dc_shift = 5'd8;
  start_engine();
  wait_verdicts(1, 3 * n + 20_000);
  now = plant_cycle();
  for (int rail = 0; rail < RAILS; rail++) begin
    void'(nsd_plant_fault("dc_jump", rail, now + (rail + 1) * 2500, -1, real'(expected[rail])));
  end
  wait_verdicts(12, 14 * n + 40_000);

  // The last step plus twelve time constants, however many windows a switch cut
  while (plant_cycle() < now + RAILS * 2500 + 12 * (1 << cfg.dc_shift)) @(posedge clk);
  expect_true(obs_accepts != 0, "no window accepted with DC offsets");
  if (ELEMENTS > 1) expect_switch_outcomes(1'b0);

  for (int rail = 0; rail < RAILS; rail++) begin
    address = REG_DC_EST_REF_I + reg_addr_t'(rail);
    reg_read(address, estimate);
    expect_true($signed(10'(estimate)) >= expected[rail] - DC_TOLERANCE && $signed(10'(estimate)
                ) <= expected[rail] + DC_TOLERANCE, $sformatf(
                "DC estimate of rail %0d reads %0d, offset is %0d",
                rail,
                $signed(
                    10'(estimate)
                ),
                expected[rail]
                ));
  end
endtask

// ---------------------------------------------------------------------------
// Reset in mid-window, then an access and a pair in the first cycle after
// ---------------------------------------------------------------------------
task automatic test_reset_mid_window();
  framer_t     state;
  longint      n = window_cycles();
  int unsigned id;

  start_engine();
  wait_verdicts(1, 3 * n + 20_000);
  wait_open_window(int'(n / 2), int'(n / 2 + 16), state, 2 * n);

  // Reset asserted between edges, pairs keep arriving throughout
  #(CLK_HALF * 0.7);
  rst_n = 1'b0;
  cycles(5);
  // The internal reset ends at the second edge, and the third edge is the
  // first to accept an input, so the frame starts right after it.
  #1 rst_n = 1'b1;
  repeat (RESET_SYNC_CYCLES) @(posedge clk);
  #1;
  expect_true(core_rst_n_sync === 1'b1, "reset not released two cycles after the pin");
  @(posedge clk);
  u_spi.fixed_phase = 1'b1;
  reg_read(REG_ID, id);
  u_spi.fixed_phase = 1'b0;
  expect_true(id == ID_VALUE, $sformatf("ID reads 0x%04h in the first access after reset", id));

  scoreboard_clear();
  cfg.enable = '0;
  start_engine();
  wait_verdicts(3, 5 * n + 20_000);
  expect_true(obs_accepts != 0, "no window accepted after reset");
endtask

// ---------------------------------------------------------------------------
// Read-back of every configuration register
// ---------------------------------------------------------------------------
typedef struct {
  reg_addr_t address;
  int        width;
} reg_field_t;

function automatic void config_fields(ref reg_field_t fields[$]);
  fields = '{
      '{REG_SCRATCH, 16},
      '{REG_LOAD_GUARD, 8},
      '{REG_IRQ_ENABLE, IRQ_W},
      '{REG_DC_EN, 1},
      '{REG_DC_SHIFT, 5},
      '{REG_RAIL_MARGIN, 6},
      '{REG_TX_DELAY, 6},
      '{REG_GUARD_ON, 8},
      '{REG_GUARD_OFF, 8},
      '{REG_SETTLE_CYCLES, 10},
      '{REG_WIN_LOG2, 5},
      '{REG_PAPR_MIN, 8},
      '{REG_PAPR_MAX, 8},
      '{REG_CLIP_FRAC, 16},
      '{REG_HIST_SHIFT, 5},
      '{REG_OCC_BIN, HIST_BIN_W},
      '{REG_GAIN_TOL, 8},
      '{REG_BLOCK_TOL, 8},
      '{REG_GAP_RUN, 10},
      '{REG_DC_LIMIT, 16},
      '{REG_CREST_MIN, 8},
      '{REG_LEVEL_TOL, 8},
      '{REG_PWR_MIN, POW_W},
      '{REG_PWR_MAX, POW_W},
      '{REG_OCC_MIN, COUNT_W},
      '{REG_GAP_FLOOR, POW_W},
      '{REG_DET_TAU, 16},
      '{REG_RESID_MAX, 16},
      '{REG_JAC_TAU, 16},
      '{REG_RESID_REF_LOG2, 3},
      '{REG_RESID_REF_GAIN_LOG2, 3},
      '{REG_POOR_FIT_RESEED, 8},
      '{REG_CODE_MIN_I, CODE_W},
      '{REG_CODE_MAX_I, CODE_W},
      '{REG_CODE_MIN_Q, CODE_W},
      '{REG_CODE_MAX_Q, CODE_W},
      '{REG_STEP_MAX, 4},
      '{REG_DELTA_LOG2, 3},
      '{REG_IDENT_AVG_LOG2, 3},
      '{REG_MU_ADAPT_LOG2, 3},
      '{REG_MU_TRACK_LOG2, 3},
      '{REG_MU_HALVE_UPDATES, 8},
      '{REG_TRACK_HYST, CODE_FRAC - 1},
      '{REG_GOOD_THRESH, 16},
      '{REG_TRACK_COUNT, 8},
      '{REG_CONV_FILT_LOG2, 3},
      '{REG_SAVE_COUNT, 8},
      '{REG_IDENT_HOLDOFF, 8},
      '{REG_WD_GAIN_LOG2, 4},
      '{REG_WD_COUNT, 8},
      '{REG_ADAPT_LIMIT, 8},
      '{REG_WD_FLOOR, METRIC_W},
      '{REG_WD_FLOOR_F, 16},
      '{REG_DWELL_RESULTS, 8},
      '{REG_DWELL_WINDOWS, 8},
      '{REG_SKEW_EN, 1},
      '{REG_SKEW_AVG_LOG2, 3},
      '{REG_SKEW_MARGIN, RHO2_W},
      '{REG_SKEW_BUDGET, 6}
  };
  for (int element = 0; element < ELEMENTS; element++) begin
    fields.push_back('{REG_START_BASE + reg_addr_t'(element) * REG_START_STRIDE + START_I_OFFSET,
                     CODE_W});
    fields.push_back('{REG_START_BASE + reg_addr_t'(element) * REG_START_STRIDE + START_Q_OFFSET,
                     CODE_W});
    fields.push_back('{REG_SKEW_START_BASE + reg_addr_t'(element), SKEW_W});
  end
endfunction

task automatic test_reg_readback();
  reg_field_t  fields [$];
  int unsigned written[$];
  int unsigned value;
  int unsigned mask;

  config_fields(fields);

  // Write all, then read all, so that aliased addresses show
  foreach (fields[index]) begin
    mask  = fields[index].width >= 32 ? 32'hFFFF_FFFF : (32'h1 << fields[index].width) - 1;
    value = nsd_random_range(32'hFFFF_FFFF, 0) & mask;
    written.push_back(value);
    reg_write(fields[index].address, value);
  end
  foreach (fields[index]) begin
    reg_read(fields[index].address, value);
    expect_true(
        value == written[index], $sformatf(
        "register 0x%04h reads 0x%0h, written 0x%0h", fields[index].address, value, written[index]
        ));
  end

  // Inverted pattern
  foreach (fields[index]) begin
    mask = fields[index].width >= 32 ? 32'hFFFF_FFFF : (32'h1 << fields[index].width) - 1;
    written[index] = ~written[index] & mask;
    reg_write(fields[index].address, written[index]);
  end
  foreach (fields[index]) begin
    reg_read(fields[index].address, value);
    expect_true(
        value == written[index], $sformatf(
        "register 0x%04h reads 0x%0h, written 0x%0h", fields[index].address, value, written[index]
        ));
  end

  reg_read(REG_ID, value);
  expect_true(value == ID_VALUE, $sformatf("ID reads 0x%04h", value));
  reg_read(REG_VERSION, value);
  expect_true(value == VERSION_VALUE, $sformatf("version reads 0x%04h", value));
  reg_read(REG_BUILD, value);
  expect_true(
      value[BUILD_ELEMENTS_LSB+:BUILD_ELEMENTS_W] == ELEMENTS &&
                value[BUILD_LOG2N_LOW_LSB+:BUILD_LOG2N_LOW_W] == LOG2N_LOW,
      $sformatf("build register reads 0x%04h", value));
endtask

// ---------------------------------------------------------------------------
// Constant envelope, which no crest-factor limit lets through
// ---------------------------------------------------------------------------
task automatic test_const_env();
  longint n = window_cycles();

  start_engine();
  wait_verdicts(1, 3 * n + 20_000);
  void'(nsd_plant_fault("const_env", 0, plant_cycle() + n / 2, 3 * n, 0.25));
  wait_verdicts(4, 5 * n + 20_000);
  expect_primary(CAUSE_PAPR_LOW, 1'b0);
endtask

// ---------------------------------------------------------------------------
// Reset during an SPI frame and in mid-traffic
// ---------------------------------------------------------------------------
task automatic test_reset_mid_frame();
  int unsigned value;
  longint      n = window_cycles();

  start_engine();
  wait_verdicts(1, 3 * n + 20_000);
  fork
    reg_write(REG_SCRATCH, 16'h5A5A);
    begin
      cycles(60);
      reset_pulse(4);
    end
  join
  reg_read(REG_SCRATCH, value);
  expect_true(value == 0, $sformatf("SCRATCH reads 0x%04h after a frame cut by reset", value));
  reg_write(REG_SCRATCH, 16'h1234);
  reg_read(REG_SCRATCH, value);
  expect_true(value == 16'h1234, $sformatf("SCRATCH reads 0x%04h, written 0x1234", value));

  scoreboard_clear();
  cfg.enable = '0;
  start_engine();
  wait_verdicts(3, 5 * n + 20_000);
endtask

// ---------------------------------------------------------------------------
// Telemetry hold on the last verdict, the statistics and the histogram
// ---------------------------------------------------------------------------
task automatic test_tlm_hold();
  longint      n = window_cycles();
  int unsigned value;
  int          tag;
  int          stats               [       10];
  int          hist_counts         [HIST_BINS];
  reg_data_t   words               [        $];
  int unsigned expected_verdict;
  int unsigned expected_seq;
  int unsigned expected_mask;
  win_tag_t    last_tag;

  start_engine();
  wait_verdicts(3, 5 * n + 20_000);
  drain();

  // Model state of the last verdict before the hold
  nsd_obs_stats(tag, stats[0], stats[1], stats[2], stats[3], stats[4], stats[5], stats[6], stats[7],
                stats[8], stats[9]);
  foreach (hist_counts[bin]) hist_counts[bin] = nsd_obs_hist(bin);
  last_tag = win_tag_t'(obs_last_tag);
  expected_seq = last_tag.seq | (int'(last_tag.phi_shift) << VERDICT_SEQ_PHI_SHIFT_LSB);
  expected_mask = obs_last_mask;
  expected_verdict = obs_last_accept | (obs_last_cause << VERDICT_CAUSE_LSB) |
        (int'(last_tag.elem) << VERDICT_ELEM_LSB) | (int'(last_tag.log2n) << VERDICT_LOG2N_LSB);

  cfg.tlm_hold = 1'b1;
  reg_write(REG_CTRL, ctrl_word());
  set_tx(1'b1);
  wait_verdicts(3, 5 * n + 20_000);

  reg_read(REG_VERDICT, value);
  expect_true(value == expected_verdict, $sformatf(
              "VERDICT reads 0x%04h under hold, expected 0x%04h", value, expected_verdict));
  reg_read(REG_VERDICT_SEQ, value);
  expect_true(value == expected_seq, $sformatf(
              "VERDICT_SEQ reads %0d under hold, expected %0d", value, expected_seq));
  reg_read(REG_CAUSE_MASK, value);
  expect_true(value == (expected_mask & 'hFFFF), $sformatf(
              "CAUSE_MASK reads 0x%04h under hold, expected 0x%04h", value,
              expected_mask & 'hFFFF));
  reg_read(REG_CAUSE_MASK_HI, value);
  expect_true(value == expected_mask >> CAUSE_MASK_LOW_W, $sformatf(
              "CAUSE_MASK_HI reads 0x%04h under hold, expected 0x%04h", value,
              expected_mask >> CAUSE_MASK_LOW_W));
  reg_read(REG_GAIN_DEV_MAX, value);
  expect_true($signed(value[7:0]) == stats[9], $sformatf(
              "GAIN_DEV_MAX reads %0d under hold, expected %0d", $signed(value[7:0]), stats[9]));
  reg_read(REG_PWR_X, value);
  expect_true(value == stats[0], $sformatf("PWR_X reads %0d, expected %0d", value, stats[0]));
  reg_read(REG_PWR_Y, value);
  expect_true(value == stats[1], $sformatf("PWR_Y reads %0d, expected %0d", value, stats[1]));
  reg_read(REG_PEAK_X, value);
  expect_true(value == stats[2], $sformatf("PEAK_X reads %0d, expected %0d", value, stats[2]));
  reg_read(REG_CLIP_PAIR, value);
  expect_true(value == stats[7], $sformatf("CLIP_PAIR reads %0d, expected %0d", value, stats[7]));
  reg_read(REG_OCC_COUNT, value);
  expect_true(value == stats[8], $sformatf("OCC_COUNT reads %0d, expected %0d", value, stats[8]));
  for (int rail = 0; rail < RAILS; rail++) begin
    reg_read(REG_CLIP_RAIL + reg_addr_t'(2 * rail), value);
    expect_true(value == stats[3+rail], $sformatf(
                "CLIP_RAIL(%0d) reads %0d, expected %0d", rail, value, stats[3+rail]));
  end

  u_spi.read(REG_HIST_BASE, 2 * HIST_BINS, words);
  foreach (hist_counts[bin]) begin
    value = {words[2*bin+1], words[2*bin]};
    expect_true(value == hist_counts[bin], $sformatf(
                "histogram bin %0d reads %0d under hold, expected %0d", bin, value, hist_counts[bin]
                ));
  end

  // Released, the registers follow again
  cfg.tlm_hold = 1'b0;
  reg_write(REG_CTRL, ctrl_word());
  wait_verdicts(2, 4 * n + 20_000);
  drain();
  reg_read(REG_VERDICT_SEQ, value);
  last_tag = win_tag_t'(obs_last_tag);
  expected_seq = last_tag.seq | (int'(last_tag.phi_shift) << VERDICT_SEQ_PHI_SHIFT_LSB);
  expect_true(value == expected_seq, $sformatf(
              "VERDICT_SEQ reads 0x%04h after the hold, expected 0x%04h", value, expected_seq));
endtask

// ---------------------------------------------------------------------------
// Seeded mix of faults, gaps and register writes under traffic
// ---------------------------------------------------------------------------
task automatic test_obs_random(input int events);
  int     pick;
  int     length;
  int     low_log2n = LOG2N_LOW == LOG2N_MIN ? 10 : 4;
  longint now;

  cfg.win_log2 = 5'(low_log2n);
  cfg.guard_off = 8'd24;
  cfg.gain_tol = 8'd16;
  cfg.boundary_load_en = 1'b1;

  // Segments of two pairs fail the gain and gap tests on any OFDM signal
  if (LOG2N_LOW != LOG2N_MIN) begin
    cfg.gain_tol  = '1;
    cfg.gap_floor = '0;
    cfg.occ_min   = '0;
    cfg.papr_min  = '0;
    cfg.papr_max  = '1;
  end
  start_engine();

  repeat (events) begin
    cycles(nsd_random_range(50, 4 * (1 << low_log2n)));
    now  = plant_cycle();
    pick = nsd_random_range(0, 12);
    case (pick)
      0: begin
        length = nsd_random_range(1, 3);
        #1 adc_valid = 1'b0;
        cycles(length);
        #1 adc_valid = 1'b1;
      end
      1: begin
        set_tx(1'b0);
        cycles(nsd_random_range(1, 400));
        set_tx(1'b1);
      end
      2:
      void'(nsd_plant_fault(
          "gain_step", 0, now, nsd_random_range(20, 3000), real'(nsd_random_range(0, 12)) - 6.0
      ));
      3:
      void'(nsd_plant_fault(
          "dc_jump", nsd_random_range(0, 3), now, -1, real'(nsd_random_range(0, 120)) - 60.0
      ));
      4:
      void'(nsd_plant_fault(
          "x_gain", 0, now, nsd_random_range(5, 300), 1.5 + real'(nsd_random_range(0, 20)) / 10.0
      ));
      5: void'(nsd_plant_fault("gap", 0, now, nsd_random_range(10, 600), 0.0));
      6: void'(nsd_plant_fault("const_env", 0, now, nsd_random_range(100, 3000), 0.25));
      7: begin
        cfg.win_log2 = 5'(low_log2n + nsd_random_range(0, 1));
        reg_write(REG_WIN_LOG2, cfg.win_log2);
      end
      8: begin
        cfg.guard_off = 8'(nsd_random_range(0, 255));
        reg_write(REG_GUARD_OFF, cfg.guard_off);
        cfg.settle_cycles = 10'(nsd_random_range(0, 200));
        reg_write(REG_SETTLE_CYCLES, cfg.settle_cycles);
      end
      9: begin
        cfg.pwr_min = POW_W'(nsd_random_range(0, 20000));
        reg_write(REG_PWR_MIN, cfg.pwr_min);
        cfg.gap_floor = POW_W'(nsd_random_range(0, 4000));
        reg_write(REG_GAP_FLOOR, cfg.gap_floor);
      end
      11: begin
        cfg.tx_delay = 6'(nsd_random_range(0, 63));
        reg_write(REG_TX_DELAY, cfg.tx_delay);
      end
      10: begin
        cfg.freeze = 1'b1;
        reg_write(REG_CTRL, ctrl_word());
        cycles(nsd_random_range(10, 1000));
        cfg.freeze = 1'b0;
        reg_write(REG_CTRL, ctrl_word());
      end
      default: begin
        @(posedge clk);
        #1 load_strobe = 1'b1;
        @(posedge clk);
        #1 load_strobe = 1'b0;
      end
    endcase
  end

  expect_true(obs_accepts != 0, "no window accepted in the random mix");
  expect_true(obs_verdicts > obs_accepts, "no window rejected in the random mix");
endtask

// ---------------------------------------------------------------------------
// Reset values as documented, unmapped addresses and locked writes
// ---------------------------------------------------------------------------
typedef struct {
  reg_addr_t   address;
  int unsigned value;
} reg_reset_t;

task automatic test_reg_reset_values();
  reg_reset_t documented[$];
  int unsigned value;
  reg_addr_t element_base;

  documented = '{
      '{REG_ID, 16'h4E53},
      '{REG_VERSION, 16'h0101},
      '{REG_SCRATCH, 0},
      '{REG_CTRL, 0},
      '{REG_LOAD_GUARD, 16},
      '{REG_ERROR, 0},
      '{REG_IRQ_STATUS, 0},
      '{REG_IRQ_ENABLE, 0},
      '{REG_STARVE_LIMIT, 256},
      '{REG_DC_EN, 1},
      '{REG_DC_SHIFT, 12},
      '{REG_RAIL_MARGIN, 2},
      '{REG_TX_DELAY, 0},
      '{REG_GUARD_ON, 16},
      '{REG_GUARD_OFF, 16},
      '{REG_SETTLE_CYCLES, 64},
      '{REG_WIN_LOG2, 10},
      '{REG_PAPR_MIN, 'h10},
      '{REG_PAPR_MAX, 'h80},
      '{REG_CLIP_FRAC, 'h100},
      '{REG_HIST_SHIFT, 11},
      '{REG_OCC_BIN, 1},
      '{REG_GAIN_TOL, 32},
      '{REG_PWR_MIN, 256},
      '{REG_PWR_MAX, 'h20000},
      '{REG_OCC_MIN, 16},
      '{REG_GAP_FLOOR, 64},
      '{REG_DET_TAU, 'h400},
      '{REG_RESID_MAX, 'h80},
      '{REG_JAC_TAU, 'h1000},
      '{REG_CODE_MIN_I, 0},
      '{REG_CODE_MAX_I, 255},
      '{REG_CODE_MIN_Q, 0},
      '{REG_CODE_MAX_Q, 255},
      '{REG_STEP_MAX, 15},
      '{REG_DELTA_LOG2, 3},
      '{REG_IDENT_AVG_LOG2, 3},
      '{REG_MU_ADAPT_LOG2, 0},
      '{REG_MU_TRACK_LOG2, 6},
      '{REG_MU_HALVE_UPDATES, 4},
      '{REG_TRACK_HYST, 'h400},
      '{REG_GOOD_THRESH, 'h900},
      '{REG_TRACK_COUNT, 4},
      '{REG_SAVE_COUNT, 8},
      '{REG_IDENT_HOLDOFF, 16},
      '{REG_WD_GAIN_LOG2, 2},
      '{REG_WD_COUNT, 3},
      '{REG_ADAPT_LIMIT, 255},
      '{REG_WD_FLOOR, 'h40000},
      '{REG_DWELL_RESULTS, 8},
      '{REG_DWELL_WINDOWS, 32},
      '{REG_SKEW_EN, 0},
      '{REG_SKEW_AVG_LOG2, 2},
      '{REG_SKEW_MARGIN, 'h10},
      '{REG_SKEW_BUDGET, 16},
      '{REG_OBS_SKEW, 32}
  };
  for (int element = 0; element < ELEMENTS; element++) begin
    element_base = REG_ELEM_BASE + reg_addr_t'(element) * REG_ELEM_STRIDE;
    documented.push_back('{REG_START_BASE + reg_addr_t'(element) * REG_START_STRIDE, 128});
    documented.push_back('{REG_START_BASE + reg_addr_t'(element) * REG_START_STRIDE + 1, 128});
    documented.push_back('{REG_SKEW_START_BASE + reg_addr_t'(element), 32});
    documented.push_back('{element_base + ELEM_DAC_I_OFFSET, 128});
    documented.push_back('{element_base + ELEM_DAC_Q_OFFSET, 128});
    documented.push_back('{element_base + ELEM_SKEW_CODE_OFFSET, 32});
  end

  // Unmapped words and elements the build does not have read 0
  documented.push_back('{14'h0004, 0});
  documented.push_back('{14'h01FF, 0});
  documented.push_back('{14'h3FFF, 0});
  if (ELEMENTS == 1) begin
    documented.push_back('{REG_START_BASE + REG_START_STRIDE, 0});
    documented.push_back('{REG_ELEM_BASE + REG_ELEM_STRIDE + ELEM_DAC_I_OFFSET, 0});
  end

  foreach (documented[index]) begin
    reg_read(documented[index].address, value);
    expect_true(value == documented[index].value, $sformatf(
                "register 0x%04h reads 0x%0h after reset, documented 0x%0h",
                documented[index].address,
                value,
                documented[index].value
                ));
  end

  // A bound written while an element is enabled is dropped and flagged
  cfg.enable = 1;
  reg_write(REG_CTRL, ctrl_word());
  reg_write(REG_CODE_MAX_I, 200);
  reg_read(REG_CODE_MAX_I, value);
  expect_true(value == 255, $sformatf("locked CODE_MAX_I took a write, reads %0d", value));
  reg_read(REG_ERROR, value);
  expect_true(value[ERROR_LOCKED_WRITE_BIT] == 1'b1, "ERROR.LOCKED_WRITE not set");
  reg_write(REG_ERROR, 1 << ERROR_LOCKED_WRITE_BIT);
  reg_read(REG_ERROR, value);
  expect_true(value == 0, "ERROR.LOCKED_WRITE not cleared by writing 1");
  cfg.enable = 0;
  reg_write(REG_CTRL, ctrl_word());
  reg_write(REG_CODE_MAX_I, 200);
  reg_read(REG_CODE_MAX_I, value);
  expect_true(value == 200, $sformatf("CODE_MAX_I reads %0d after an unlocked write", value));
endtask

// ---------------------------------------------------------------------------
// Dispatch
// ---------------------------------------------------------------------------
task automatic run_obs_test(input string name, output bit known);
  known = 1'b1;
  nsd_random_seed(seed);
  case (name)
    "clean_1k":          test_clean(10, 12);
    "clean_16k":         test_clean(14, 4);
    "reject_power_low":  test_limit(CAUSE_POWER_LOW);
    "reject_power_high": test_limit(CAUSE_POWER_HIGH);
    "reject_papr_low":   test_limit(CAUSE_PAPR_LOW);
    "reject_papr_high":  test_limit(CAUSE_PAPR_HIGH);
    "reject_occupancy":  test_limit(CAUSE_OCCUPANCY);
    "reject_clip":       test_plant_fault(CAUSE_CLIP);
    "reject_gain_step":  test_plant_fault(CAUSE_GAIN_STEP);
    "reject_gap":        test_plant_fault(CAUSE_GAP);
    "reject_abort":      test_abort();
    "reject_tail":       test_tail();
    "reject_halt":       test_halt();
    "reject_tx_fall":    test_tx_fall();
    "burst_end_before":  test_burst_end(0);
    "burst_end_after":   test_burst_end(2);
    "overrun_n16":       test_overrun();
    "dc_steps":          test_dc_steps();
    "reset_mid_window":  test_reset_mid_window();
    "reset_mid_frame":   test_reset_mid_frame();
    "reject_const_env":  test_const_env();
    "tlm_hold":          test_tlm_hold();
    "obs_random":        test_obs_random(150);
    "reg_readback":      test_reg_readback();
    "reg_reset_values":  test_reg_reset_values();
    default:             known = 1'b0;
  endcase
endtask
