// =============================================================================
// nsd_tests_regs.svh
// Register, SPI, interrupt and reset tests
// =============================================================================

  // ---------------------------------------------------------------------------
  // Register header table
  // ---------------------------------------------------------------------------
  import "DPI-C" function int nsd_regs_entries();
  import "DPI-C" function string nsd_regs_name(input int index);
  import "DPI-C" function int nsd_regs_checked(input int index);
  import "DPI-C" function int nsd_regs_lookup(
    input  string name,
    output int    value
  );

  // ---------------------------------------------------------------------------
  // Timed SPI master, forced onto the pins while a test owns them
  // ---------------------------------------------------------------------------
  logic timed_sclk;
  logic timed_cs_n;
  logic timed_mosi;

  nsd_tb_spi_timed u_spi_timed (
      .spi_sclk   (timed_sclk),
      .spi_cs_n   (timed_cs_n),
      .spi_mosi   (timed_mosi),
      .spi_miso   (spi_miso),
      .spi_miso_oe(spi_miso_oe)
  );

  task automatic timed_take();
    force spi_sclk = timed_sclk;
    force spi_cs_n = timed_cs_n;
    force spi_mosi = timed_mosi;
  endtask

  task automatic timed_release();
    release spi_sclk;
    release spi_cs_n;
    release spi_mosi;
  endtask

  // ---------------------------------------------------------------------------
  // Settings of the register tests
  // ---------------------------------------------------------------------------
  localparam int  REGS_MAP_WORDS   = 1 << REG_ADDR_W;
  localparam int  REGS_MAP_FRAME   = 1024;
  localparam int  REGS_STROBE_GAP  = 256;
  localparam int  REGS_POLL_CYCLES = 2000;
  localparam real REGS_CLK_PERIOD  = 2.0 * CLK_HALF;

  // Loads on a commanded boundary, at a fixed rate
  bit regs_strobe_on;

  initial begin
    regs_strobe_on = 1'b0;
    forever begin
      cycles(REGS_STROBE_GAP);
      if (regs_strobe_on && !load_strobe) begin
        #1 load_strobe = 1'b1;
        @(posedge clk);
        #1 load_strobe = 1'b0;
      end
    end
  end

  // Model histogram copies, kept while a read runs
  bit          hist_watch;
  int unsigned hist_copies[$][HIST_BINS];

  always @(posedge clk) begin
    if (hist_watch) begin
      int unsigned copy[HIST_BINS];
      bit          changed;
      #1;
      changed = hist_copies.size() == 0;
      foreach (copy[bin]) begin
        copy[bin] = nsd_obs_hist(bin);
        if (!changed && copy[bin] != hist_copies[$][bin]) changed = 1'b1;
      end
      if (changed) hist_copies.push_back(copy);
    end
  end

  // Committed codes and errors of each result's element, before it is applied
  typedef struct {
    int seq;
    int code_i;
    int code_q;
    int err_i;
    int err_q;
  } regs_result_t;

  regs_result_t regs_results[$];
  int unsigned  regs_seen_results;

  always @(posedge clk) begin
    #1;
    while (regs_seen_results < nsd_loop_pkg::loop_results.size()) begin
      nsd_loop_pkg::loop_result_t result;
      result = nsd_loop_pkg::loop_results[regs_seen_results];
      regs_results.push_back('{
          seq: result.seq,
          code_i: int'(nsd_loop_pkg::nsd_loop_ctrl_get(result.elem, "code_i")),
          code_q: int'(nsd_loop_pkg::nsd_loop_ctrl_get(result.elem, "code_q")),
          err_i: int'(nsd_loop_pkg::nsd_loop_ctrl_get(result.elem, "err_i")),
          err_q: int'(nsd_loop_pkg::nsd_loop_ctrl_get(result.elem, "err_q"))});
      regs_seen_results++;
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic int unsigned field_mask(input int width);
    return width >= 32 ? 32'hFFFF_FFFF : (32'h1 << width) - 1;
  endfunction

  function automatic int unsigned sign_extend(input int unsigned value, input int width);
    if (width < 32 && value[width-1]) return value | ~field_mask(width);
    return value & field_mask(width);
  endfunction

  function automatic reg_addr_t elem_addr(input int element, input int offset);
    return REG_ELEM_BASE + reg_addr_t'(element) * REG_ELEM_STRIDE + reg_addr_t'(offset);
  endfunction

  task automatic write_words(input reg_addr_t address, input int unsigned value, input int count);
    reg_data_t words[$];
    words.push_back(reg_data_t'(value));
    if (count > 1) words.push_back(reg_data_t'(value >> REG_DATA_W));
    u_spi.write(address, words);
  endtask

  task automatic read_word(input reg_addr_t address, output int unsigned value);
    reg_data_t words[$];
    u_spi.read(address, 1, words);
    value = words[0];
  endtask

  task automatic expect_reg(input reg_addr_t address, input int unsigned expected,
                            input string what);
    int unsigned value;
    reg_read(address, value);
    expect_true(value == expected, $sformatf(
                "%s: register 0x%04h reads 0x%0h, expected 0x%0h", what, address, value, expected));
  endtask

  // ---------------------------------------------------------------------------
  // Register map of the interface specification
  // ---------------------------------------------------------------------------
  typedef enum {
    ACCESS_NONE,
    ACCESS_RW,
    ACCESS_RO,
    ACCESS_W1C,
    ACCESS_WO
  } access_e;

  typedef struct {
    access_e     access;
    int          width;
    bit          signed_field;
    bit          known;
    int unsigned reset;
  } map_word_t;

  map_word_t spec_map[int];
  bit        map_wide[int];

  // One register, and its high word when it is wider than 16 bits
  function automatic void map_put(input int address, input access_e access, input int width,
                                  input bit signed_field = 1'b0, input bit known = 1'b0,
                                  input int unsigned reset = 0, input bit wide = 1'b0);
    spec_map[address] = '{access, width > REG_DATA_W ? REG_DATA_W : width, signed_field, known,
                          reset & 16'hFFFF};
    if (wide) begin
      map_wide[address]   = 1'b1;
      map_wide[address+1] = 1'b1;
      spec_map[address+1] = '{access, width > REG_DATA_W ? width - REG_DATA_W : 0, signed_field,
                              known, reset >> REG_DATA_W};
    end
  endfunction

  function automatic void map_rw(input int address, input int width, input int unsigned reset,
                                 input bit wide = 1'b0);
    map_put(address, ACCESS_RW, width, 1'b0, 1'b1, reset, wide);
  endfunction

  function automatic void map_ro(input int address, input int width, input bit signed_field = 1'b0,
                                 input bit wide = 1'b0);
    map_put(address, ACCESS_RO, width, signed_field, 1'b0, 0, wide);
  endfunction

  function automatic void map_known(input int address, input int width, input int unsigned reset,
                                    input bit wide = 1'b0);
    map_put(address, ACCESS_RO, width, 1'b0, 1'b1, reset, wide);
  endfunction

  // Addresses and reset values typed from the interface specification
  function automatic void build_spec_map();
    spec_map.delete();
    map_wide.delete();

    // Identification, global control and interrupt
    map_known('h0000, 16, 'h4E53);
    map_known('h0001, 16, 'h0101);
    map_known('h0002, 13, ELEMENTS | (LOG2N_LOW << 8));
    map_rw('h0003, 16, 0);
    map_rw('h0010, 7, 0);
    map_rw('h0011, 8, 16);
    map_put('h0012, ACCESS_WO, 8, 1'b0, 1'b1, 0);
    map_put('h0013, ACCESS_W1C, 1, 1'b0, 1'b1, 0);
    map_put('h0020, ACCESS_W1C, 6, 1'b0, 1'b1, 0);
    map_rw('h0021, 6, 0);
    map_rw('h0022, 16, 256);

    // Front end
    map_rw('h0100, 1, 1);
    map_rw('h0101, 5, 12);
    map_rw('h0102, 6, 2);
    map_rw('h0103, 6, 0);
    map_rw('h0104, 8, 16);
    map_rw('h0105, 8, 16);
    map_rw('h0106, 10, 64);
    map_rw('h0107, 5, 10);

    // Qualifier
    map_rw('h0200, 8, 'h10);
    map_rw('h0201, 8, 'h80);
    map_rw('h0202, 16, 'h100);
    map_rw('h0203, 5, 11);
    map_rw('h0204, 6, 1);
    map_rw('h0205, 8, 32);
    map_rw('h0206, 8, 8);
    map_rw('h0207, 10, 16);
    map_rw('h0208, 16, 512);
    map_rw('h0209, 8, 16);
    map_rw('h020A, 8, 80);
    map_rw('h0210, 20, 256, 1'b1);
    map_rw('h0212, 20, 'h20000, 1'b1);
    map_rw('h0214, 17, 16, 1'b1);
    map_rw('h0216, 20, 64, 1'b1);

    // Solver
    map_rw('h0300, 16, 'h400);
    map_rw('h0301, 16, 'h80);
    map_rw('h0302, 16, 'h1000);
    map_rw('h0303, 3, 3);
    map_rw('h0304, 3, 2);
    map_rw('h0305, 8, 16);

    // Coefficient controller
    map_rw('h0400, 8, 0);
    map_rw('h0401, 8, 255);
    map_rw('h0402, 8, 0);
    map_rw('h0403, 8, 255);
    map_rw('h0404, 4, 15);
    map_rw('h0405, 3, 3);
    map_rw('h0406, 3, 3);
    map_rw('h0407, 3, 0);
    map_rw('h0408, 3, 6);
    map_rw('h0409, 8, 4);
    map_rw('h040A, 11, 'h400);
    map_rw('h040B, 16, 'h900);
    map_rw('h040C, 8, 4);
    map_rw('h040D, 8, 8);
    map_rw('h040E, 8, 16);
    map_rw('h040F, 4, 2);
    map_rw('h0410, 8, 3);
    map_rw('h0411, 8, 255);
    map_rw('h0412, 4, 3);
    map_rw('h0413, 3, 6);
    map_rw('h0414, 16, 'h2000);
    map_rw('h0420, 32, 'h40000, 1'b1);
    for (int element = 0; element < ELEMENTS; element++) begin
      map_rw('h0480 + 'h10 * element, 8, 128);
      map_rw('h0481 + 'h10 * element, 8, 128);
      map_rw('h0610 + element, 6, 32);
    end

    // Sequencer and skew search
    map_rw('h0500, 8, 8);
    map_rw('h0501, 8, 32);
    map_rw('h0600, 1, 0);
    map_rw('h0601, 3, 2);
    map_rw('h0602, 16, 'h10);
    map_rw('h0603, 6, 16);

    // Engine status
    map_ro('h1000, 10);
    map_ro('h1001, 8);
    map_known('h1002, 6, 32);
    map_known('h1003, 4, 0);
    for (int rail = 0; rail < RAILS; rail++) map_ro('h1004 + rail, 10, 1'b1);

    // Element status
    for (int element = 0; element < ELEMENTS; element++) begin
      int base = 'h1100 + 'h40 * element;
      map_ro(base + 'h00, 16);
      map_known(base + 'h01, 8, 128);
      map_known(base + 'h02, 8, 128);
      for (int offset = 'h03; offset <= 'h06; offset++) map_ro(base + offset, 8);
      map_known(base + 'h07, 6, 32);
      map_ro(base + 'h08, 14, 1'b1);
      map_ro(base + 'h09, 14, 1'b1);
      map_ro(base + 'h0A, 6, 1'b1);
      map_ro(base + 'h0B, 16);
      map_ro(base + 'h0C, 4);
      map_ro(base + 'h0D, 3);
      map_ro(base + 'h10, 21, 1'b1, 1'b1);
      map_ro(base + 'h12, 21, 1'b1, 1'b1);
      map_ro(base + 'h14, 32, 1'b0, 1'b1);
      for (int offset = 'h16; offset <= 'h1C; offset += 2) map_ro(base + offset, 24, 1'b1, 1'b1);
      for (int offset = 'h1E; offset <= 'h24; offset += 2) map_ro(base + offset, 18, 1'b1, 1'b1);
      map_known(base + 'h26, 32, 0, 1'b1);
      map_ro(base + 'h28, 21, 1'b1, 1'b1);
      map_ro(base + 'h2A, 21, 1'b1, 1'b1);
      map_ro(base + 'h2C, 21, 1'b1, 1'b1);
      map_ro(base + 'h2E, 21, 1'b1, 1'b1);
    end

    // Last verdict and statistics
    map_ro('h2000, 15);
    map_ro('h2001, 12);
    map_ro('h2002, 16);
    map_ro('h2003, 8, 1'b1);
    map_ro('h2004, 8, 1'b1);
    map_ro('h2005, 3);
    map_ro('h2010, 20, 1'b0, 1'b1);
    map_ro('h2012, 20, 1'b0, 1'b1);
    map_ro('h2014, 20, 1'b0, 1'b1);
    map_ro('h2016, 17, 1'b0, 1'b1);
    map_ro('h2018, 17, 1'b0, 1'b1);
    for (int rail = 0; rail < RAILS; rail++) map_ro('h2020 + 2 * rail, 17, 1'b0, 1'b1);
    for (int bin = 0; bin < HIST_BINS; bin++) map_ro('h2100 + 2 * bin, 17, 1'b0, 1'b1);

    // Telemetry
    map_ro('h2200, 16);
    map_ro('h2201, 8);
    map_ro('h2202, 16);
    map_ro('h2203, 16);
    map_ro('h2204, 8);
    map_ro('h2205, 8);
    map_ro('h2210, 24, 1'b1, 1'b1);
    map_ro('h2212, 24, 1'b1, 1'b1);
    map_ro('h2214, 21, 1'b1, 1'b1);
    map_ro('h2216, 21, 1'b1, 1'b1);
    map_known('h2218, 32, 0, 1'b1);

    // Event counters, all zero while no window has opened
    for (int counter = 0; counter < 14; counter++) map_known('h3000 + 2 * counter, 32, 0, 1'b1);
    map_ro('h3018, 32, 1'b0, 1'b1);
    for (int cause = 1; cause <= 13; cause++) map_known('h3040 + 2 * cause, 32, 0, 1'b1);
    for (int cause = 14; cause <= 18; cause++) map_known('h3070 + 2 * (cause - 14), 32, 0, 1'b1);
    for (int status = 0; status <= 6; status++) map_known('h3060 + 2 * status, 32, 0, 1'b1);
  endfunction

  // A word against its map entry: value, unused bits and sign extension
  function automatic void check_map_word(input int address, input int unsigned value,
                                         input string what);
    map_word_t entry;
    int unsigned above;

    if (!spec_map.exists(address)) begin
      expect_true(value == 0, $sformatf("%s: unmapped 0x%04h reads 0x%04h", what, address, value));
      return;
    end
    entry = spec_map[address];
    if (entry.known) begin
      expect_true(value == entry.reset, $sformatf(
                  "%s: 0x%04h reads 0x%04h, reset value 0x%04h", what, address, value, entry.reset));
    end
    above = value & ~field_mask(entry.width) & 16'hFFFF;
    if (entry.signed_field) begin
      bit sign = entry.width == 0 ? value[15] : value[entry.width-1];
      expect_true(above == (sign ? ~field_mask(entry.width) & 16'hFFFF : 0), $sformatf(
                  "%s: signed 0x%04h reads 0x%04h, not sign-extended from bit %0d",
                  what, address, value, entry.width - 1));
    end else begin
      expect_true(above == 0, $sformatf(
                  "%s: 0x%04h reads 0x%04h, bits above %0d set", what, address, value, entry.width));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Header and package agree constant for constant
  // ---------------------------------------------------------------------------
  int unsigned header_checks;

  function automatic void check_constant(input string name, input int unsigned expected);
    int value;
    header_checks++;
    if (nsd_regs_lookup(name, value) == 0) begin
      fail($sformatf("%s is missing from the register header", name));
    end else if (value != int'(expected)) begin
      fail($sformatf("%s is 0x%0h in the header and 0x%0h in the package", name, value, expected));
    end
  endfunction

`define NSD_REGS_CHECK(name) check_constant(`"name`", int'(name));

  task automatic test_regs_header();
    header_checks = 0;

    // Widths and global registers
    `NSD_REGS_CHECK(REG_ADDR_W)
    `NSD_REGS_CHECK(REG_DATA_W)
    `NSD_REGS_CHECK(REG_ID)
    `NSD_REGS_CHECK(REG_VERSION)
    `NSD_REGS_CHECK(REG_BUILD)
    `NSD_REGS_CHECK(REG_SCRATCH)
    `NSD_REGS_CHECK(REG_CTRL)
    `NSD_REGS_CHECK(REG_LOAD_GUARD)
    `NSD_REGS_CHECK(REG_COMMAND)
    `NSD_REGS_CHECK(REG_ERROR)
    `NSD_REGS_CHECK(REG_IRQ_STATUS)
    `NSD_REGS_CHECK(REG_IRQ_ENABLE)
    `NSD_REGS_CHECK(REG_STARVE_LIMIT)
    `NSD_REGS_CHECK(ID_VALUE)
    `NSD_REGS_CHECK(VERSION_VALUE)
    `NSD_REGS_CHECK(BUILD_ELEMENTS_LSB)
    `NSD_REGS_CHECK(BUILD_ELEMENTS_W)
    `NSD_REGS_CHECK(BUILD_LOG2N_LOW_LSB)
    `NSD_REGS_CHECK(BUILD_LOG2N_LOW_W)
    `NSD_REGS_CHECK(CTRL_ENABLE_LSB)
    `NSD_REGS_CHECK(CTRL_ENABLE_W)
    `NSD_REGS_CHECK(CTRL_FREEZE_BIT)
    `NSD_REGS_CHECK(CTRL_BOUNDARY_LOAD_BIT)
    `NSD_REGS_CHECK(CTRL_TLM_HOLD_BIT)
    `NSD_REGS_CHECK(COMMAND_CNT_CLEAR_BIT)
    `NSD_REGS_CHECK(COMMAND_SKEW_SEARCH_LSB)
    `NSD_REGS_CHECK(ERROR_LOCKED_WRITE_BIT)
    `NSD_REGS_CHECK(IRQ_ROLLBACK_BIT)
    `NSD_REGS_CHECK(IRQ_IDENT_DONE_BIT)
    `NSD_REGS_CHECK(IRQ_IDENT_FAIL_BIT)
    `NSD_REGS_CHECK(IRQ_CONVERGE_BIT)
    `NSD_REGS_CHECK(IRQ_ALARM_BIT)
    `NSD_REGS_CHECK(IRQ_STARVE_BIT)
    `NSD_REGS_CHECK(IRQ_W)

    // Front end, qualifier and solver
    `NSD_REGS_CHECK(REG_DC_EN)
    `NSD_REGS_CHECK(REG_DC_SHIFT)
    `NSD_REGS_CHECK(REG_RAIL_MARGIN)
    `NSD_REGS_CHECK(REG_TX_DELAY)
    `NSD_REGS_CHECK(REG_GUARD_ON)
    `NSD_REGS_CHECK(REG_GUARD_OFF)
    `NSD_REGS_CHECK(REG_SETTLE_CYCLES)
    `NSD_REGS_CHECK(REG_WIN_LOG2)
    `NSD_REGS_CHECK(REG_PAPR_MIN)
    `NSD_REGS_CHECK(REG_PAPR_MAX)
    `NSD_REGS_CHECK(REG_CLIP_FRAC)
    `NSD_REGS_CHECK(REG_HIST_SHIFT)
    `NSD_REGS_CHECK(REG_OCC_BIN)
    `NSD_REGS_CHECK(REG_GAIN_TOL)
    `NSD_REGS_CHECK(REG_BLOCK_TOL)
    `NSD_REGS_CHECK(REG_GAP_RUN)
    `NSD_REGS_CHECK(REG_DC_LIMIT)
    `NSD_REGS_CHECK(REG_CREST_MIN)
    `NSD_REGS_CHECK(REG_LEVEL_TOL)
    `NSD_REGS_CHECK(REG_PWR_MIN)
    `NSD_REGS_CHECK(REG_PWR_MAX)
    `NSD_REGS_CHECK(REG_OCC_MIN)
    `NSD_REGS_CHECK(REG_GAP_FLOOR)
    `NSD_REGS_CHECK(REG_DET_TAU)
    `NSD_REGS_CHECK(REG_RESID_MAX)
    `NSD_REGS_CHECK(REG_JAC_TAU)
    `NSD_REGS_CHECK(REG_RESID_REF_LOG2)
    `NSD_REGS_CHECK(REG_RESID_REF_GAIN_LOG2)
    `NSD_REGS_CHECK(REG_POOR_FIT_RESEED)

    // Coefficient controller
    `NSD_REGS_CHECK(REG_CODE_MIN_I)
    `NSD_REGS_CHECK(REG_CODE_MAX_I)
    `NSD_REGS_CHECK(REG_CODE_MIN_Q)
    `NSD_REGS_CHECK(REG_CODE_MAX_Q)
    `NSD_REGS_CHECK(REG_STEP_MAX)
    `NSD_REGS_CHECK(REG_DELTA_LOG2)
    `NSD_REGS_CHECK(REG_IDENT_AVG_LOG2)
    `NSD_REGS_CHECK(REG_MU_ADAPT_LOG2)
    `NSD_REGS_CHECK(REG_MU_TRACK_LOG2)
    `NSD_REGS_CHECK(REG_MU_HALVE_UPDATES)
    `NSD_REGS_CHECK(REG_TRACK_HYST)
    `NSD_REGS_CHECK(REG_GOOD_THRESH)
    `NSD_REGS_CHECK(REG_TRACK_COUNT)
    `NSD_REGS_CHECK(REG_SAVE_COUNT)
    `NSD_REGS_CHECK(REG_IDENT_HOLDOFF)
    `NSD_REGS_CHECK(REG_WD_GAIN_LOG2)
    `NSD_REGS_CHECK(REG_WD_COUNT)
    `NSD_REGS_CHECK(REG_ADAPT_LIMIT)
    `NSD_REGS_CHECK(REG_TRIP_LIMIT)
    `NSD_REGS_CHECK(REG_CONV_FILT_LOG2)
    `NSD_REGS_CHECK(REG_WD_FLOOR_F)
    `NSD_REGS_CHECK(REG_WD_FLOOR)
    `NSD_REGS_CHECK(REG_START_BASE)
    `NSD_REGS_CHECK(REG_START_STRIDE)
    `NSD_REGS_CHECK(START_I_OFFSET)
    `NSD_REGS_CHECK(START_Q_OFFSET)

    // Sequencer, skew search and engine status
    `NSD_REGS_CHECK(REG_DWELL_RESULTS)
    `NSD_REGS_CHECK(REG_DWELL_WINDOWS)
    `NSD_REGS_CHECK(REG_SKEW_EN)
    `NSD_REGS_CHECK(REG_SKEW_AVG_LOG2)
    `NSD_REGS_CHECK(REG_SKEW_MARGIN)
    `NSD_REGS_CHECK(REG_SKEW_BUDGET)
    `NSD_REGS_CHECK(REG_SKEW_START_BASE)
    `NSD_REGS_CHECK(REG_RUN_STATUS)
    `NSD_REGS_CHECK(REG_NEXT_SEQ)
    `NSD_REGS_CHECK(REG_OBS_SKEW)
    `NSD_REGS_CHECK(REG_ENABLE_REFUSED)
    `NSD_REGS_CHECK(REG_DC_EST_REF_I)
    `NSD_REGS_CHECK(REG_DC_EST_REF_Q)
    `NSD_REGS_CHECK(REG_DC_EST_OBS_I)
    `NSD_REGS_CHECK(REG_DC_EST_OBS_Q)
    `NSD_REGS_CHECK(RUN_STATE_LSB)
    `NSD_REGS_CHECK(RUN_STATE_W)
    `NSD_REGS_CHECK(RUN_OBS_ELEM_LSB)
    `NSD_REGS_CHECK(RUN_OBS_ELEM_W)
    `NSD_REGS_CHECK(RUN_OBS_SETTLED_BIT)
    `NSD_REGS_CHECK(RUN_WINDOW_OPEN_BIT)
    `NSD_REGS_CHECK(RUN_TAIL_PENDING_BIT)

    // Element status
    `NSD_REGS_CHECK(REG_ELEM_BASE)
    `NSD_REGS_CHECK(REG_ELEM_STRIDE)
    `NSD_REGS_CHECK(ELEM_STATE_OFFSET)
    `NSD_REGS_CHECK(ELEM_DAC_I_OFFSET)
    `NSD_REGS_CHECK(ELEM_DAC_Q_OFFSET)
    `NSD_REGS_CHECK(ELEM_CODE_I_OFFSET)
    `NSD_REGS_CHECK(ELEM_CODE_Q_OFFSET)
    `NSD_REGS_CHECK(ELEM_GOOD_I_OFFSET)
    `NSD_REGS_CHECK(ELEM_GOOD_Q_OFFSET)
    `NSD_REGS_CHECK(ELEM_SKEW_CODE_OFFSET)
    `NSD_REGS_CHECK(ELEM_RES_I_OFFSET)
    `NSD_REGS_CHECK(ELEM_RES_Q_OFFSET)
    `NSD_REGS_CHECK(ELEM_K_EXP_OFFSET)
    `NSD_REGS_CHECK(ELEM_RESID_REF_OFFSET)
    `NSD_REGS_CHECK(ELEM_PHI_SHIFT_OFFSET)
    `NSD_REGS_CHECK(ELEM_TRIP_CAUSE_OFFSET)
    `NSD_REGS_CHECK(ELEM_ERR_I_OFFSET)
    `NSD_REGS_CHECK(ELEM_ERR_Q_OFFSET)
    `NSD_REGS_CHECK(ELEM_GOOD_METRIC_OFFSET)
    `NSD_REGS_CHECK(ELEM_J00_OFFSET)
    `NSD_REGS_CHECK(ELEM_J01_OFFSET)
    `NSD_REGS_CHECK(ELEM_J10_OFFSET)
    `NSD_REGS_CHECK(ELEM_J11_OFFSET)
    `NSD_REGS_CHECK(ELEM_K00_OFFSET)
    `NSD_REGS_CHECK(ELEM_K01_OFFSET)
    `NSD_REGS_CHECK(ELEM_K10_OFFSET)
    `NSD_REGS_CHECK(ELEM_K11_OFFSET)
    `NSD_REGS_CHECK(ELEM_LOAD_COUNT_OFFSET)
    `NSD_REGS_CHECK(ELEM_FILT_I_OFFSET)
    `NSD_REGS_CHECK(ELEM_FILT_Q_OFFSET)
    `NSD_REGS_CHECK(ELEM_CENTRE_ERR_I_OFFSET)
    `NSD_REGS_CHECK(ELEM_CENTRE_ERR_Q_OFFSET)
    `NSD_REGS_CHECK(ELEM_WIDE_FIRST)
    `NSD_REGS_CHECK(ELEM_WIDE_LAST)
    `NSD_REGS_CHECK(STATE_MODE_LSB)
    `NSD_REGS_CHECK(STATE_MODE_W)
    `NSD_REGS_CHECK(STATE_ALARM_BIT)
    `NSD_REGS_CHECK(STATE_LOAD_PENDING_BIT)
    `NSD_REGS_CHECK(STATE_HELD_I_BIT)
    `NSD_REGS_CHECK(STATE_HELD_Q_BIT)
    `NSD_REGS_CHECK(STATE_IDENT_STEP_LSB)
    `NSD_REGS_CHECK(STATE_IDENT_STEP_W)
    `NSD_REGS_CHECK(STATE_MU_LOG2_LSB)
    `NSD_REGS_CHECK(STATE_MU_LOG2_W)
    `NSD_REGS_CHECK(STATE_REF_VALID_BIT)
    `NSD_REGS_CHECK(TRIP_NONE)
    `NSD_REGS_CHECK(TRIP_METRIC)
    `NSD_REGS_CHECK(TRIP_LIMIT)
    `NSD_REGS_CHECK(TRIP_GROWTH)
    `NSD_REGS_CHECK(TRIP_BOUND)
    `NSD_REGS_CHECK(MODE_DISABLED)
    `NSD_REGS_CHECK(MODE_SKEW)
    `NSD_REGS_CHECK(MODE_IDENTIFY)
    `NSD_REGS_CHECK(MODE_ADAPT)
    `NSD_REGS_CHECK(MODE_TRACK)
    `NSD_REGS_CHECK(MODE_PARKED)
    `NSD_REGS_CHECK(RUN_HOLD)
    `NSD_REGS_CHECK(RUN_DRAIN)
    `NSD_REGS_CHECK(RUN_RUN)

    // Verdict, statistics and histogram
    `NSD_REGS_CHECK(REG_VERDICT)
    `NSD_REGS_CHECK(REG_VERDICT_SEQ)
    `NSD_REGS_CHECK(REG_CAUSE_MASK)
    `NSD_REGS_CHECK(REG_GAIN_DEV_MAX)
    `NSD_REGS_CHECK(REG_BLOCK_DEV_MAX)
    `NSD_REGS_CHECK(REG_CAUSE_MASK_HI)
    `NSD_REGS_CHECK(REG_PWR_X)
    `NSD_REGS_CHECK(REG_PWR_Y)
    `NSD_REGS_CHECK(REG_PEAK_X)
    `NSD_REGS_CHECK(REG_CLIP_PAIR)
    `NSD_REGS_CHECK(REG_OCC_COUNT)
    `NSD_REGS_CHECK(REG_CLIP_RAIL)
    `NSD_REGS_CHECK(REG_CLIP_RAIL_1)
    `NSD_REGS_CHECK(REG_CLIP_RAIL_2)
    `NSD_REGS_CHECK(REG_CLIP_RAIL_3)
    `NSD_REGS_CHECK(VERDICT_ACCEPT_BIT)
    `NSD_REGS_CHECK(VERDICT_BLOCK_STEP_BIT)
    `NSD_REGS_CHECK(VERDICT_CAUSE_LSB)
    `NSD_REGS_CHECK(VERDICT_CAUSE_W)
    `NSD_REGS_CHECK(VERDICT_ELEM_LSB)
    `NSD_REGS_CHECK(VERDICT_ELEM_W)
    `NSD_REGS_CHECK(VERDICT_LOG2N_LSB)
    `NSD_REGS_CHECK(VERDICT_LOG2N_W)
    `NSD_REGS_CHECK(VERDICT_SEQ_PHI_SHIFT_LSB)
    `NSD_REGS_CHECK(VERDICT_SEQ_PHI_SHIFT_W)
    `NSD_REGS_CHECK(CAUSE_MASK_LOW_W)
    `NSD_REGS_CHECK(RAIL_REF_I)
    `NSD_REGS_CHECK(RAIL_REF_Q)
    `NSD_REGS_CHECK(RAIL_OBS_I)
    `NSD_REGS_CHECK(RAIL_OBS_Q)
    `NSD_REGS_CHECK(CAUSE_NONE)
    `NSD_REGS_CHECK(CAUSE_ABORT)
    `NSD_REGS_CHECK(CAUSE_HALT)
    `NSD_REGS_CHECK(CAUSE_TAIL)
    `NSD_REGS_CHECK(CAUSE_OVERRUN)
    `NSD_REGS_CHECK(CAUSE_GAP)
    `NSD_REGS_CHECK(CAUSE_GAIN_STEP)
    `NSD_REGS_CHECK(CAUSE_CLIP)
    `NSD_REGS_CHECK(CAUSE_POWER_LOW)
    `NSD_REGS_CHECK(CAUSE_POWER_HIGH)
    `NSD_REGS_CHECK(CAUSE_PAPR_LOW)
    `NSD_REGS_CHECK(CAUSE_PAPR_HIGH)
    `NSD_REGS_CHECK(CAUSE_OCCUPANCY)
    `NSD_REGS_CHECK(CAUSE_PHI_SAT)
    `NSD_REGS_CHECK(CAUSE_PHI_SCALE)
    `NSD_REGS_CHECK(CAUSE_GAP_RUN)
    `NSD_REGS_CHECK(CAUSE_DC)
    `NSD_REGS_CHECK(CAUSE_CREST)
    `NSD_REGS_CHECK(CAUSE_BLOCK_LEVEL)
    `NSD_REGS_CHECK(CAUSES)
    `NSD_REGS_CHECK(REG_HIST_BASE)
    `NSD_REGS_CHECK(REG_HIST_LAST)
    `NSD_REGS_CHECK(HIST_BINS)

    // Telemetry and solver status
    `NSD_REGS_CHECK(REG_TLM_INFO)
    `NSD_REGS_CHECK(REG_TLM_SEQ)
    `NSD_REGS_CHECK(REG_TLM_RHO2)
    `NSD_REGS_CHECK(REG_TLM_RESID)
    `NSD_REGS_CHECK(REG_TLM_CODE_I)
    `NSD_REGS_CHECK(REG_TLM_CODE_Q)
    `NSD_REGS_CHECK(REG_TLM_R3_RE)
    `NSD_REGS_CHECK(REG_TLM_R3_IM)
    `NSD_REGS_CHECK(REG_TLM_ERR_I)
    `NSD_REGS_CHECK(REG_TLM_ERR_Q)
    `NSD_REGS_CHECK(REG_TLM_MISSED)
    `NSD_REGS_CHECK(TLM_STATUS_LSB)
    `NSD_REGS_CHECK(TLM_STATUS_W)
    `NSD_REGS_CHECK(TLM_SEEDING_BIT)
    `NSD_REGS_CHECK(TLM_ELEM_LSB)
    `NSD_REGS_CHECK(TLM_ELEM_W)
    `NSD_REGS_CHECK(TLM_MODE_LSB)
    `NSD_REGS_CHECK(TLM_MODE_W)
    `NSD_REGS_CHECK(TLM_PHI_SHIFT_LSB)
    `NSD_REGS_CHECK(TLM_PHI_SHIFT_W)
    `NSD_REGS_CHECK(RES_OK)
    `NSD_REGS_CHECK(RES_SINGULAR)
    `NSD_REGS_CHECK(RES_RANGE)
    `NSD_REGS_CHECK(RES_RESIDUAL)
    `NSD_REGS_CHECK(RES_JAC_OK)
    `NSD_REGS_CHECK(RES_JAC_ILL)
    `NSD_REGS_CHECK(RES_BLOCK_STEP)

    // Event counters
    `NSD_REGS_CHECK(REG_CNT_WINDOWS)
    `NSD_REGS_CHECK(REG_CNT_OUTCOMES)
    `NSD_REGS_CHECK(REG_CNT_ACCEPTS)
    `NSD_REGS_CHECK(REG_CNT_UPDATES)
    `NSD_REGS_CHECK(REG_CNT_STALE)
    `NSD_REGS_CHECK(REG_CNT_LOADS)
    `NSD_REGS_CHECK(REG_CNT_IDENT_DONE)
    `NSD_REGS_CHECK(REG_CNT_IDENT_FAIL)
    `NSD_REGS_CHECK(REG_CNT_ROLLBACKS)
    `NSD_REGS_CHECK(REG_CNT_CONVERGE)
    `NSD_REGS_CHECK(REG_CNT_ALARMS)
    `NSD_REGS_CHECK(REG_CNT_SWITCHES)
    `NSD_REGS_CHECK(REG_CNT_HOLDS)
    `NSD_REGS_CHECK(REG_CNT_RESEEDS)
    `NSD_REGS_CHECK(EVENT_COUNTERS)
    `NSD_REGS_CHECK(REG_CNT_CAUSE_BASE)
    `NSD_REGS_CHECK(REG_CNT_CAUSE2_BASE)
    `NSD_REGS_CHECK(CAUSE2_FIRST)
    `NSD_REGS_CHECK(REG_CNT_STATUS_BASE)
    `NSD_REGS_CHECK(STATUS_COUNTERS)
    `NSD_REGS_CHECK(REG_CNT_LAST)

    // Reset values
    `NSD_REGS_CHECK(RESET_LOAD_GUARD)
    `NSD_REGS_CHECK(RESET_STARVE_LIMIT)
    `NSD_REGS_CHECK(RESET_DC_EN)
    `NSD_REGS_CHECK(RESET_DC_SHIFT)
    `NSD_REGS_CHECK(RESET_RAIL_MARGIN)
    `NSD_REGS_CHECK(RESET_TX_DELAY)
    `NSD_REGS_CHECK(RESET_GUARD_ON)
    `NSD_REGS_CHECK(RESET_GUARD_OFF)
    `NSD_REGS_CHECK(RESET_SETTLE_CYCLES)
    `NSD_REGS_CHECK(RESET_WIN_LOG2)
    `NSD_REGS_CHECK(RESET_PAPR_MIN)
    `NSD_REGS_CHECK(RESET_PAPR_MAX)
    `NSD_REGS_CHECK(RESET_CLIP_FRAC)
    `NSD_REGS_CHECK(RESET_HIST_SHIFT)
    `NSD_REGS_CHECK(RESET_OCC_BIN)
    `NSD_REGS_CHECK(RESET_GAIN_TOL)
    `NSD_REGS_CHECK(RESET_PWR_MIN)
    `NSD_REGS_CHECK(RESET_PWR_MAX)
    `NSD_REGS_CHECK(RESET_OCC_MIN)
    `NSD_REGS_CHECK(RESET_GAP_FLOOR)
    `NSD_REGS_CHECK(RESET_DET_TAU)
    `NSD_REGS_CHECK(RESET_RESID_MAX)
    `NSD_REGS_CHECK(RESET_JAC_TAU)
    `NSD_REGS_CHECK(RESET_CODE_MIN)
    `NSD_REGS_CHECK(RESET_CODE_MAX)
    `NSD_REGS_CHECK(RESET_STEP_MAX)
    `NSD_REGS_CHECK(RESET_DELTA_LOG2)
    `NSD_REGS_CHECK(RESET_IDENT_AVG_LOG2)
    `NSD_REGS_CHECK(RESET_MU_ADAPT_LOG2)
    `NSD_REGS_CHECK(RESET_MU_TRACK_LOG2)
    `NSD_REGS_CHECK(RESET_MU_HALVE_UPDATES)
    `NSD_REGS_CHECK(RESET_TRACK_HYST)
    `NSD_REGS_CHECK(RESET_GOOD_THRESH)
    `NSD_REGS_CHECK(RESET_TRACK_COUNT)
    `NSD_REGS_CHECK(RESET_SAVE_COUNT)
    `NSD_REGS_CHECK(RESET_IDENT_HOLDOFF)
    `NSD_REGS_CHECK(RESET_WD_GAIN_LOG2)
    `NSD_REGS_CHECK(RESET_WD_COUNT)
    `NSD_REGS_CHECK(RESET_ADAPT_LIMIT)
    `NSD_REGS_CHECK(RESET_TRIP_LIMIT)
    `NSD_REGS_CHECK(RESET_WD_FLOOR)
    `NSD_REGS_CHECK(RESET_START_CODE)
    `NSD_REGS_CHECK(RESET_DWELL_RESULTS)
    `NSD_REGS_CHECK(RESET_DWELL_WINDOWS)
    `NSD_REGS_CHECK(RESET_SKEW_EN)
    `NSD_REGS_CHECK(RESET_SKEW_AVG_LOG2)
    `NSD_REGS_CHECK(RESET_SKEW_MARGIN)
    `NSD_REGS_CHECK(RESET_SKEW_BUDGET)
    `NSD_REGS_CHECK(RESET_SKEW_START)
    `NSD_REGS_CHECK(RESET_BLOCK_TOL)
    `NSD_REGS_CHECK(RESET_RESID_REF_LOG2)
    `NSD_REGS_CHECK(RESET_RESID_REF_GAIN_LOG2)
    `NSD_REGS_CHECK(RESET_POOR_FIT_RESEED)
    `NSD_REGS_CHECK(RESET_CONV_FILT_LOG2)
    `NSD_REGS_CHECK(RESET_WD_FLOOR_F)
    `NSD_REGS_CHECK(RESET_GAP_RUN)
    `NSD_REGS_CHECK(RESET_DC_LIMIT)
    `NSD_REGS_CHECK(RESET_CREST_MIN)
    `NSD_REGS_CHECK(RESET_LEVEL_TOL)

    // Address macros of the header against the package arithmetic
    for (int element = 0; element < MAX_ELEMENTS; element++) begin
      check_constant($sformatf("REG_START_I_%0d", element),
                     REG_START_BASE + element * REG_START_STRIDE + START_I_OFFSET);
      check_constant($sformatf("REG_START_Q_%0d", element),
                     REG_START_BASE + element * REG_START_STRIDE + START_Q_OFFSET);
    end
    check_constant("REG_SKEW_START_0", REG_SKEW_START_BASE);
    check_constant("REG_SKEW_START_3", REG_SKEW_START_BASE + 3);
    check_constant("REG_CLIP_RAIL_N_0", REG_CLIP_RAIL);
    check_constant("REG_CLIP_RAIL_N_3", REG_CLIP_RAIL_3);
    check_constant("REG_HIST_0", REG_HIST_BASE);
    check_constant("REG_HIST_63", REG_HIST_LAST - 1);
    check_constant("REG_CNT_CAUSE_1", REG_CNT_CAUSE_BASE + 2);
    check_constant("REG_CNT_CAUSE_13", REG_CNT_CAUSE_BASE + 26);
    check_constant("REG_CNT_CAUSE_14", reg_cause_counter(CAUSE_PHI_SCALE));
    check_constant("REG_CNT_CAUSE_18", reg_cause_counter(CAUSE_BLOCK_LEVEL));
    check_constant("REG_CNT_STATUS_0", REG_CNT_STATUS_BASE);
    check_constant("REG_CNT_STATUS_6", REG_CNT_STATUS_BASE + 12);
    check_constant("REG_ELEM_1_STATE", elem_addr(1, ELEM_STATE_OFFSET));
    check_constant("REG_ELEM_3_LOAD_COUNT", elem_addr(3, ELEM_LOAD_COUNT_OFFSET));
    check_constant("REG_ELEM_3_CENTRE_ERR_Q", elem_addr(3, ELEM_CENTRE_ERR_Q_OFFSET));
    check_constant("GET_TEST", 32'h5C);
    check_constant("SET_TEST", 32'hFF0);

    // No constant of the header is left out
    for (int index = 0; index < nsd_regs_entries(); index++) begin
      if (nsd_regs_checked(index) == 0)
        fail($sformatf("header constant %s has no counterpart in the package",
                       nsd_regs_name(index)));
    end
    $display("%s: %0d constants compared, %0d in the header", test_name, header_checks,
             nsd_regs_entries());

    // The package addresses against the interface specification
    build_spec_map();
    foreach (spec_map[address]) begin
      if (reg_is_wide(reg_addr_t'(address)) != map_wide.exists(address)) begin
        fail($sformatf("0x%04h is %0s in the package and %0s in the map", address,
                       reg_is_wide(reg_addr_t'(address)) ? "two-word" : "one-word",
                       map_wide.exists(address) ? "two-word" : "one-word"));
      end
    end
  endtask

`undef NSD_REGS_CHECK

  // ---------------------------------------------------------------------------
  // SPI timing: phase sweep at 20 MHz, slow and uneven clocks, cut words
  // ---------------------------------------------------------------------------
  task automatic timed_exchange(input string what);
    reg_data_t   out_words[$];
    reg_data_t   in_words [$];
    int unsigned scratch;
    int unsigned floor_value;

    scratch     = nsd_random_range(32'hFFFF_FFFF, 0) & 16'hFFFF;
    floor_value = nsd_random_range(32'hFFFF_FFFF, 0);
    u_spi_timed.write(REG_SCRATCH, '{reg_data_t'(scratch)});
    u_spi_timed.write(REG_WD_FLOOR, '{reg_data_t'(floor_value), reg_data_t'(floor_value >> 16)});
    u_spi_timed.read(REG_ID, 4, in_words);
    expect_true(in_words[0] == ID_VALUE && in_words[1] == VERSION_VALUE &&
                in_words[3] == reg_data_t'(scratch), $sformatf(
                "%s: ID burst reads %04h %04h %04h %04h, scratch 0x%04h", what, in_words[0],
                in_words[1], in_words[2], in_words[3], scratch));
    u_spi_timed.read(REG_WD_FLOOR, 2, in_words);
    expect_true({in_words[1], in_words[0]} == floor_value, $sformatf(
                "%s: WD_FLOOR reads 0x%04h%04h, written 0x%08h", what, in_words[1], in_words[0],
                floor_value));
    if (u_spi_timed.faults() != 0) begin
      fail($sformatf(
           "%s: MISO %0d early and %0d late changes, %0d driven outside read data, %0d enable faults",
           what, u_spi_timed.miso_early, u_spi_timed.miso_late, u_spi_timed.miso_busy,
           u_spi_timed.oe_faults));
      u_spi_timed.miso_early = 0;
      u_spi_timed.miso_late  = 0;
      u_spi_timed.miso_busy  = 0;
      u_spi_timed.oe_faults  = 0;
    end
  endtask

  task automatic test_regs_spi_timing();
    real         phases  [$];
    int          cuts    [$] = '{1, 8, 15};
    reg_data_t   in_words[$];
    reg_data_t   none    [$];
    int unsigned value;

    timed_take();

    // Every phase of SCLK against clk at the fastest timing
    phases = '{0.0, 0.05};
    for (int step = 1; step < 10; step++) phases.push_back(step * REGS_CLK_PERIOD / 10.0);
    phases.push_back(REGS_CLK_PERIOD - 0.05);
    foreach (phases[index]) begin
      u_spi_timed.nominal();
      @(posedge clk);
      #(phases[index]);
      timed_exchange($sformatf("20 MHz, phase %.2f ns", phases[index]));
    end

    // Uneven duty, jitter and slow clocks
    begin
      real shapes[$][3];
      shapes = '{'{20.0, 30.0, 0.0}, '{30.0, 20.0, 0.0}, '{20.0, 30.0, 40.0}, '{50.0, 50.0, 0.0},
                 '{100.0, 400.0, 0.0}, '{500.0, 500.0, 0.0}, '{20.0, 980.0, 200.0}};
      foreach (shapes[index]) begin
        u_spi_timed.nominal();
        u_spi_timed.high_time = shapes[index][0];
        u_spi_timed.low_time  = shapes[index][1];
        u_spi_timed.jitter    = shapes[index][2];
        u_spi_timed.miso_max  = 3.0 * REGS_CLK_PERIOD;
        @(posedge clk);
        #(nsd_random_range(0, 124) / 10.0);
        timed_exchange($sformatf("SCLK high %.0f ns, low %.0f ns, jitter %.0f ns",
                                 shapes[index][0], shapes[index][1], shapes[index][2]));
      end
    end

    // A word cut by CS_n is discarded, completed words of the frame stay
    u_spi_timed.nominal();
    u_spi_timed.write(REG_SCRATCH, '{16'h1357});
    u_spi_timed.write(REG_DET_TAU, '{16'h0404, 16'h0080});
    foreach (cuts[index]) begin
      u_spi_timed.frame(1'b0, REG_SCRATCH, '{16'hFFFF}, 1, cuts[index], in_words);
      u_spi_timed.frame(1'b0, REG_DET_TAU, '{16'h0777, 16'hFFFF}, 2, cuts[index], in_words);
      u_spi_timed.frame(1'b0, REG_SCRATCH, '{16'hFFFF}, 0, cuts[index], in_words);
      u_spi_timed.frame(1'b1, REG_ID, none, 2, cuts[index], in_words);
      u_spi_timed.read(REG_SCRATCH, 1, in_words);
      expect_true(in_words[0] == 16'h1357, $sformatf(
                  "SCRATCH reads 0x%04h after a word cut at bit %0d", in_words[0], cuts[index]));
      u_spi_timed.read(REG_DET_TAU, 2, in_words);
      expect_true(in_words[0] == 16'h0777 && in_words[1] == 16'h0080, $sformatf(
                  "DET_TAU, RESID_MAX read 0x%04h 0x%04h after a burst cut at bit %0d",
                  in_words[0], in_words[1], cuts[index]));
      u_spi_timed.write(REG_DET_TAU, '{16'h0404, 16'h0080});
    end

    // Auto-increment wraps from the top of the map
    u_spi_timed.read(14'h3FFE, 4, in_words);
    expect_true(in_words[0] == 0 && in_words[1] == 0 && in_words[2] == ID_VALUE &&
                in_words[3] == VERSION_VALUE, $sformatf(
                "burst over the top of the map reads %04h %04h %04h %04h", in_words[0],
                in_words[1], in_words[2], in_words[3]));

    // Writes to read-only words and to absent element bits
    u_spi_timed.write(REG_ID, '{16'hFFFF, 16'h0000, 16'h0000});
    u_spi_timed.write(REG_CTRL, '{reg_data_t'(~field_mask(ELEMENTS) & field_mask(CTRL_ENABLE_W))});
    timed_release();
    expect_reg(REG_ID, ID_VALUE, "ID after a write");
    expect_reg(REG_VERSION, VERSION_VALUE, "VERSION after a write");
    expect_reg(REG_BUILD, ELEMENTS | (LOG2N_LOW << BUILD_LOG2N_LOW_LSB), "BUILD after a write");
    expect_reg(REG_CTRL, 0, "CTRL with only absent elements written");
    reg_write(REG_CTRL, 0);
    read_word(REG_DET_TAU, value);
    expect_true(value == 16'h0404, $sformatf("DET_TAU reads 0x%04h", value));
  endtask

  // ---------------------------------------------------------------------------
  // Every address of the map, and read-only words under write bursts
  // ---------------------------------------------------------------------------
  task automatic read_map(output reg_data_t image[$]);
    reg_data_t words[$];
    image.delete();
    for (int base = 0; base < REGS_MAP_WORDS; base += REGS_MAP_FRAME) begin
      u_spi.read(reg_addr_t'(base), REGS_MAP_FRAME, words);
      foreach (words[index]) image.push_back(words[index]);
    end
  endtask

  task automatic test_regs_map();
    reg_data_t image[$];
    reg_data_t again[$];
    int        run_start;
    reg_data_t words[$];
    int        written;

    // Pairs are withheld, so the live status stays still
    build_spec_map();
    #1 adc_valid = 1'b0;
    read_map(image);
    foreach (image[address]) check_map_word(address, image[address], "map read after reset");

    // Random data over every run of read-only or unmapped words
    run_start = -1;
    written = 0;
    for (int address = 0; address <= REGS_MAP_WORDS; address++) begin
      bit writable;
      writable = address == REGS_MAP_WORDS ||
          (spec_map.exists(address) && spec_map[address].access != ACCESS_RO);
      if (!writable && run_start < 0) run_start = address;
      if (writable && run_start >= 0) begin
        for (int base = run_start; base < address; base += REGS_MAP_FRAME) begin
          words.delete();
          for (int index = base; index < address && index < base + REGS_MAP_FRAME; index++)
            words.push_back(reg_data_t'(nsd_random_range(32'hFFFF_FFFF, 0)));
          u_spi.write(reg_addr_t'(base), words);
          written += words.size();
        end
        run_start = -1;
      end
    end

    read_map(again);
    foreach (image[address]) begin
      expect_true(again[address] == image[address], $sformatf(
                  "0x%04h reads 0x%04h after writes to read-only words, 0x%04h before",
                  address, again[address], image[address]));
    end

    // Every read-write word takes random data and its reset value back, CTRL
    // aside, so that no element starts
    begin
      int unsigned expected[int];
      int unsigned value;
      foreach (spec_map[address]) begin
        if (spec_map[address].access == ACCESS_RW && address != REG_CTRL) begin
          expected[address] = nsd_random_range(32'hFFFF_FFFF, 0) & field_mask(spec_map[address].width);
          u_spi.write(reg_addr_t'(address), '{reg_data_t'(expected[address])});
        end
      end
      // The short-fault limits and the growth floor reach the units
      expect_true(core_cfg.gap_run == expected[REG_GAP_RUN] &&
                  core_cfg.dc_limit == expected[REG_DC_LIMIT] &&
                  core_cfg.crest_min == expected[REG_CREST_MIN] &&
                  core_cfg.level_tol == expected[REG_LEVEL_TOL] &&
                  core_cfg.wd_floor_f == expected[REG_WD_FLOOR_F], $sformatf(
                  "configuration %0h %0h %0h %0h %0h after writes of %0h %0h %0h %0h %0h",
                  core_cfg.gap_run, core_cfg.dc_limit, core_cfg.crest_min, core_cfg.level_tol,
                  core_cfg.wd_floor_f, expected[REG_GAP_RUN], expected[REG_DC_LIMIT],
                  expected[REG_CREST_MIN], expected[REG_LEVEL_TOL], expected[REG_WD_FLOOR_F]));
      foreach (expected[address]) begin
        read_word(reg_addr_t'(address), value);
        expect_true(value == expected[address], $sformatf(
                    "0x%04h reads 0x%04h after a write of 0x%04h", address, value,
                    expected[address]));
        u_spi.write(reg_addr_t'(address), '{reg_data_t'(spec_map[address].reset)});
      end
      foreach (expected[address]) begin
        read_word(reg_addr_t'(address), value);
        check_map_word(address, value, "read-write word restored");
      end
      $display("%s: %0d read-write words written and read back", test_name, expected.size());
    end

    $display("%s: %0d words read twice, %0d read-only or unmapped words written", test_name,
             image.size(), written);
    #1 adc_valid = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Two-word limit written under short windows
  // ---------------------------------------------------------------------------
  task automatic check_no_power_high(input string what);
    expect_true(obs_cause_count[CAUSE_POWER_HIGH] == 0, $sformatf(
                "%s: %0d windows rejected as POWER_HIGH", what, obs_cause_count[CAUSE_POWER_HIGH]));
  endtask

  // PWR_MAX high word alone, with the testbench's limit shadow told the outcome
  task automatic high_word_write(input int unsigned high, input int unsigned expected);
    int field = wide_field(REG_PWR_MAX);
    wide_old[field]     = wide_value(field);
    wide_new[field]     = expected;
    wide_pending[field] = 1'b1;
    write_words(REG_PWR_MAX + 1, high, 1);
    cycles(4);
    wide_pending[field] = 1'b0;
  endtask

  task automatic test_regs_wide_atomic();
    longint      n = window_cycles();
    int unsigned power;
    int unsigned value;
    int unsigned low;
    int unsigned high;
    int          first;

    // Mean power lies below 0x10000, so only a torn value of 0x10000 fails
    cfg.pwr_max = POW_W'(32'h0_FFFF);
    start_engine();
    wait_verdicts(2, 4 * n + 20_000);
    reg_read(REG_PWR_X, power);
    expect_true(power < 32'h1_0000 && power >= RESET_PWR_MIN, $sformatf(
                "mean power %0d leaves no room for the test", power));

    // Whole writes at random moments, low word first in one frame
    for (int round = 0; round < 40; round++) begin
      cycles(nsd_random_range(0, int'(n)));
      cfg.pwr_max = POW_W'(round % 2 == 0 ? 32'h1_0000 : 32'h0_FFFF);
      reg_write(REG_PWR_MAX, cfg.pwr_max);
    end
    check_no_power_high("whole writes");

    // Low word alone is staged, and windows keep the old limit
    cfg.pwr_max = POW_W'(32'h0_FFFF);
    reg_write(REG_PWR_MAX, cfg.pwr_max);
    write_words(REG_PWR_MAX, 0, 1);
    wait_verdicts(3, 5 * n + 20_000);
    check_no_power_high("low word staged");
    reg_read(REG_PWR_MAX, value);
    expect_true(value == 32'h0_FFFF, $sformatf(
                "PWR_MAX reads 0x%05h with only the low word written, expected 0x0FFFF", value));
    high_word_write(1, 32'h1_0000);
    reg_read(REG_PWR_MAX, value);
    expect_true(value == 32'h1_0000, $sformatf(
                "PWR_MAX reads 0x%05h after the high word, expected 0x10000", value));

    // Another two-word register in between drops the staged low word
    write_words(REG_PWR_MAX, 16'h2345, 1);
    write_words(REG_GAP_FLOOR, cfg.gap_floor, 2);
    high_word_write(2, 32'h2_0000);
    reg_read(REG_PWR_MAX, value);
    expect_true(value == 32'h2_0000, $sformatf(
                "PWR_MAX reads 0x%05h, staged low word of another register kept", value));
    cfg.pwr_max = POW_W'(32'h2_0000);

    // The low word read latches the high word of a live value
    first = int'(nsd_loop_pkg::loop_window_results);
    wait_verdicts(1, 3 * n + 20_000);
    for (int round = 0; round < 4; round++) begin
      int results;
      int count;
      read_word(REG_TLM_R3_RE, low);
      results = nsd_loop_pkg::loop_results.size();
      wait_verdicts(2, 4 * n + 20_000);
      read_word(REG_TLM_R3_RE + 1, high);
      count = 0;
      for (int index = results - 2; index < results; index++) begin
        int unsigned r3;
        if (index < 0) continue;
        r3 = sign_extend(nsd_loop_pkg::loop_results[index].r3_re & field_mask(R3_W), R3_W);
        if (r3 == {high[15:0], low[15:0]}) count++;
      end
      expect_true(results == 0 || count != 0, $sformatf(
                  "TLM_R3_RE read in two frames gives 0x%04h%04h, not a result's r3", high, low));
    end
    expect_true(int'(nsd_loop_pkg::loop_window_results) > first, "no result during the latch test");
  endtask

  // ---------------------------------------------------------------------------
  // Histogram and telemetry reads under N = 1,024, with and without the hold
  // ---------------------------------------------------------------------------
  task automatic read_histogram(output int unsigned counts[HIST_BINS]);
    reg_data_t words[$];
    u_spi.read(REG_HIST_BASE, 2 * HIST_BINS, words);
    foreach (counts[bin]) counts[bin] = {words[2*bin+1], words[2*bin]};
  endtask

  task automatic check_telemetry(input int index, input string what);
    nsd_loop_pkg::loop_result_t result;
    regs_result_t               state;
    reg_data_t                  words[$];
    int unsigned                info;

    result = nsd_loop_pkg::loop_results[index];
    state  = regs_results[index];
    u_spi.read(REG_TLM_INFO, REG_TLM_MISSED - REG_TLM_INFO, words);
    info = result.status | (int'(result.seeding) << TLM_SEEDING_BIT) | (result.elem << TLM_ELEM_LSB) |
        (result.mode << TLM_MODE_LSB) | (result.phi_shift << TLM_PHI_SHIFT_LSB);
    expect_true(words[0] == info, $sformatf(
                "%s: TLM_INFO 0x%04h, expected 0x%04h", what, words[0], info));
    expect_true(words[1] == result.seq, $sformatf(
                "%s: TLM_SEQ %0d, expected %0d", what, words[1], result.seq));
    expect_true(words[2] == result.rho2, $sformatf(
                "%s: TLM_RHO2 0x%04h, expected 0x%04h", what, words[2], result.rho2));
    expect_true(words[4] == state.code_i && words[5] == state.code_q, $sformatf(
                "%s: TLM_CODE %0d %0d, expected %0d %0d", what, words[4], words[5], state.code_i,
                state.code_q));
    expect_true({words[17], words[16]} == sign_extend(result.r3_re & field_mask(R3_W), R3_W) &&
                {words[19], words[18]} == sign_extend(result.r3_im & field_mask(R3_W), R3_W),
                $sformatf("%s: TLM_R3 0x%04h%04h 0x%04h%04h, expected %0d %0d", what, words[17],
                          words[16], words[19], words[18], result.r3_re, result.r3_im));
    expect_true({words[21], words[20]} == sign_extend(state.err_i & field_mask(ERR_W), ERR_W) &&
                {words[23], words[22]} == sign_extend(state.err_q & field_mask(ERR_W), ERR_W),
                $sformatf("%s: TLM_ERR 0x%04h%04h 0x%04h%04h, expected %0d %0d", what, words[21],
                          words[20], words[23], words[22], state.err_i, state.err_q));
  endtask

  task automatic wait_result();
    int unsigned results = nsd_loop_pkg::loop_window_results;
    longint      stop = cycle + 4 * window_cycles() + 20_000;
    while (nsd_loop_pkg::loop_window_results == results && cycle < stop) @(posedge clk);
    if (nsd_loop_pkg::loop_window_results == results) fail("no solver result");
    cycles(2);
  endtask

  task automatic test_regs_hist_tlm();
    longint      n = window_cycles();
    int unsigned counts[HIST_BINS];
    int unsigned held[HIST_BINS];
    int unsigned value;
    int          held_result;
    int unsigned hold_first;
    int unsigned hold_last;
    int unsigned release_first;
    int unsigned release_last;
    int          windows_spanned;

    cfg.boundary_load_en = 1'b1;
    regs_strobe_on = 1'b1;
    start_engine();
    wait_verdicts(3, 5 * n + 20_000);

    // Without the hold each bin is one window's count, counts may differ in window
    hist_copies.delete();
    hist_watch = 1'b1;
    @(posedge clk);
    #2;
    read_histogram(counts);
    hist_watch = 1'b0;
    windows_spanned = hist_copies.size();
    foreach (counts[bin]) begin
      bit found = 1'b0;
      foreach (hist_copies[copy]) if (hist_copies[copy][bin] == counts[bin]) found = 1'b1;
      expect_true(found, $sformatf(
                  "histogram bin %0d reads %0d, in no window copy during the read", bin, counts[bin]));
    end
    $display("%s: histogram read without the hold spanned %0d window copies", test_name,
             windows_spanned);
    expect_true(windows_spanned > 1, "histogram read without the hold saw one window only");

    // With the hold, one window's copy and every telemetry word of one result.
    // The writes follow a result, so that none lands while they run.
    wait_result();
    cfg.tlm_hold = 1'b1;
    hold_first   = nsd_loop_pkg::loop_window_results;
    reg_write(REG_CTRL, ctrl_word());
    hold_last   = nsd_loop_pkg::loop_window_results;
    held_result = nsd_loop_pkg::loop_results.size() - 1;
    expect_true(hold_first == hold_last, "a result landed during the hold write");
    cycles(4);
    foreach (held[bin]) held[bin] = nsd_obs_hist(bin);
    wait_verdicts(2, 4 * n + 20_000);
    read_histogram(counts);
    foreach (counts[bin]) begin
      expect_true(counts[bin] == held[bin], $sformatf(
                  "held histogram bin %0d reads %0d, window copy %0d", bin, counts[bin], held[bin]));
    end
    if (held_result >= 0) check_telemetry(held_result, "held telemetry");
    else fail("no result before the telemetry hold");
    wait_verdicts(4, 6 * n + 20_000);
    wait_result();
    if (held_result >= 0) check_telemetry(held_result, "telemetry still held");
    cfg.tlm_hold = 1'b0;
    release_first = nsd_loop_pkg::loop_window_results;
    reg_write(REG_CTRL, ctrl_word());
    release_last = nsd_loop_pkg::loop_window_results;
    reg_read(REG_TLM_MISSED, value);
    expect_true(value >= release_first - hold_last && value <= release_last - hold_first,
                $sformatf("TLM_MISSED reads %0d, %0d to %0d results during the hold", value,
                          release_first - hold_last, release_last - hold_first));
    expect_true(release_first != hold_last, "no result missed during the hold");

    // Released, the snapshot follows again, and the counter clears on command
    wait_verdicts(3, 5 * n + 20_000);
    drain();
    check_telemetry(nsd_loop_pkg::loop_results.size() - 1, "telemetry after the hold");
    reg_write(REG_COMMAND, 1 << COMMAND_CNT_CLEAR_BIT);
    expect_reg(REG_TLM_MISSED, 0, "TLM_MISSED after CNT_CLEAR");
    regs_strobe_on = 1'b0;
    scoreboard_clear();
  endtask

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  bit irq_quiet;

  // Every enable is clear while the tests wait for an event
  always @(posedge clk) begin
    if (irq_quiet && irq !== 1'b0) fail("irq high while IRQ_ENABLE is clear");
  end

  task automatic irq_wait(input int irq_bit, input longint limit, input string what);
    int unsigned status;
    longint      stop = cycle + limit;
    irq_quiet = 1'b1;
    do begin
      cycles(REGS_POLL_CYCLES);
      reg_read(REG_IRQ_STATUS, status);
    end while (!status[irq_bit] && cycle < stop);
    irq_quiet = 1'b0;
    if (!status[irq_bit]) fail($sformatf("%s: IRQ_STATUS bit %0d never set", what, irq_bit));
  endtask

  // With the engine idle: enable gates irq, writing 0 keeps the bit, writing 1 clears it
  task automatic irq_check_bit(input int irq_bit, input string what);
    int unsigned status;
    int unsigned others;

    reg_read(REG_IRQ_STATUS, status);
    expect_true(status[irq_bit], $sformatf("%s: status bit %0d not set", what, irq_bit));
    others = status & field_mask(IRQ_W) & ~(1 << irq_bit);
    reg_write(REG_IRQ_ENABLE, 0);
    cycles(2);
    expect_true(irq === 1'b0, $sformatf("%s: irq high with every enable clear", what));
    reg_write(REG_IRQ_ENABLE, field_mask(IRQ_W) & ~(1 << irq_bit));
    cycles(2);
    expect_true(irq === |others, $sformatf(
                "%s: irq %b with status 0x%02h and bit %0d disabled", what, irq, status, irq_bit));
    reg_write(REG_IRQ_ENABLE, 1 << irq_bit);
    cycles(2);
    expect_true(irq === 1'b1, $sformatf("%s: irq low with its bit enabled", what));
    reg_write(REG_IRQ_STATUS, 0);
    cycles(2);
    expect_true(irq === 1'b1, $sformatf("%s: irq low after writing 0 to the status", what));
    reg_write(REG_IRQ_STATUS, 1 << irq_bit);
    cycles(2);
    expect_true(irq === 1'b0, $sformatf("%s: irq high after write-one-to-clear", what));
    expect_reg(REG_IRQ_STATUS, others, {what, ", after clearing its bit"});
    reg_write(REG_IRQ_ENABLE, 0);
  endtask

  task automatic irq_stop();
    cfg.enable = '0;
    reg_write(REG_CTRL, ctrl_word());
    drain();
  endtask

  task automatic expect_counter(input reg_addr_t address, input string what);
    int unsigned value;
    reg_read(address, value);
    expect_true(value != 0, $sformatf("%s counter reads 0", what));
  endtask

  task automatic test_regs_irq();
    longint n = window_cycles();
    int     opt_i;
    int     opt_q;

    cfg.boundary_load_en = 1'b1;
    regs_strobe_on = 1'b1;

    // Identification done, then rollback and alarm after two updates without TRACK
    cfg.good_thresh = '0;
    cfg.adapt_limit = 8'd2;
    cfg.trip_limit  = 4'd0;
    start_engine();
    irq_wait(IRQ_IDENT_DONE_BIT, 80 * n, "identification done");
    irq_wait(IRQ_ROLLBACK_BIT, 80 * n, "rollback");
    irq_stop();
    irq_check_bit(IRQ_IDENT_DONE_BIT, "identification done");
    irq_check_bit(IRQ_ROLLBACK_BIT, "rollback");
    irq_check_bit(IRQ_ALARM_BIT, "alarm after rollback");
    reg_write(REG_IRQ_STATUS, field_mask(IRQ_W));
    expect_counter(REG_CNT_IDENT_DONE, "CNT_IDENT_DONE");
    expect_counter(REG_CNT_ROLLBACKS, "CNT_ROLLBACKS");

    // Convergence from the plant's optimum with a wide good threshold. The
    // unfiltered judgement lets TRACK come at the first update, within the
    // wait of this scenario.
    opt_i = int'(nsd_plant_get(0, "opt_i") + 0.5);
    opt_q = int'(nsd_plant_get(0, "opt_q") + 0.5);
    cfg.good_thresh = 16'hFFFF;
    cfg.track_count = 8'd1;
    cfg.conv_filt_log2 = 3'd0;
    cfg.adapt_limit = 8'(RESET_ADAPT_LIMIT);
    for (int element = 0; element < ELEMENTS; element++) begin
      cfg.start_i[element] = CODE_W'(opt_i);
      cfg.start_q[element] = CODE_W'(opt_q);
    end
    start_engine();
    irq_wait(IRQ_CONVERGE_BIT, 100 * n, "convergence");
    irq_stop();
    irq_check_bit(IRQ_CONVERGE_BIT, "convergence");
    reg_write(REG_IRQ_STATUS, field_mask(IRQ_W));
    expect_counter(REG_CNT_CONVERGE, "CNT_CONVERGE");

    // A Jacobian limit that no matrix passes
    cfg.conv_filt_log2 = 3'(RESET_CONV_FILT_LOG2);
    cfg.jac_tau = 16'hFFFF;
    start_engine();
    irq_wait(IRQ_IDENT_FAIL_BIT, 80 * n, "identification failed");
    irq_stop();
    irq_check_bit(IRQ_IDENT_FAIL_BIT, "identification failed");
    irq_check_bit(IRQ_ALARM_BIT, "alarm after a rejected Jacobian");
    reg_write(REG_IRQ_STATUS, field_mask(IRQ_W));
    expect_counter(REG_CNT_IDENT_FAIL, "CNT_IDENT_FAIL");

    // Starvation: every window below the power limit
    cfg.jac_tau = 16'(RESET_JAC_TAU);
    cfg.pwr_min = '1;
    reg_write(REG_STARVE_LIMIT, 4);
    start_engine();
    irq_wait(IRQ_STARVE_BIT, 20 * n, "starvation");
    irq_stop();
    irq_check_bit(IRQ_STARVE_BIT, "starvation");

    // Set once: further rejected windows do not raise it again
    start_engine();
    wait_verdicts(6, 10 * n + 20_000);
    irq_stop();
    expect_reg(REG_IRQ_STATUS, 0, "STARVE after more rejected windows");
    regs_strobe_on = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // STARVE_LIMIT lowered below the count
  // ---------------------------------------------------------------------------
  // Short bursts abort every window, so each burst adds one outcome without a
  // solved window. The limit is then written below the count with TX off.
  // Only the next outcome may set STARVE, and it does so once.
  localparam int STARVE_BURSTS     = 20;
  localparam int STARVE_BURST_HIGH = 400;
  localparam int STARVE_BURST_LOW  = 200;
  localparam int STARVE_LOW_LIMIT  = 10;

  bit          starve_watch;
  int unsigned starve_irq_rises;
  logic        starve_irq_before;

  always @(posedge clk) begin
    if (starve_watch && irq === 1'b1 && starve_irq_before !== 1'b1) starve_irq_rises++;
    starve_irq_before = irq;
  end

  task automatic starve_burst();
    set_tx(1'b1);
    cycles(STARVE_BURST_HIGH - 1);
    set_tx(1'b0);
    cycles(STARVE_BURST_LOW - 1);
  endtask

  // Every window that opened has its verdict
  task automatic starve_settle(input string what, output int unsigned windows);
    int unsigned outcomes;
    longint      stop = cycle + 20_000;

    do begin
      cycles(200);
      reg_read(REG_CNT_WINDOWS, windows);
      reg_read(REG_CNT_OUTCOMES, outcomes);
    end while (outcomes != windows && cycle < stop);
    $display("%s: %s, CNT_WINDOWS %0d, CNT_OUTCOMES %0d, %0d accepted", test_name, what,
             windows, outcomes, obs_accepts);
    expect_true(outcomes == windows, $sformatf("%s: %0d outcomes of %0d windows", what, outcomes,
                                               windows));
  endtask

  task automatic starve_expect(input bit set, input string what);
    int unsigned status;
    reg_read(REG_IRQ_STATUS, status);
    cycles(2);
    $display("%s: %s, IRQ_STATUS 0x%02h, irq %b, %0d irq rises", test_name, what, status, irq,
             starve_irq_rises);
    expect_true(status[IRQ_STARVE_BIT] == set && irq === set, $sformatf(
                "%s: STARVE %0d and irq %b, expected %0d", what, status[IRQ_STARVE_BIT], irq,
                set));
  endtask

  task automatic test_regs_starve_lowered();
    int unsigned windows;
    int unsigned opened;

    for (int burst = 0; burst < STARVE_BURSTS; burst++) starve_burst();
    starve_settle("after the bursts", windows);
    expect_true(windows > STARVE_LOW_LIMIT && obs_accepts == 0, $sformatf(
                "%0d windows with %0d accepted, expected more than %0d refused", windows,
                obs_accepts, STARVE_LOW_LIMIT));
    expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS below the reset limit");

    // Limit lowered with no outcome in flight
    reg_write(REG_IRQ_ENABLE, 1 << IRQ_STARVE_BIT);
    starve_irq_rises = 0;
    starve_watch = 1'b1;
    reg_write(REG_STARVE_LIMIT, STARVE_LOW_LIMIT);
    starve_expect(1'b0, $sformatf("STARVE_LIMIT %0d written below the count", STARVE_LOW_LIMIT));
    reg_write(REG_IRQ_STATUS, 1 << IRQ_STARVE_BIT);
    starve_expect(1'b0, "after a W1C of STARVE");
    expect_true(starve_irq_rises == 0, $sformatf("irq rose %0d times with no outcome",
                                                 starve_irq_rises));

    // One more outcome sets it once
    opened = windows;
    starve_burst();
    starve_settle("after one more burst", windows);
    expect_true(windows == opened + 1, $sformatf("%0d windows opened in the last burst, expected 1",
                                                 windows - opened));
    starve_expect(1'b1, "after one more outcome");
    expect_true(starve_irq_rises == 1, $sformatf("irq rose %0d times, expected once",
                                                 starve_irq_rises));

    // Cleared, it stays clear while TX is off
    reg_write(REG_IRQ_STATUS, 1 << IRQ_STARVE_BIT);
    starve_expect(1'b0, "after the second W1C");
    cycles(DRAIN_CYCLES);
    starve_expect(1'b0, "with TX off after the second W1C");
    expect_true(starve_irq_rises == 1, $sformatf("irq rose %0d times, expected once",
                                                 starve_irq_rises));
    starve_watch = 1'b0;
    reg_write(REG_IRQ_ENABLE, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Resets in each state, with an access and a pair in the first cycle after
  // ---------------------------------------------------------------------------
  bit reset_watch;

  // Nothing is accepted or driven while the internal reset is asserted
  always @(posedge clk) begin
    if (reset_watch && core_rst_n_sync !== 1'b1) begin
      for (int element = 0; element < ELEMENTS; element++) begin
        expect_true(dac_i[element] == 8'd128 && dac_q[element] == 8'd128, $sformatf(
                    "element %0d DAC codes %0d %0d in reset", element, dac_i[element],
                    dac_q[element]));
      end
      expect_true(dac_load === '0 && irq === 1'b0 && spi_miso_oe === 1'b0 && spi_miso === 1'b0,
                  $sformatf("in reset: dac_load %b irq %b spi_miso_oe %b spi_miso %b", dac_load,
                            irq, spi_miso_oe, spi_miso));
      expect_true(obs_sel === '0 && obs_skew === SKEW_W'(RESET_SKEW_START), $sformatf(
                  "in reset: obs_sel %0d obs_skew %0d", obs_sel, obs_skew));
    end
  end

  // The counters restart at reset, and so does the count of model verdicts
  function automatic void reset_scoreboard();
    int unsigned mismatches = obs_mismatches;
    scoreboard_clear();
    obs_mismatches = mismatches;
  endfunction

  task automatic reset_and_access(input string what, input bit frame_across);
    reg_data_t   words[$];
    int unsigned value;

    reset_watch = 1'b1;
    timed_take();
    u_spi_timed.nominal();

    // Reset between edges. A frame that runs across it must be ignored to its end.
    #(CLK_HALF * 0.7);
    rst_n = 1'b0;
    reset_scoreboard();
    if (frame_across) begin
      fork
        u_spi_timed.write(REG_SCRATCH, '{16'hA5A5, 16'h5A5A, 16'h0F0F});
      join_none
      #(700.0);
    end else begin
      u_spi_timed.frame(1'b0, REG_SCRATCH, '{16'hA5A5}, 1, 0, words);
    end
    cycles(3);
    #1 rst_n = 1'b1;
    if (frame_across) wait fork;

    // The internal reset ends at the second edge. The third edge is the first
    // to accept inputs, so the frame starts and a pair arrives right after it.
    if (!frame_across) begin
      repeat (RESET_SYNC_CYCLES) @(posedge clk);
      #0.5;
      expect_true(core_rst_n_sync === 1'b1, $sformatf("%s: reset not released", what));
      tx_en = 1'b1;
      @(posedge clk);
      #0.3;
      u_spi_timed.read(REG_ID, 2, words);
      expect_true(words[0] == ID_VALUE && words[1] == VERSION_VALUE, $sformatf(
                  "%s: first access after reset reads %04h %04h", what, words[0], words[1]));
    end
    reset_watch = 1'b0;
    timed_release();
    set_tx(1'b0);
    expect_true(u_spi_timed.faults() == 0, $sformatf("%s: MISO faults around reset", what));

    // Every state from reset. The engine ran in RUN while tx_en was high, so
    // the counters are compared with the windows the model saw since the reset.
    cycles(DRAIN_CYCLES);
    expect_reg(REG_SCRATCH, 0, {what, ", SCRATCH"});
    expect_reg(REG_CTRL, 0, {what, ", CTRL"});
    expect_reg(REG_IRQ_STATUS, 0, {what, ", IRQ_STATUS"});
    check_counters();
    expect_reg(REG_TLM_MISSED, 0, {what, ", TLM_MISSED"});
    for (int element = 0; element < ELEMENTS; element++) begin
      reg_read(elem_addr(element, ELEM_STATE_OFFSET), value);
      expect_true(value[STATE_MODE_LSB+:STATE_MODE_W] == MODE_DISABLED &&
                  !value[STATE_LOAD_PENDING_BIT], $sformatf(
                  "%s: element %0d STATE 0x%04h after reset", what, element, value));
      expect_reg(elem_addr(element, ELEM_DAC_I_OFFSET), 128, {what, ", DAC_I"});
      expect_reg(elem_addr(element, ELEM_LOAD_COUNT_OFFSET), 0, {what, ", LOAD_COUNT"});
      expect_true(dac_i[element] == 8'd128 && dac_q[element] == 8'd128, $sformatf(
                  "%s: element %0d DAC codes %0d %0d after reset", what, element, dac_i[element],
                  dac_q[element]));
    end
    expect_true(irq === 1'b0, {what, ": irq after reset"});

    cfg_defaults();
  endtask

  task automatic test_regs_reset();
    framer_t     state;
    longint      n = window_cycles();
    int unsigned value;
    int unsigned accepts;

    // Mid-window
    start_engine();
    wait_verdicts(1, 3 * n + 20_000);
    wait_open_window(int'(n / 2), int'(n / 2 + 16), state, 2 * n);
    reset_and_access("mid-window", 1'b0);

    // Mid-frame, with the frame running on past the release
    start_engine();
    wait_verdicts(1, 3 * n + 20_000);
    reset_and_access("mid-frame", 1'b1);
    reg_write(REG_SCRATCH, 16'h1234);
    expect_reg(REG_SCRATCH, 16'h1234, "SCRATCH after the cut frame");

    // Mid-solve, shortly after an accepted close
    start_engine();
    accepts = obs_accepts;
    while (obs_accepts == accepts) @(posedge clk);
    cycles(40);
    reset_and_access("mid-solve", 1'b0);

    // Mid-identification, at the minus-I point
    cfg.boundary_load_en = 1'b1;
    regs_strobe_on = 1'b1;
    start_engine();
    begin
      longint stop = cycle + 60 * n;
      while (nsd_loop_pkg::loop_ident_step[0] != int'(IDENT_MINUS_I) && cycle < stop)
        @(posedge clk);
      expect_true(nsd_loop_pkg::loop_ident_step[0] == int'(IDENT_MINUS_I),
                  "identification never reached the minus-I point");
    end
    regs_strobe_on = 1'b0;
    reset_and_access("mid-identification", 1'b0);

    // With a load pending, which no load opportunity has granted
    for (int element = 0; element < ELEMENTS; element++) begin
      cfg.start_i[element] = CODE_W'(140);
      cfg.start_q[element] = CODE_W'(116);
    end
    set_tx(1'b1);
    cycles(100);
    start_engine();
    cycles(200);
    reg_read(elem_addr(0, ELEM_STATE_OFFSET), value);
    expect_true(value[STATE_LOAD_PENDING_BIT], $sformatf(
                "no load pending before the reset, STATE 0x%04h", value));
    expect_true(dac_i[0] == 8'd128, "DAC loaded without a load opportunity");
    reset_and_access("load pending", 1'b0);

    // Back to normal traffic
    start_engine();
    wait_verdicts(3, 5 * n + 20_000);
    expect_true(obs_accepts != 0, "no window accepted after the resets");
  endtask

  // ---------------------------------------------------------------------------
  // High-word latch over one-word read frames
  // ---------------------------------------------------------------------------
  // Each untimed frame below shifts out exactly one data word. The slave still
  // fetches the word after it, which must leave the latch alone.
  task automatic expect_word(input reg_addr_t address, input int unsigned expected,
                             input string what);
    int unsigned value;
    read_word(address, value);
    expect_true(value == expected, $sformatf(
                "%s: 0x%04h read alone gives 0x%04h, expected 0x%04h", what, address, value,
                expected));
  endtask

  task automatic test_regs_high_latch();
    reg_data_t words[$];
    reg_data_t none [$];

    // Latched copy kept over a frame whose next word is another low word
    reg_write(REG_PWR_MIN, 32'h3_1111);
    expect_word(REG_PWR_MIN, 16'h1111, "PWR_MIN low word");
    reg_write(REG_PWR_MIN, 32'h7_2222);
    expect_word(REG_PWR_MIN + 1, 16'h0003, "PWR_MIN high word, first read");
    expect_word(REG_PWR_MIN + 1, 16'h0003, "PWR_MIN high word, second read");
    expect_word(REG_PWR_MIN, 16'h2222, "PWR_MIN low word after the write");
    expect_word(REG_PWR_MIN + 1, 16'h0007, "PWR_MIN high word after the low word");

    // Live value while no low word of the register was shifted out
    reg_write(REG_GAP_FLOOR, 32'h7_1234);
    expect_word(REG_OCC_MIN + 1, 16'h0000, "OCC_MIN high word");
    expect_word(REG_GAP_FLOOR + 1, 16'h0007, "GAP_FLOOR high word, first read");
    reg_write(REG_GAP_FLOOR, 32'h2_6D84);
    expect_word(REG_GAP_FLOOR + 1, 16'h0002, "GAP_FLOOR high word after a new write");

    // One bit of a low word clocked before spi_cs_n rises takes the latch
    reg_write(REG_PWR_MAX, 32'h5_4321);
    timed_take();
    u_spi_timed.nominal();
    u_spi_timed.frame(1'b1, REG_PWR_MIN + 1, none, 2, 1, words);
    timed_release();
    expect_true(words[0] == 16'h0007, $sformatf(
                "PWR_MIN high word in the cut frame reads 0x%04h, expected 0x0007", words[0]));
    reg_write(REG_PWR_MAX, 32'h6_4321);
    expect_word(REG_PWR_MAX + 1, 16'h0005, "PWR_MAX high word after one bit of its low word");
    expect_word(REG_PWR_MIN + 1, 16'h0007, "PWR_MIN high word after the cut frame");

    cfg.pwr_min   = POW_W'(32'h7_2222);
    cfg.pwr_max   = POW_W'(32'h6_4321);
    cfg.gap_floor = POW_W'(32'h2_6D84);
  endtask

  // ---------------------------------------------------------------------------
  // Skew search started by COMMAND.SKEW_SEARCH
  // ---------------------------------------------------------------------------
  localparam int REGS_SKEW_BUDGET = 4;

  // One commanded search of elem, started from IDENTIFY
  task automatic skew_command(input int elem, input int unsigned command, input longint limit);
    int unsigned value;
    int          start = int'(cfg.skew_start[elem]);
    bit          seen_lower;
    bit          seen_upper;
    longint      stop;

    stop = cycle + limit;
    while (nsd_loop_pkg::loop_mode[elem] != int'(MODE_IDENTIFY) && cycle < stop) @(posedge clk);
    expect_true(nsd_loop_pkg::loop_mode[elem] == int'(MODE_IDENTIFY), $sformatf(
                "element %0d not in IDENTIFY before the command", elem));
    reg_write(REG_COMMAND, command);
    cycles(4);
    reg_read(elem_addr(elem, ELEM_STATE_OFFSET), value);
    expect_true(value[STATE_MODE_LSB+:STATE_MODE_W] == MODE_SKEW, $sformatf(
                "element %0d STATE 0x%04h after COMMAND 0x%04h, mode not SKEW", elem, value,
                command));

    // Both neighbours of the start code are measured before the first decision
    seen_lower = 1'b0;
    seen_upper = 1'b0;
    while (nsd_loop_pkg::loop_mode[elem] == int'(MODE_SKEW) && cycle < stop) begin
      @(posedge clk);
      if (obs_sel == elem && obs_skew == SKEW_W'(start - 1)) seen_lower = 1'b1;
      if (obs_sel == elem && obs_skew == SKEW_W'(start + 1)) seen_upper = 1'b1;
    end
    expect_true(nsd_loop_pkg::loop_mode[elem] == int'(MODE_IDENTIFY), $sformatf(
                "element %0d search not ended within %0d cycles", elem, limit));
    expect_true(seen_lower && seen_upper, $sformatf(
                "element %0d search from %0d never set obs_skew to both neighbours", elem, start));
    reg_read(elem_addr(elem, ELEM_SKEW_CODE_OFFSET), value);
    $display("%s: COMMAND 0x%04h, element %0d searched from %0d to %0d", test_name, command, elem,
             start, value);
    expect_true(int'(value) >= start - REGS_SKEW_BUDGET && int'(value) <= start + REGS_SKEW_BUDGET,
                $sformatf("element %0d search from %0d ended at %0d, budget %0d", elem, start,
                          value, REGS_SKEW_BUDGET));
  endtask

  task automatic test_regs_skew_command();
    longint limit = 200 * window_cycles();

    cfg.skew_avg_log2 = 3'd0;
    cfg.skew_budget   = 6'(REGS_SKEW_BUDGET);
    foreach (cfg.skew_start[e]) cfg.skew_start[e] = SKEW_W'(30 + e);
    start_engine();
    skew_command(0, 32'h0010, limit);
    if (ELEMENTS == 1) begin
      // Bits of elements the build does not have are ignored
      skew_command(0, 32'h00F0, limit);
    end else begin
      skew_command(2, 32'h0040, limit);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  task automatic run_regs_test(input string name, output bit known);
    known = 1'b1;
    nsd_random_seed(seed);
    case (name)
      "regs_header":          test_regs_header();
      "regs_spi_timing":      test_regs_spi_timing();
      "regs_map":             test_regs_map();
      "regs_wide_atomic":     test_regs_wide_atomic();
      "regs_hist_tlm":        test_regs_hist_tlm();
      "regs_irq":             test_regs_irq();
      "regs_reset":           test_regs_reset();
      "regs_high_latch":      test_regs_high_latch();
      "regs_skew_command":    test_regs_skew_command();
      "starve_lowered_limit": test_regs_starve_lowered();
      default:                known = 1'b0;
    endcase
  endtask
