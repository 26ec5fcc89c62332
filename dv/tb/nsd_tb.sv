// =============================================================================
// nsd_tb.sv
// Top-level testbench of both builds
// =============================================================================

`timescale 1ns / 1ps

`ifndef NSD_TB_ELEMENTS
`define NSD_TB_ELEMENTS 1
`endif

`ifndef NSD_TB_LOG2N_LOW
`define NSD_TB_LOG2N_LOW 10
`endif

module nsd_tb;
  import nsd_pkg::*;
  import nsd_reg_pkg::*;
  import nsd_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Build and timing
  // ---------------------------------------------------------------------------
  localparam int ELEMENTS = `NSD_TB_ELEMENTS;
  localparam int LOG2N_LOW = `NSD_TB_LOG2N_LOW;
  localparam real CLK_HALF = 6.25;
  localparam longint DEFAULT_MAX_CYCLES = 3_000_000;
  localparam int RESET_SYNC_CYCLES = 2;

  // ---------------------------------------------------------------------------
  // Clock, reset and ports
  // ---------------------------------------------------------------------------
  logic                               clk;
  logic                               rst_n;
  logic                               adc_valid;
  sample_t                            ref_i;
  sample_t                            ref_q;
  sample_t                            obs_i;
  sample_t                            obs_q;
  logic                               tx_en;
  logic                               load_strobe;
  logic    [ELEMENTS-1:0][CODE_W-1:0] dac_i;
  logic    [ELEMENTS-1:0][CODE_W-1:0] dac_q;
  logic    [ELEMENTS-1:0]             dac_load;
  logic    [  ELEM_W-1:0]             obs_sel;
  logic    [  SKEW_W-1:0]             obs_skew;
  logic                               spi_sclk;
  logic                               spi_cs_n;
  logic                               spi_mosi;
  logic                               spi_miso;
  logic                               spi_miso_oe;
  logic                               irq;
  logic                               core_rst_n_sync;
  cfg_t                               core_cfg;

  initial clk = 1'b0;
  always #(CLK_HALF) clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  if (ELEMENTS == 4) begin : g_dpd4
    nsd_dpd4 #(
        .LOG2N_LOW(LOG2N_LOW)
    ) u_dut (
        .clk        (clk),
        .rst_n      (rst_n),
        .adc_valid  (adc_valid),
        .ref_i      (ref_i),
        .ref_q      (ref_q),
        .obs_i      (obs_i),
        .obs_q      (obs_q),
        .tx_en      (tx_en),
        .load_strobe(load_strobe),
        .dac_i      (dac_i),
        .dac_q      (dac_q),
        .dac_load   (dac_load),
        .obs_sel    (obs_sel),
        .obs_skew   (obs_skew),
        .spi_sclk   (spi_sclk),
        .spi_cs_n   (spi_cs_n),
        .spi_mosi   (spi_mosi),
        .spi_miso   (spi_miso),
        .spi_miso_oe(spi_miso_oe),
        .irq        (irq)
    );
    assign core_rst_n_sync = u_dut.u_core.rst_n_sync;
    assign core_cfg = u_dut.u_core.regs_cfg;
  end else begin : g_dpd1
    nsd_dpd1 #(
        .LOG2N_LOW(LOG2N_LOW)
    ) u_dut (
        .clk        (clk),
        .rst_n      (rst_n),
        .adc_valid  (adc_valid),
        .ref_i      (ref_i),
        .ref_q      (ref_q),
        .obs_i      (obs_i),
        .obs_q      (obs_q),
        .tx_en      (tx_en),
        .load_strobe(load_strobe),
        .dac_i      (dac_i),
        .dac_q      (dac_q),
        .dac_load   (dac_load),
        .obs_skew   (obs_skew),
        .spi_sclk   (spi_sclk),
        .spi_cs_n   (spi_cs_n),
        .spi_mosi   (spi_mosi),
        .spi_miso   (spi_miso),
        .spi_miso_oe(spi_miso_oe),
        .irq        (irq)
    );
    assign obs_sel = '0;
    assign core_rst_n_sync = u_dut.u_core.rst_n_sync;
    assign core_cfg = u_dut.u_core.regs_cfg;
  end

  // ---------------------------------------------------------------------------
  // Plant, stepped once per clock
  // ---------------------------------------------------------------------------
  int     plant_ref_i;
  int     plant_ref_q;
  int     plant_obs_i;
  int     plant_obs_q;
  bit     plant_ready;
  longint cycle;

  int     plant_dac  [3*ELEMENTS];
  int     plant_words[4];

  // One DPI call a cycle, because each argument of a call costs more than the
  // plant's own step
  import "DPI-C" function void nsd_plant_cycle(
    input  int elements,
    input  int dac     [3*ELEMENTS],
    input  int obs_sel,
    input  int obs_skew,
    output int words   [4]
  );

  // The plant takes no load or switch move while rst_n is low. From a random
  // start state the reset synchronizer may already read low, so the core's
  // flops see no reset edge and hold random values up to the first clock edge.
  always @(posedge clk) begin
    if (plant_ready) begin
      for (int element = 0; element < ELEMENTS; element++) begin
        plant_dac[3*element]   = int'(dac_i[element]);
        plant_dac[3*element+1] = int'(dac_q[element]);
        plant_dac[3*element+2] = int'(dac_load[element] === 1'b1 && rst_n === 1'b1);
      end
      nsd_plant_cycle(ELEMENTS, plant_dac, rst_n === 1'b1 ? int'(obs_sel) : 0, int'(obs_skew),
                      plant_words);
      plant_ref_i = plant_words[0];
      plant_ref_q = plant_words[1];
      plant_obs_i = plant_words[2];
      plant_obs_q = plant_words[3];
    end
    ref_i <= sample_t'(plant_ref_i);
    ref_q <= sample_t'(plant_ref_q);
    obs_i <= sample_t'(plant_obs_i);
    obs_q <= sample_t'(plant_obs_q);
    cycle <= cycle + 1;
  end

  // ---------------------------------------------------------------------------
  // SPI master
  // ---------------------------------------------------------------------------
  nsd_tb_spi u_spi (
      .spi_sclk   (spi_sclk),
      .spi_cs_n   (spi_cs_n),
      .spi_mosi   (spi_mosi),
      .spi_miso   (spi_miso),
      .spi_miso_oe(spi_miso_oe)
  );

  // ---------------------------------------------------------------------------
  // Port checks
  // ---------------------------------------------------------------------------
  for (genvar element = 0; element < ELEMENTS; element++) begin : g_dac_check
    dac_changes_with_load :
    assert property (@(posedge clk) disable iff (!rst_n) !$stable(
        dac_i[element]
    ) || !$stable(
        dac_q[element]
    ) |-> dac_load[element])
    else begin
      tb_errors++;
      $error("element %0d DAC codes changed without dac_load", element);
    end
  end

  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {dac_i, dac_q, dac_load, obs_sel, obs_skew, spi_miso_oe, irq}
  ))
  else begin
    tb_errors++;
    $error("unknown value on an output port");
  end

  // ---------------------------------------------------------------------------
  // Cycle watchdog
  // ---------------------------------------------------------------------------
  string  test_name;
  string  build_name;
  longint max_cycles;

  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      $display("TEST FAILED %s_%s cycle watchdog after %0d cycles", test_name, build_name, cycle);
      $fatal(1, "cycle watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Test helpers
  // ---------------------------------------------------------------------------
  cfg_t cfg;
  int seed;
  bit test_failed;
  string failure;

  task automatic cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic void fail(input string reason);
    if (!test_failed) failure = reason;
    test_failed = 1'b1;
    $error("%s: %s", test_name, reason);
  endfunction

  function automatic void expect_true(input bit condition, input string reason);
    if (!condition) fail(reason);
  endfunction

  // Stop transmitting and let the solver, the controller and a Jacobian job end
  localparam int DRAIN_CYCLES = 3000;

  task automatic drain();
    set_tx(1'b0);
    cycles(DRAIN_CYCLES);
  endtask

  // Statuses of window results, the Jacobian job statuses excepted
  localparam res_status_e WINDOW_STATUSES[5] = '{
      RES_OK, RES_SINGULAR, RES_RANGE, RES_RESIDUAL, RES_BLOCK_STEP
  };

  // Event counters against the model's outcomes, with the engine idle
  task automatic check_counters();
    int unsigned value;
    int unsigned solved;

    reg_read(REG_CNT_WINDOWS, value);
    expect_true(value == obs_verdicts, $sformatf(
                "CNT_WINDOWS reads %0d, %0d windows opened", value, obs_verdicts));
    reg_read(REG_CNT_OUTCOMES, value);
    expect_true(value == obs_verdicts, $sformatf(
                "CNT_OUTCOMES reads %0d, %0d verdicts", value, obs_verdicts));
    reg_read(REG_CNT_ACCEPTS, value);
    expect_true(value == obs_accepts, $sformatf(
                "CNT_ACCEPTS reads %0d, %0d accepted", value, obs_accepts));
    for (int cause = 1; cause < CAUSES; cause++) begin
      reg_read(reg_cause_counter(cause), value);
      expect_true(value == obs_cause_count[cause], $sformatf(
                  "CNT_CAUSE(%0d) reads %0d, %0d verdicts", cause, value, obs_cause_count[cause]));
    end
    solved = 0;
    foreach (WINDOW_STATUSES[index]) begin
      reg_read(REG_CNT_STATUS_BASE + reg_addr_t'(2 * int'(WINDOW_STATUSES[index])), value);
      solved += value;
    end
    expect_true(solved == obs_accepts, $sformatf(
                "CNT_STATUS of the window statuses add up to %0d, %0d accepted", solved,
                obs_accepts));
  endtask

  task automatic finish_test();
    drain();
    check_counters();
    foreach (obs_field_errors[key]) begin
      $display("mismatch %s: %0d cycles from cycle %0d", key, obs_field_errors[key],
               obs_field_first[key]);
    end
    for (int cause = 0; cause < CAUSES; cause++) begin
      if (obs_cause_count[cause] != 0) begin
        $display("outcome %s: %0d windows, %0d by this cause alone", cause_name(cause),
                 obs_cause_count[cause], obs_only_count[cause]);
      end
    end
    if (obs_mismatches != 0 && !test_failed) begin
      fail($sformatf("%0d observation path mismatches", obs_mismatches));
    end
    if (tb_errors != 0 && !test_failed) fail($sformatf("%0d port check failures", tb_errors));
    if (u_spi.miso_faults != 0 && !test_failed) fail("MISO not driven during read data");
    if (nsd_obs_errors() != 0 && !test_failed)
      fail("the reference model found its inputs inconsistent");
    if (nsd_plant_errors() != 0 && !test_failed) fail("the plant refused a setting or a fault");
    $display("summary %s_%s: %0d cycles, %0d verdicts, %0d accepted, %0d snapshots, %0d overruns",
             test_name, build_name, cycle, obs_verdicts, obs_accepts, obs_snapshots, obs_overruns);
    // fail() has already raised $error, so the run exits with an error and
    // coverage is still written.
    if (test_failed) $display("TEST FAILED %s_%s %s", test_name, build_name, failure);
    else $display("TEST PASSED %s_%s", test_name, build_name);
    $finish;
  endtask

  // Reset asserted between clock edges, released just after an edge
  task automatic reset_pulse(input int low_cycles);
    #(CLK_HALF * 0.53);
    rst_n = 1'b0;
    cycles(low_cycles);
    #1;
    rst_n = 1'b1;
  endtask

  task automatic set_tx(input bit value);
    @(posedge clk);
    tx_en <= value;
  endtask

  task automatic wait_verdicts(input int count, input longint limit);
    int unsigned target = obs_verdicts + count;
    longint      stop = cycle + limit;
    while (obs_verdicts < target && cycle < stop) @(posedge clk);
    if (obs_verdicts < target) begin
      fail($sformatf(
           "only %0d of %0d verdicts within %0d cycles",
           count - (target - obs_verdicts),
           count,
           limit
           ));
    end
  endtask

  function automatic longint window_cycles();
    int log2n = cfg.win_log2 < LOG2N_LOW ? LOG2N_LOW : int'(cfg.win_log2);
    return longint'(1) << log2n;
  endfunction

  // ---------------------------------------------------------------------------
  // Two-word limits take only values that the host wrote
  // ---------------------------------------------------------------------------
  localparam int WIDE_FIELDS = 5;

  int unsigned wide_old    [WIDE_FIELDS];
  int unsigned wide_new    [WIDE_FIELDS];
  bit          wide_pending[WIDE_FIELDS];
  bit          wide_known  [WIDE_FIELDS];

  function automatic int wide_field(input reg_addr_t address);
    case (address)
      REG_PWR_MIN:   return 0;
      REG_PWR_MAX:   return 1;
      REG_OCC_MIN:   return 2;
      REG_GAP_FLOOR: return 3;
      REG_WD_FLOOR:  return 4;
      default:       return -1;
    endcase
  endfunction

  function automatic int unsigned wide_value(input int field);
    case (field)
      0:       return int'(core_cfg.pwr_min);
      1:       return int'(core_cfg.pwr_max);
      2:       return int'(core_cfg.occ_min);
      3:       return int'(core_cfg.gap_floor);
      default: return int'(core_cfg.wd_floor);
    endcase
  endfunction

  function automatic int unsigned wide_mask(input int field);
    case (field)
      2:       return (1 << COUNT_W) - 1;
      4:       return 32'hFFFF_FFFF;
      default: return (1 << POW_W) - 1;
    endcase
  endfunction

  always @(posedge clk) begin
    for (int field = 0; field < WIDE_FIELDS; field++) begin
      if (core_rst_n_sync !== 1'b1) begin
        wide_known[field] = 1'b0;
      end else if (wide_pending[field]) begin
        wide_atomic :
        assert (wide_value(field) == wide_old[field] || wide_value(field) == wide_new[field])
        else begin
          tb_errors++;
          $error("two-word limit %0d took 0x%0h, written 0x%0h over 0x%0h", field, wide_value(field
                 ), wide_new[field], wide_old[field]);
        end
      end else if (wide_known[field]) begin
        wide_kept :
        assert (wide_value(field) == wide_new[field])
        else begin
          tb_errors++;
          $error("two-word limit %0d holds 0x%0h, written 0x%0h", field, wide_value(field),
                 wide_new[field]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  task automatic reg_write(input reg_addr_t address, input int unsigned value);
    reg_data_t words                       [$];
    int        field = wide_field(address);

    if (field >= 0) begin
      wide_old[field]     = wide_value(field);
      wide_new[field]     = value & wide_mask(field);
      wide_pending[field] = 1'b1;
    end
    words.push_back(reg_data_t'(value));
    if (reg_is_wide(address)) words.push_back(reg_data_t'(value >> REG_DATA_W));
    u_spi.write(address, words);
    if (field >= 0) begin
      cycles(4);
      wide_pending[field] = 1'b0;
      wide_known[field]   = 1'b1;
    end
  endtask

  task automatic reg_read(input reg_addr_t address, output int unsigned value);
    reg_data_t words[$];
    u_spi.read(address, reg_is_wide(address) ? 2 : 1, words);
    value = words[0];
    if (words.size() > 1) value |= int'(words[1]) << REG_DATA_W;
  endtask

  // Defaults of the observation tests, on top of the reset values
  function automatic void cfg_defaults();
    cfg               = '0;
    cfg.dc_en         = 1'(RESET_DC_EN);
    cfg.dc_shift      = 5'(RESET_DC_SHIFT);
    cfg.rail_margin   = 6'(RESET_RAIL_MARGIN);
    cfg.tx_delay      = 6'd4;
    cfg.guard_on      = 8'(RESET_GUARD_ON);
    cfg.guard_off     = 8'(RESET_GUARD_OFF);
    cfg.settle_cycles = 10'(RESET_SETTLE_CYCLES);
    cfg.win_log2      = 5'(RESET_WIN_LOG2);
    cfg.pwr_min       = POW_W'(RESET_PWR_MIN);
    cfg.pwr_max       = POW_W'(RESET_PWR_MAX);
    cfg.papr_min      = 8'(RESET_PAPR_MIN);
    cfg.papr_max      = 8'(RESET_PAPR_MAX);
    cfg.clip_frac     = 16'(RESET_CLIP_FRAC);
    cfg.hist_shift    = 5'(RESET_HIST_SHIFT);
    cfg.occ_bin       = HIST_BIN_W'(RESET_OCC_BIN);
    cfg.occ_min       = COUNT_W'(RESET_OCC_MIN);
    cfg.gain_tol      = 8'(RESET_GAIN_TOL);
    cfg.block_tol     = 8'(RESET_BLOCK_TOL);
    cfg.gap_floor     = POW_W'(RESET_GAP_FLOOR);
    cfg.gap_run       = 10'(RESET_GAP_RUN);
    cfg.dc_limit      = 16'(RESET_DC_LIMIT);
    cfg.crest_min     = 8'(RESET_CREST_MIN);
    cfg.level_tol     = 8'(RESET_LEVEL_TOL);
    cfg.det_tau       = 16'(RESET_DET_TAU);
    cfg.resid_max     = 16'(RESET_RESID_MAX);
    cfg.jac_tau       = 16'(RESET_JAC_TAU);
    cfg.resid_ref_log2      = 3'(RESET_RESID_REF_LOG2);
    cfg.resid_ref_gain_log2 = 3'(RESET_RESID_REF_GAIN_LOG2);
    cfg.poor_fit_reseed     = 8'(RESET_POOR_FIT_RESEED);
    for (int element = 0; element < MAX_ELEMENTS; element++) begin
      cfg.start_i[element]    = CODE_W'(RESET_START_CODE);
      cfg.start_q[element]    = CODE_W'(RESET_START_CODE);
      cfg.skew_start[element] = SKEW_W'(RESET_SKEW_START);
    end
    cfg.code_min_i       = CODE_W'(RESET_CODE_MIN);
    cfg.code_max_i       = CODE_W'(RESET_CODE_MAX);
    cfg.code_min_q       = CODE_W'(RESET_CODE_MIN);
    cfg.code_max_q       = CODE_W'(RESET_CODE_MAX);
    cfg.step_max         = 4'(RESET_STEP_MAX);
    cfg.delta_log2       = 3'(RESET_DELTA_LOG2);
    cfg.ident_avg_log2   = 3'(RESET_IDENT_AVG_LOG2);
    cfg.mu_adapt_log2    = 3'(RESET_MU_ADAPT_LOG2);
    cfg.mu_track_log2    = 3'(RESET_MU_TRACK_LOG2);
    cfg.mu_halve_updates = 8'(RESET_MU_HALVE_UPDATES);
    cfg.track_hyst       = (CODE_FRAC - 1)'(RESET_TRACK_HYST);
    cfg.good_thresh      = 16'(RESET_GOOD_THRESH);
    cfg.track_count      = 8'(RESET_TRACK_COUNT);
    cfg.conv_filt_log2   = 3'(RESET_CONV_FILT_LOG2);
    cfg.save_count       = 8'(RESET_SAVE_COUNT);
    cfg.ident_holdoff    = 8'(RESET_IDENT_HOLDOFF);
    cfg.wd_floor         = METRIC_W'(RESET_WD_FLOOR);
    cfg.wd_floor_f       = 16'(RESET_WD_FLOOR_F);
    cfg.wd_gain_log2     = 4'(RESET_WD_GAIN_LOG2);
    cfg.wd_count         = 8'(RESET_WD_COUNT);
    cfg.adapt_limit      = 8'(RESET_ADAPT_LIMIT);
    cfg.trip_limit       = 4'(RESET_TRIP_LIMIT);
    cfg.enable           = '0;
    cfg.load_guard       = 8'(RESET_LOAD_GUARD);
    cfg.dwell_results    = 8'(RESET_DWELL_RESULTS);
    cfg.dwell_windows    = 8'(RESET_DWELL_WINDOWS);
    cfg.skew_en          = 1'(RESET_SKEW_EN);
    cfg.skew_avg_log2    = 3'(RESET_SKEW_AVG_LOG2);
    cfg.skew_margin      = RHO2_W'(RESET_SKEW_MARGIN);
    cfg.skew_budget      = 6'(RESET_SKEW_BUDGET);
  endfunction

  function automatic int unsigned ctrl_word();
    int unsigned word = 0;
    word |= int'(cfg.enable[ELEMENTS-1:0]) << CTRL_ENABLE_LSB;
    word |= int'(cfg.freeze) << CTRL_FREEZE_BIT;
    word |= int'(cfg.boundary_load_en) << CTRL_BOUNDARY_LOAD_BIT;
    word |= int'(cfg.tlm_hold) << CTRL_TLM_HOLD_BIT;
    return word;
  endfunction

  // The engine is disabled while its locked fields are written
  // Every configuration register with its value from cfg, CTRL last
  reg_addr_t   config_addresses[$];
  int unsigned config_values   [$];

  function automatic void config_put(input reg_addr_t address, input int unsigned value);
    config_addresses.push_back(address);
    config_values.push_back(value);
  endfunction

  function automatic void config_list();
    config_addresses.delete();
    config_values.delete();
    config_put(REG_CTRL, 0);
    config_put(REG_LOAD_GUARD, cfg.load_guard);
    config_put(REG_DC_EN, cfg.dc_en);
    config_put(REG_DC_SHIFT, cfg.dc_shift);
    config_put(REG_RAIL_MARGIN, cfg.rail_margin);
    config_put(REG_TX_DELAY, cfg.tx_delay);
    config_put(REG_GUARD_ON, cfg.guard_on);
    config_put(REG_GUARD_OFF, cfg.guard_off);
    config_put(REG_SETTLE_CYCLES, cfg.settle_cycles);
    config_put(REG_WIN_LOG2, cfg.win_log2);
    config_put(REG_PAPR_MIN, cfg.papr_min);
    config_put(REG_PAPR_MAX, cfg.papr_max);
    config_put(REG_CLIP_FRAC, cfg.clip_frac);
    config_put(REG_HIST_SHIFT, cfg.hist_shift);
    config_put(REG_OCC_BIN, cfg.occ_bin);
    config_put(REG_GAIN_TOL, cfg.gain_tol);
    config_put(REG_BLOCK_TOL, cfg.block_tol);
    config_put(REG_PWR_MIN, cfg.pwr_min);
    config_put(REG_PWR_MAX, cfg.pwr_max);
    config_put(REG_OCC_MIN, cfg.occ_min);
    config_put(REG_GAP_FLOOR, cfg.gap_floor);
    config_put(REG_GAP_RUN, cfg.gap_run);
    config_put(REG_DC_LIMIT, cfg.dc_limit);
    config_put(REG_CREST_MIN, cfg.crest_min);
    config_put(REG_LEVEL_TOL, cfg.level_tol);
    config_put(REG_DET_TAU, cfg.det_tau);
    config_put(REG_RESID_MAX, cfg.resid_max);
    config_put(REG_JAC_TAU, cfg.jac_tau);
    config_put(REG_RESID_REF_LOG2, cfg.resid_ref_log2);
    config_put(REG_RESID_REF_GAIN_LOG2, cfg.resid_ref_gain_log2);
    config_put(REG_POOR_FIT_RESEED, cfg.poor_fit_reseed);
    config_put(REG_CODE_MIN_I, cfg.code_min_i);
    config_put(REG_CODE_MAX_I, cfg.code_max_i);
    config_put(REG_CODE_MIN_Q, cfg.code_min_q);
    config_put(REG_CODE_MAX_Q, cfg.code_max_q);
    config_put(REG_STEP_MAX, cfg.step_max);
    config_put(REG_DELTA_LOG2, cfg.delta_log2);
    config_put(REG_IDENT_AVG_LOG2, cfg.ident_avg_log2);
    config_put(REG_MU_ADAPT_LOG2, cfg.mu_adapt_log2);
    config_put(REG_MU_TRACK_LOG2, cfg.mu_track_log2);
    config_put(REG_MU_HALVE_UPDATES, cfg.mu_halve_updates);
    config_put(REG_TRACK_HYST, cfg.track_hyst);
    config_put(REG_GOOD_THRESH, cfg.good_thresh);
    config_put(REG_TRACK_COUNT, cfg.track_count);
    config_put(REG_CONV_FILT_LOG2, cfg.conv_filt_log2);
    config_put(REG_SAVE_COUNT, cfg.save_count);
    config_put(REG_IDENT_HOLDOFF, cfg.ident_holdoff);
    config_put(REG_WD_GAIN_LOG2, cfg.wd_gain_log2);
    config_put(REG_WD_COUNT, cfg.wd_count);
    config_put(REG_ADAPT_LIMIT, cfg.adapt_limit);
    config_put(REG_TRIP_LIMIT, cfg.trip_limit);
    config_put(REG_WD_FLOOR, cfg.wd_floor);
    config_put(REG_WD_FLOOR_F, cfg.wd_floor_f);
    for (int element = 0; element < ELEMENTS; element++) begin
      config_put(REG_START_BASE + reg_addr_t'(element) * REG_START_STRIDE + START_I_OFFSET,
                 cfg.start_i[element]);
      config_put(REG_START_BASE + reg_addr_t'(element) * REG_START_STRIDE + START_Q_OFFSET,
                 cfg.start_q[element]);
      config_put(REG_SKEW_START_BASE + reg_addr_t'(element), cfg.skew_start[element]);
    end
    config_put(REG_DWELL_RESULTS, cfg.dwell_results);
    config_put(REG_DWELL_WINDOWS, cfg.dwell_windows);
    config_put(REG_SKEW_EN, cfg.skew_en);
    config_put(REG_SKEW_AVG_LOG2, cfg.skew_avg_log2);
    config_put(REG_SKEW_MARGIN, cfg.skew_margin);
    config_put(REG_SKEW_BUDGET, cfg.skew_budget);
    config_put(REG_CTRL, ctrl_word());
  endfunction

  task automatic write_config();
    config_list();
    foreach (config_addresses[index]) reg_write(config_addresses[index], config_values[index]);
  endtask

  // Configure, enable every element and start transmitting
  task automatic start_engine();
    write_config();
    cfg.enable = '1;
    reg_write(REG_CTRL, ctrl_word());
    set_tx(1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Observation tests
  // ---------------------------------------------------------------------------
  `include "nsd_tests_obs.svh"

  // ---------------------------------------------------------------------------
  // Closed-loop tests, when present
  // ---------------------------------------------------------------------------
