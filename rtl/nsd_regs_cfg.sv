// =============================================================================
// nsd_regs_cfg.sv
// Configuration and global control registers
// =============================================================================

module nsd_regs_cfg
  import nsd_pkg::*;
  import nsd_reg_pkg::*;
#(
    parameter int NUM_ELEMENTS = 1,
    parameter int LOG2N_LOW    = LOG2N_MIN
) (
    input logic clk,
    input logic rst_n,

    input  logic             wr_valid,
    input  reg_addr_t        wr_addr,
    input  logic      [31:0] wr_data,
    input  logic             wr_low,
    input  logic             rd_req,
    input  reg_addr_t        rd_addr,
    output logic      [31:0] rd_data,

    output cfg_t regs_cfg,
    output logic regs_cnt_clear
);

  if (NUM_ELEMENTS > CTRL_ENABLE_W) begin : g_enable_width
    $error("CTRL.ENABLE holds fewer bits than NUM_ELEMENTS");
  end

  // ---------------------------------------------------------------------------
  // Write decode
  // ---------------------------------------------------------------------------
  logic any_enabled;
  logic global_locked;
  logic locked_write;

  assign global_locked = wr_valid && wr_addr inside {REG_CODE_MIN_I, REG_CODE_MAX_I,
      REG_CODE_MIN_Q, REG_CODE_MAX_Q, REG_STEP_MAX, REG_DELTA_LOG2};

  // ---------------------------------------------------------------------------
  // Global control
  // ---------------------------------------------------------------------------
  logic [            15:0] scratch_q;
  logic [NUM_ELEMENTS-1:0] enable_q;
  logic                    freeze_q;
  logic                    boundary_load_q;
  logic                    tlm_hold_q;
  logic [             7:0] load_guard_q;
  logic                    locked_error_q;

  assign any_enabled = |enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scratch_q <= '0;
    end else if (wr_valid && wr_addr == REG_SCRATCH) begin
      scratch_q <= wr_data[15:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q        <= '0;
      freeze_q        <= 1'b0;
      boundary_load_q <= 1'b0;
      tlm_hold_q      <= 1'b0;
    end else if (wr_valid && wr_addr == REG_CTRL) begin
      enable_q        <= wr_data[CTRL_ENABLE_LSB+:NUM_ELEMENTS];
      freeze_q        <= wr_data[CTRL_FREEZE_BIT];
      boundary_load_q <= wr_data[CTRL_BOUNDARY_LOAD_BIT];
      tlm_hold_q      <= wr_data[CTRL_TLM_HOLD_BIT];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_guard_q <= 8'(RESET_LOAD_GUARD);
    end else if (wr_valid && wr_addr == REG_LOAD_GUARD) begin
      load_guard_q <= wr_data[7:0];
    end
  end

  // The clear reaches about a thousand counter flops, so it is registered and
  // acts one cycle after the write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_cnt_clear <= 1'b0;
    end else begin
      regs_cnt_clear <= wr_valid && wr_addr == REG_COMMAND && wr_data[COMMAND_CNT_CLEAR_BIT];
    end
  end

  // Skew search commands, one-cycle pulses
  logic [MAX_ELEMENTS-1:0] skew_cmd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skew_cmd_q <= '0;
    end else if (wr_valid && wr_addr == REG_COMMAND) begin
      skew_cmd_q <= wr_data[COMMAND_SKEW_SEARCH_LSB+:MAX_ELEMENTS];
    end else begin
      skew_cmd_q <= '0;
    end
  end

  // Sticky error, a new drop wins over a clear in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_error_q <= 1'b0;
    end else if (locked_write) begin
      locked_error_q <= 1'b1;
    end else if (wr_valid && wr_addr == REG_ERROR && wr_data[ERROR_LOCKED_WRITE_BIT]) begin
      locked_error_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Front end
  // ---------------------------------------------------------------------------
  logic               dc_en_q;
  logic [        4:0] dc_shift_q;
  logic [        5:0] rail_margin_q;
  logic [        5:0] tx_delay_q;
  logic [        7:0] guard_on_q;
  logic [        7:0] guard_off_q;
  logic [        9:0] settle_cycles_q;
  logic [LOG2N_W-1:0] win_log2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_en_q         <= 1'(RESET_DC_EN);
      dc_shift_q      <= 5'(RESET_DC_SHIFT);
      rail_margin_q   <= 6'(RESET_RAIL_MARGIN);
      tx_delay_q      <= 6'(RESET_TX_DELAY);
      guard_on_q      <= 8'(RESET_GUARD_ON);
      guard_off_q     <= 8'(RESET_GUARD_OFF);
      settle_cycles_q <= 10'(RESET_SETTLE_CYCLES);
      win_log2_q      <= LOG2N_W'(RESET_WIN_LOG2);
    end else begin
      if (wr_valid && wr_addr == REG_DC_EN) begin
        dc_en_q <= wr_data[0];
      end
      if (wr_valid && wr_addr == REG_DC_SHIFT) begin
        dc_shift_q <= wr_data[4:0];
      end
      if (wr_valid && wr_addr == REG_RAIL_MARGIN) begin
        rail_margin_q <= wr_data[5:0];
      end
      if (wr_valid && wr_addr == REG_TX_DELAY) begin
        tx_delay_q <= wr_data[5:0];
      end
      if (wr_valid && wr_addr == REG_GUARD_ON) begin
        guard_on_q <= wr_data[7:0];
      end
      if (wr_valid && wr_addr == REG_GUARD_OFF) begin
        guard_off_q <= wr_data[7:0];
      end
      if (wr_valid && wr_addr == REG_SETTLE_CYCLES) begin
        settle_cycles_q <= wr_data[9:0];
      end
      if (wr_valid && wr_addr == REG_WIN_LOG2) begin
        win_log2_q <= wr_data[LOG2N_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Qualifier
  // ---------------------------------------------------------------------------
  logic [           7:0] papr_min_q;
  logic [           7:0] papr_max_q;
  logic [          15:0] clip_frac_q;
  logic [           4:0] hist_shift_q;
  logic [HIST_BIN_W-1:0] occ_bin_q;
  logic [           7:0] gain_tol_q;
  logic [           7:0] block_tol_q;
  logic [     POW_W-1:0] pwr_min_q;
  logic [     POW_W-1:0] pwr_max_q;
  logic [   COUNT_W-1:0] occ_min_q;
  logic [     POW_W-1:0] gap_floor_q;
  logic [           9:0] gap_run_q;
  logic [          15:0] dc_limit_q;
  logic [           7:0] crest_min_q;
  logic [           7:0] level_tol_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      papr_min_q   <= 8'(RESET_PAPR_MIN);
      papr_max_q   <= 8'(RESET_PAPR_MAX);
      clip_frac_q  <= 16'(RESET_CLIP_FRAC);
      hist_shift_q <= 5'(RESET_HIST_SHIFT);
      occ_bin_q    <= HIST_BIN_W'(RESET_OCC_BIN);
      gain_tol_q   <= 8'(RESET_GAIN_TOL);
      block_tol_q  <= 8'(RESET_BLOCK_TOL);
      gap_run_q    <= 10'(RESET_GAP_RUN);
      dc_limit_q   <= 16'(RESET_DC_LIMIT);
      crest_min_q  <= 8'(RESET_CREST_MIN);
      level_tol_q  <= 8'(RESET_LEVEL_TOL);
    end else begin
      if (wr_valid && wr_addr == REG_PAPR_MIN) begin
        papr_min_q <= wr_data[7:0];
      end
      if (wr_valid && wr_addr == REG_PAPR_MAX) begin
        papr_max_q <= wr_data[7:0];
      end
      if (wr_valid && wr_addr == REG_CLIP_FRAC) begin
        clip_frac_q <= wr_data[15:0];
      end
      if (wr_valid && wr_addr == REG_HIST_SHIFT) begin
        hist_shift_q <= wr_data[4:0];
      end
      if (wr_valid && wr_addr == REG_OCC_BIN) begin
        occ_bin_q <= wr_data[HIST_BIN_W-1:0];
      end
      if (wr_valid && wr_addr == REG_GAIN_TOL) begin
        gain_tol_q <= wr_data[7:0];
      end
      if (wr_valid && wr_addr == REG_BLOCK_TOL) begin
        block_tol_q <= wr_data[7:0];
      end
      if (wr_valid && wr_addr == REG_GAP_RUN) begin
        gap_run_q <= wr_data[9:0];
      end
      if (wr_valid && wr_addr == REG_DC_LIMIT) begin
        dc_limit_q <= wr_data[15:0];
      end
      if (wr_valid && wr_addr == REG_CREST_MIN) begin
        crest_min_q <= wr_data[7:0];
      end
      if (wr_valid && wr_addr == REG_LEVEL_TOL) begin
        level_tol_q <= wr_data[7:0];
      end
    end
  end

  // Two-word fields, the high half always and the low half when staged
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_min_q   <= POW_W'(RESET_PWR_MIN);
      pwr_max_q   <= POW_W'(RESET_PWR_MAX);
      occ_min_q   <= COUNT_W'(RESET_OCC_MIN);
      gap_floor_q <= POW_W'(RESET_GAP_FLOOR);
    end else begin
      if (wr_valid && wr_addr == REG_PWR_MIN) begin
        pwr_min_q[POW_W-1:16] <= wr_data[POW_W-1:16];
        if (wr_low) begin
          pwr_min_q[15:0] <= wr_data[15:0];
        end
      end
      if (wr_valid && wr_addr == REG_PWR_MAX) begin
        pwr_max_q[POW_W-1:16] <= wr_data[POW_W-1:16];
        if (wr_low) begin
          pwr_max_q[15:0] <= wr_data[15:0];
        end
      end
      if (wr_valid && wr_addr == REG_OCC_MIN) begin
        occ_min_q[COUNT_W-1:16] <= wr_data[COUNT_W-1:16];
        if (wr_low) begin
          occ_min_q[15:0] <= wr_data[15:0];
        end
      end
      if (wr_valid && wr_addr == REG_GAP_FLOOR) begin
        gap_floor_q[POW_W-1:16] <= wr_data[POW_W-1:16];
        if (wr_low) begin
          gap_floor_q[15:0] <= wr_data[15:0];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Solver and controller
  // ---------------------------------------------------------------------------
  cfg_t        base_cfg;
  logic        loop_rd_hit;
  logic [31:0] loop_rd_value;

  nsd_regs_cfg_loop u_loop (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (wr_valid),
      .wr_addr     (wr_addr),
      .wr_data     (wr_data),
      .wr_low      (wr_low),
      .any_enabled (any_enabled),
      .rd_addr     (rd_addr),
      .rd_hit      (loop_rd_hit),
      .rd_value    (loop_rd_value),
      .cfg_in      (base_cfg),
      .cfg_out     (regs_cfg)
  );

  // ---------------------------------------------------------------------------
  // Sequencer and skew search
  // ---------------------------------------------------------------------------
  logic [       7:0] dwell_results_q;
  logic [       7:0] dwell_windows_q;
  logic              skew_en_q;
  logic [       2:0] skew_avg_log2_q;
  logic [RHO2_W-1:0] skew_margin_q;
  logic [       5:0] skew_budget_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dwell_results_q <= 8'(RESET_DWELL_RESULTS);
      dwell_windows_q <= 8'(RESET_DWELL_WINDOWS);
      skew_en_q       <= 1'(RESET_SKEW_EN);
      skew_avg_log2_q <= 3'(RESET_SKEW_AVG_LOG2);
      skew_margin_q   <= RHO2_W'(RESET_SKEW_MARGIN);
      skew_budget_q   <= 6'(RESET_SKEW_BUDGET);
    end else begin
      if (wr_valid && wr_addr == REG_DWELL_RESULTS) begin
        dwell_results_q <= wr_data[7:0];
      end
      if (wr_valid && wr_addr == REG_DWELL_WINDOWS) begin
        dwell_windows_q <= wr_data[7:0];
      end
      if (wr_valid && wr_addr == REG_SKEW_EN) begin
        skew_en_q <= wr_data[0];
      end
      if (wr_valid && wr_addr == REG_SKEW_AVG_LOG2) begin
        skew_avg_log2_q <= wr_data[2:0];
      end
      if (wr_valid && wr_addr == REG_SKEW_MARGIN) begin
        skew_margin_q <= wr_data[RHO2_W-1:0];
      end
      if (wr_valid && wr_addr == REG_SKEW_BUDGET) begin
        skew_budget_q <= wr_data[5:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Per-element start codes
  // ---------------------------------------------------------------------------
  logic [NUM_ELEMENTS-1:0][CODE_W-1:0] start_i_q;
  logic [NUM_ELEMENTS-1:0][CODE_W-1:0] start_q_q;
  logic [NUM_ELEMENTS-1:0][SKEW_W-1:0] skew_start_q;
  logic [NUM_ELEMENTS-1:0]             start_locked;

  for (genvar e = 0; e < NUM_ELEMENTS; e++) begin : g_element
    localparam reg_addr_t START_I_ADDR = REG_START_BASE + reg_addr_t'(e) * REG_START_STRIDE;
    localparam reg_addr_t START_Q_ADDR = START_I_ADDR + START_Q_OFFSET;
    localparam reg_addr_t SKEW_ADDR = REG_SKEW_START_BASE + reg_addr_t'(e);

    assign start_locked[e] = enable_q[e] && wr_valid && wr_addr inside {START_I_ADDR, START_Q_ADDR};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        start_i_q[e] <= CODE_W'(RESET_START_CODE);
        start_q_q[e] <= CODE_W'(RESET_START_CODE);
      end else if (!enable_q[e]) begin
        if (wr_valid && wr_addr == START_I_ADDR) begin
          start_i_q[e] <= wr_data[CODE_W-1:0];
        end
        if (wr_valid && wr_addr == START_Q_ADDR) begin
          start_q_q[e] <= wr_data[CODE_W-1:0];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        skew_start_q[e] <= SKEW_W'(RESET_SKEW_START);
      end else if (wr_valid && wr_addr == SKEW_ADDR) begin
        skew_start_q[e] <= wr_data[SKEW_W-1:0];
      end
    end
  end

  assign locked_write = (any_enabled && global_locked) || (|start_locked);

  // ---------------------------------------------------------------------------
  // Configuration out
  // ---------------------------------------------------------------------------
  always_comb begin
    base_cfg                  = '0;
    base_cfg.dc_en            = dc_en_q;
    base_cfg.dc_shift         = dc_shift_q;
    base_cfg.rail_margin      = rail_margin_q;
    base_cfg.tx_delay         = tx_delay_q;
    base_cfg.guard_on         = guard_on_q;
    base_cfg.guard_off        = guard_off_q;
    base_cfg.settle_cycles    = settle_cycles_q;
    base_cfg.win_log2         = win_log2_q;
    base_cfg.pwr_min          = pwr_min_q;
    base_cfg.pwr_max          = pwr_max_q;
    base_cfg.papr_min         = papr_min_q;
    base_cfg.papr_max         = papr_max_q;
    base_cfg.clip_frac        = clip_frac_q;
    base_cfg.hist_shift       = hist_shift_q;
    base_cfg.occ_bin          = occ_bin_q;
    base_cfg.occ_min          = occ_min_q;
    base_cfg.gain_tol         = gain_tol_q;
    base_cfg.gap_floor        = gap_floor_q;
    base_cfg.block_tol        = block_tol_q;
    base_cfg.gap_run          = gap_run_q;
    base_cfg.dc_limit         = dc_limit_q;
    base_cfg.crest_min        = crest_min_q;
    base_cfg.level_tol        = level_tol_q;
    base_cfg.freeze           = freeze_q;
    base_cfg.load_guard       = load_guard_q;
    base_cfg.boundary_load_en = boundary_load_q;
    base_cfg.dwell_results    = dwell_results_q;
    base_cfg.dwell_windows    = dwell_windows_q;
    base_cfg.skew_en          = skew_en_q;
    base_cfg.skew_avg_log2    = skew_avg_log2_q;
    base_cfg.skew_margin      = skew_margin_q;
    base_cfg.skew_budget      = skew_budget_q;
    base_cfg.tlm_hold         = tlm_hold_q;

    // Elements the build does not have keep their reset values
    for (int e = 0; e < MAX_ELEMENTS; e++) begin
      base_cfg.start_i[e]    = CODE_W'(RESET_START_CODE);
      base_cfg.start_q[e]    = CODE_W'(RESET_START_CODE);
      base_cfg.skew_start[e] = SKEW_W'(RESET_SKEW_START);
    end
    for (int e = 0; e < NUM_ELEMENTS; e++) begin
      base_cfg.enable[e]     = enable_q[e];
      base_cfg.start_i[e]    = start_i_q[e];
      base_cfg.start_q[e]    = start_q_q[e];
      base_cfg.skew_start[e] = skew_start_q[e];
      base_cfg.skew_cmd[e]   = skew_cmd_q[e];
    end
  end

  // ---------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------
  logic [31:0] rd_value;

  always_comb begin
    rd_value = '0;
    case (rd_addr)
      REG_ID:               rd_value[15:0] = ID_VALUE;
      REG_VERSION:          rd_value[15:0] = VERSION_VALUE;
      REG_BUILD: begin
        rd_value[BUILD_ELEMENTS_LSB+:BUILD_ELEMENTS_W]   = BUILD_ELEMENTS_W'(NUM_ELEMENTS);
        rd_value[BUILD_LOG2N_LOW_LSB+:BUILD_LOG2N_LOW_W] = BUILD_LOG2N_LOW_W'(LOG2N_LOW);
      end
      REG_SCRATCH:          rd_value[15:0] = scratch_q;
      REG_CTRL: begin
        rd_value[CTRL_ENABLE_LSB+:NUM_ELEMENTS] = enable_q;
        rd_value[CTRL_FREEZE_BIT]               = freeze_q;
        rd_value[CTRL_BOUNDARY_LOAD_BIT]        = boundary_load_q;
        rd_value[CTRL_TLM_HOLD_BIT]             = tlm_hold_q;
      end
      REG_LOAD_GUARD:       rd_value[7:0] = load_guard_q;
      REG_ERROR:            rd_value[ERROR_LOCKED_WRITE_BIT] = locked_error_q;
      REG_DC_EN:            rd_value[0] = dc_en_q;
      REG_DC_SHIFT:         rd_value[4:0] = dc_shift_q;
      REG_RAIL_MARGIN:      rd_value[5:0] = rail_margin_q;
      REG_TX_DELAY:         rd_value[5:0] = tx_delay_q;
      REG_GUARD_ON:         rd_value[7:0] = guard_on_q;
      REG_GUARD_OFF:        rd_value[7:0] = guard_off_q;
      REG_SETTLE_CYCLES:    rd_value[9:0] = settle_cycles_q;
      REG_WIN_LOG2:         rd_value[LOG2N_W-1:0] = win_log2_q;
      REG_PAPR_MIN:         rd_value[7:0] = papr_min_q;
      REG_PAPR_MAX:         rd_value[7:0] = papr_max_q;
      REG_CLIP_FRAC:        rd_value[15:0] = clip_frac_q;
      REG_HIST_SHIFT:       rd_value[4:0] = hist_shift_q;
      REG_OCC_BIN:          rd_value[HIST_BIN_W-1:0] = occ_bin_q;
      REG_GAIN_TOL:         rd_value[7:0] = gain_tol_q;
      REG_BLOCK_TOL:        rd_value[7:0] = block_tol_q;
      REG_GAP_RUN:          rd_value[9:0] = gap_run_q;
      REG_DC_LIMIT:         rd_value[15:0] = dc_limit_q;
      REG_CREST_MIN:        rd_value[7:0] = crest_min_q;
      REG_LEVEL_TOL:        rd_value[7:0] = level_tol_q;
      REG_PWR_MIN:          rd_value[POW_W-1:0] = pwr_min_q;
      REG_PWR_MAX:          rd_value[POW_W-1:0] = pwr_max_q;
      REG_OCC_MIN:          rd_value[COUNT_W-1:0] = occ_min_q;
      REG_GAP_FLOOR:        rd_value[POW_W-1:0] = gap_floor_q;
      REG_DWELL_RESULTS:    rd_value[7:0] = dwell_results_q;
      REG_DWELL_WINDOWS:    rd_value[7:0] = dwell_windows_q;
      REG_SKEW_EN:          rd_value[0] = skew_en_q;
      REG_SKEW_AVG_LOG2:    rd_value[2:0] = skew_avg_log2_q;
      REG_SKEW_MARGIN:      rd_value[RHO2_W-1:0] = skew_margin_q;
      REG_SKEW_BUDGET:      rd_value[5:0] = skew_budget_q;
      default:              rd_value = loop_rd_hit ? loop_rd_value : '0;
    endcase

    for (int e = 0; e < NUM_ELEMENTS; e++) begin
      if (rd_addr == REG_START_BASE + reg_addr_t'(e) * REG_START_STRIDE + START_I_OFFSET) begin
        rd_value[CODE_W-1:0] = start_i_q[e];
      end
      if (rd_addr == REG_START_BASE + reg_addr_t'(e) * REG_START_STRIDE + START_Q_OFFSET) begin
        rd_value[CODE_W-1:0] = start_q_q[e];
      end
      if (rd_addr == REG_SKEW_START_BASE + reg_addr_t'(e)) begin
        rd_value[SKEW_W-1:0] = skew_start_q[e];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_data <= '0;
    end else if (rd_req) begin
      rd_data <= rd_value;
    end
  end

endmodule