`ifdef NSD_TB_LOOP_TESTS
  `include "nsd_tests_loop.svh"
`endif

  // ---------------------------------------------------------------------------
  // Defence, element sequencing and register tests, when present
  // ---------------------------------------------------------------------------
`ifdef NSD_TB_DEFENCE_TESTS
  `include "nsd_tests_defence.svh"
`endif
`ifdef NSD_TB_ELEMENT_TESTS
  `include "nsd_tests_elements.svh"
`endif
`ifdef NSD_TB_REGS_TESTS
  `include "nsd_tests_regs.svh"
`endif
`ifdef NSD_TB_TARGET_TESTS
  `include "nsd_tests_targets.svh"
`endif
`ifdef NSD_TB_ELEM_TARGET_TESTS
  `include "nsd_tests_elem_targets.svh"
`endif
`ifdef NSD_TB_OPERATING_TESTS
  `include "nsd_tests_operating.svh"
`endif
`ifdef NSD_TB_REJECT2_TESTS
  `include "nsd_tests_reject2.svh"
`endif
`ifdef NSD_TB_OBS2_TESTS
  `include "nsd_tests_obs2.svh"
`endif
`ifdef NSD_TB_REJECT3_TESTS
  `include "nsd_tests_reject3.svh"
  `include "nsd_tests_reject4.svh"
`endif
`ifdef NSD_TB_COVER_TESTS
  `include "nsd_tests_cover.svh"
`endif
`ifdef NSD_TB_AUDIT_TESTS
  `include "nsd_tests_audit.svh"
`endif
`ifdef NSD_TB_COVER2_TESTS
  `include "nsd_tests_cover2.svh"
`endif

  // ---------------------------------------------------------------------------
  // Start-up and dispatch
  // ---------------------------------------------------------------------------
  initial begin
    string stim_path;
    bit    known;

    rst_n       = 1'b1;
    adc_valid   = 1'b0;
    tx_en       = 1'b0;
    load_strobe = 1'b0;
    cycle       = 0;
    test_failed = 1'b0;
    scoreboard_clear();
    tb_errors = 0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "clean_1k";
    build_name = $sformatf("dpd%0d", ELEMENTS);
    if (LOG2N_LOW != LOG2N_MIN) build_name = {build_name, "r"};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("stim=%s", stim_path)) stim_path = "stim_x.bin";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = DEFAULT_MAX_CYCLES;

    if (nsd_plant_init(stim_path, ELEMENTS, seed) != 0) begin
      $display("TEST FAILED %s_%s cannot load stimulus %s", test_name, build_name, stim_path);
      $fatal(1, "no stimulus");
    end
    plant_ready = 1'b1;
    nsd_obs_init(ELEMENTS, LOG2N_LOW);
    cfg_defaults();

    // An edge on rst_n, so that a random initial state is cleared at once
    #1 rst_n = 1'b0;

    cycles(8);
    #1;
    rst_n = 1'b1;
    cycles(RESET_SYNC_CYCLES + 2);
    adc_valid <= 1'b1;

    run_obs_test(test_name, known);
`ifdef NSD_TB_LOOP_TESTS
    if (!known) run_loop_test(test_name, known);
`endif
`ifdef NSD_TB_DEFENCE_TESTS
    if (!known) run_defence_test(test_name, known);
`endif
`ifdef NSD_TB_ELEMENT_TESTS
    if (!known) run_element_test(test_name, known);
`endif
`ifdef NSD_TB_REGS_TESTS
    if (!known) run_regs_test(test_name, known);
`endif
`ifdef NSD_TB_TARGET_TESTS
    if (!known) run_target_test(test_name, known);
`endif
`ifdef NSD_TB_ELEM_TARGET_TESTS
    if (!known) run_elem_target_test(test_name, known);
`endif
`ifdef NSD_TB_OPERATING_TESTS
    if (!known) run_operating_test(test_name, known);
`endif
`ifdef NSD_TB_REJECT2_TESTS
    if (!known) run_reject2_test(test_name, known);
`endif
`ifdef NSD_TB_OBS2_TESTS
    if (!known) run_obs2_test(test_name, known);
`endif
`ifdef NSD_TB_REJECT3_TESTS
    if (!known) run_reject3_test(test_name, known);
`endif
`ifdef NSD_TB_COVER_TESTS
    if (!known) run_cover_test(test_name, known);
`endif
`ifdef NSD_TB_AUDIT_TESTS
    if (!known) run_audit_test(test_name, known);
`endif
`ifdef NSD_TB_COVER2_TESTS
    if (!known) run_cover2_test(test_name, known);
`endif
    if (!known) fail("unknown test");
    finish_test();
  end

endmodule
