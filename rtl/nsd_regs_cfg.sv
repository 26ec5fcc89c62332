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

  assign any_enabled = |regs_cfg.enable;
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
  logic [     POW_W-1:0] pwr_min_q;
  logic [     POW_W-1:0] pwr_max_q;
  logic [   COUNT_W-1:0] occ_min_q;
  logic [     POW_W-1:0] gap_floor_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      papr_min_q   <= 8'(RESET_PAPR_MIN);
      papr_max_q   <= 8'(RESET_PAPR_MAX);
      clip_frac_q  <= 16'(RESET_CLIP_FRAC);
      hist_shift_q <= 5'(RESET_HIST_SHIFT);
      occ_bin_q    <= HIST_BIN_W'(RESET_OCC_BIN);
      gain_tol_q   <= 8'(RESET_GAIN_TOL);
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
  // Solver
  // ---------------------------------------------------------------------------
  logic [15:0] det_tau_q;
  logic [15:0] resid_max_q;
  logic [15:0] jac_tau_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_tau_q   <= 16'(RESET_DET_TAU);
      resid_max_q <= 16'(RESET_RESID_MAX);
      jac_tau_q   <= 16'(RESET_JAC_TAU);
    end else begin
      if (wr_valid && wr_addr == REG_DET_TAU) begin
        det_tau_q <= wr_data[15:0];
      end
      if (wr_valid && wr_addr == REG_RESID_MAX) begin
        resid_max_q <= wr_data[15:0];
      end
      if (wr_valid && wr_addr == REG_JAC_TAU) begin
        jac_tau_q <= wr_data[15:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Coefficient controller
  // ---------------------------------------------------------------------------
  logic [   CODE_W-1:0] code_min_i_q;
  logic [   CODE_W-1:0] code_max_i_q;
  logic [   CODE_W-1:0] code_min_q_q;
  logic [   CODE_W-1:0] code_max_q_q;
  logic [          3:0] step_max_q;
  logic [          2:0] delta_log2_q;
  logic [          2:0] ident_avg_log2_q;
  logic [          2:0] mu_adapt_log2_q;
  logic [          2:0] mu_track_log2_q;
  logic [          7:0] mu_halve_updates_q;
  logic [CODE_FRAC-2:0] track_hyst_q;
  logic [         15:0] good_thresh_q;
  logic [          7:0] track_count_q;
  logic [          7:0] save_count_q;
  logic [          7:0] ident_holdoff_q;
  logic [          3:0] wd_gain_log2_q;
  logic [          7:0] wd_count_q;
  logic [          7:0] adapt_limit_q;
  logic [          3:0] trip_limit_q;
  logic [ METRIC_W-1:0] wd_floor_q;

  // Bounds, step limit and delta only while every element is disabled
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_min_i_q <= CODE_W'(RESET_CODE_MIN);
      code_max_i_q <= CODE_W'(RESET_CODE_MAX);
      code_min_q_q <= CODE_W'(RESET_CODE_MIN);
      code_max_q_q <= CODE_W'(RESET_CODE_MAX);
      step_max_q   <= 4'(RESET_STEP_MAX);
      delta_log2_q <= 3'(RESET_DELTA_LOG2);
    end else if (!any_enabled) begin
      if (wr_valid && wr_addr == REG_CODE_MIN_I) begin
        code_min_i_q <= wr_data[CODE_W-1:0];
      end
      if (wr_valid && wr_addr == REG_CODE_MAX_I) begin
        code_max_i_q <= wr_data[CODE_W-1:0];
      end
      if (wr_valid && wr_addr == REG_CODE_MIN_Q) begin
        code_min_q_q <= wr_data[CODE_W-1:0];
      end
      if (wr_valid && wr_addr == REG_CODE_MAX_Q) begin
        code_max_q_q <= wr_data[CODE_W-1:0];
      end
      if (wr_valid && wr_addr == REG_STEP_MAX) begin
        step_max_q <= wr_data[3:0];
      end
      if (wr_valid && wr_addr == REG_DELTA_LOG2) begin
        delta_log2_q <= wr_data[2:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ident_avg_log2_q   <= 3'(RESET_IDENT_AVG_LOG2);
      mu_adapt_log2_q    <= 3'(RESET_MU_ADAPT_LOG2);
      mu_track_log2_q    <= 3'(RESET_MU_TRACK_LOG2);
      mu_halve_updates_q <= 8'(RESET_MU_HALVE_UPDATES);
      track_hyst_q       <= (CODE_FRAC - 1)'(RESET_TRACK_HYST);
      good_thresh_q      <= 16'(RESET_GOOD_THRESH);
      track_count_q      <= 8'(RESET_TRACK_COUNT);
      save_count_q       <= 8'(RESET_SAVE_COUNT);
      ident_holdoff_q    <= 8'(RESET_IDENT_HOLDOFF);
      wd_gain_log2_q     <= 4'(RESET_WD_GAIN_LOG2);
      wd_count_q         <= 8'(RESET_WD_COUNT);
      adapt_limit_q      <= 8'(RESET_ADAPT_LIMIT);
      trip_limit_q       <= 4'(RESET_TRIP_LIMIT);
    end else begin
      if (wr_valid && wr_addr == REG_IDENT_AVG_LOG2) begin
        ident_avg_log2_q <= wr_data[2:0];
      end
      if (wr_valid && wr_addr == REG_MU_ADAPT_LOG2) begin
        mu_adapt_log2_q <= wr_data[2:0];
      end
      if (wr_valid && wr_addr == REG_MU_TRACK_LOG2) begin
        mu_track_log2_q <= wr_data[2:0];
      end
      if (wr_valid && wr_addr == REG_MU_HALVE_UPDATES) begin
        mu_halve_updates_q <= wr_data[7:0];
      end
      if (wr_valid && wr_addr == REG_TRACK_HYST) begin
        track_hyst_q <= wr_data[CODE_FRAC-2:0];
      end
      if (wr_valid && wr_addr == REG_GOOD_THRESH) begin
        good_thresh_q <= wr_data[15:0];
      end
      if (wr_valid && wr_addr == REG_TRACK_COUNT) begin
        track_count_q <= wr_data[7:0];
      end
      if (wr_valid && wr_addr == REG_SAVE_COUNT) begin
        save_count_q <= wr_data[7:0];
      end
      if (wr_valid && wr_addr == REG_IDENT_HOLDOFF) begin
        ident_holdoff_q <= wr_data[7:0];
      end
      if (wr_valid && wr_addr == REG_WD_GAIN_LOG2) begin
        wd_gain_log2_q <= wr_data[3:0];
      end
      if (wr_valid && wr_addr == REG_WD_COUNT) begin
        wd_count_q <= wr_data[7:0];
      end
      if (wr_valid && wr_addr == REG_ADAPT_LIMIT) begin
        adapt_limit_q <= wr_data[7:0];
      end
      if (wr_valid && wr_addr == REG_TRIP_LIMIT) begin
        trip_limit_q <= wr_data[3:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wd_floor_q <= RESET_WD_FLOOR;
    end else if (wr_valid && wr_addr == REG_WD_FLOOR) begin
      wd_floor_q[METRIC_W-1:16] <= wr_data[METRIC_W-1:16];
      if (wr_low) begin
        wd_floor_q[15:0] <= wr_data[15:0];
      end
    end
  end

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
    regs_cfg                  = '0;
    regs_cfg.dc_en            = dc_en_q;
    regs_cfg.dc_shift         = dc_shift_q;
    regs_cfg.rail_margin      = rail_margin_q;
    regs_cfg.tx_delay         = tx_delay_q;
    regs_cfg.guard_on         = guard_on_q;
    regs_cfg.guard_off        = guard_off_q;
    regs_cfg.settle_cycles    = settle_cycles_q;
    regs_cfg.win_log2         = win_log2_q;
    regs_cfg.pwr_min          = pwr_min_q;
    regs_cfg.pwr_max          = pwr_max_q;
    regs_cfg.papr_min         = papr_min_q;
    regs_cfg.papr_max         = papr_max_q;
    regs_cfg.clip_frac        = clip_frac_q;
    regs_cfg.hist_shift       = hist_shift_q;
    regs_cfg.occ_bin          = occ_bin_q;
    regs_cfg.occ_min          = occ_min_q;
    regs_cfg.gain_tol         = gain_tol_q;
    regs_cfg.gap_floor        = gap_floor_q;
    regs_cfg.det_tau          = det_tau_q;
    regs_cfg.resid_max        = resid_max_q;
    regs_cfg.jac_tau          = jac_tau_q;
    regs_cfg.code_min_i       = code_min_i_q;
    regs_cfg.code_max_i       = code_max_i_q;
    regs_cfg.code_min_q       = code_min_q_q;
    regs_cfg.code_max_q       = code_max_q_q;
    regs_cfg.step_max         = step_max_q;
    regs_cfg.delta_log2       = delta_log2_q;
    regs_cfg.ident_avg_log2   = ident_avg_log2_q;
    regs_cfg.mu_adapt_log2    = mu_adapt_log2_q;
    regs_cfg.mu_track_log2    = mu_track_log2_q;
    regs_cfg.mu_halve_updates = mu_halve_updates_q;
    regs_cfg.track_hyst       = track_hyst_q;
    regs_cfg.good_thresh      = good_thresh_q;
    regs_cfg.track_count      = track_count_q;
    regs_cfg.save_count       = save_count_q;
    regs_cfg.ident_holdoff    = ident_holdoff_q;
    regs_cfg.wd_floor         = wd_floor_q;
    regs_cfg.wd_gain_log2     = wd_gain_log2_q;
    regs_cfg.wd_count         = wd_count_q;
    regs_cfg.adapt_limit      = adapt_limit_q;
    regs_cfg.trip_limit       = trip_limit_q;
    regs_cfg.freeze           = freeze_q;
    regs_cfg.load_guard       = load_guard_q;
    regs_cfg.boundary_load_en = boundary_load_q;
    regs_cfg.dwell_results    = dwell_results_q;
    regs_cfg.dwell_windows    = dwell_windows_q;
    regs_cfg.skew_en          = skew_en_q;
    regs_cfg.skew_avg_log2    = skew_avg_log2_q;
    regs_cfg.skew_margin      = skew_margin_q;
    regs_cfg.skew_budget      = skew_budget_q;
    regs_cfg.tlm_hold         = tlm_hold_q;

    // Elements the build does not have keep their reset values
    for (int e = 0; e < MAX_ELEMENTS; e++) begin
      regs_cfg.start_i[e]    = CODE_W'(RESET_START_CODE);
      regs_cfg.start_q[e]    = CODE_W'(RESET_START_CODE);
      regs_cfg.skew_start[e] = SKEW_W'(RESET_SKEW_START);
    end
    for (int e = 0; e < NUM_ELEMENTS; e++) begin
      regs_cfg.enable[e]     = enable_q[e];
      regs_cfg.start_i[e]    = start_i_q[e];
      regs_cfg.start_q[e]    = start_q_q[e];
      regs_cfg.skew_start[e] = skew_start_q[e];
      regs_cfg.skew_cmd[e]   = skew_cmd_q[e];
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
      REG_PWR_MIN:          rd_value[POW_W-1:0] = pwr_min_q;
      REG_PWR_MAX:          rd_value[POW_W-1:0] = pwr_max_q;
      REG_OCC_MIN:          rd_value[COUNT_W-1:0] = occ_min_q;
      REG_GAP_FLOOR:        rd_value[POW_W-1:0] = gap_floor_q;
      REG_DET_TAU:          rd_value[15:0] = det_tau_q;
      REG_RESID_MAX:        rd_value[15:0] = resid_max_q;
      REG_JAC_TAU:          rd_value[15:0] = jac_tau_q;
      REG_CODE_MIN_I:       rd_value[CODE_W-1:0] = code_min_i_q;
      REG_CODE_MAX_I:       rd_value[CODE_W-1:0] = code_max_i_q;
      REG_CODE_MIN_Q:       rd_value[CODE_W-1:0] = code_min_q_q;
      REG_CODE_MAX_Q:       rd_value[CODE_W-1:0] = code_max_q_q;
      REG_STEP_MAX:         rd_value[3:0] = step_max_q;
      REG_DELTA_LOG2:       rd_value[2:0] = delta_log2_q;
      REG_IDENT_AVG_LOG2:   rd_value[2:0] = ident_avg_log2_q;
      REG_MU_ADAPT_LOG2:    rd_value[2:0] = mu_adapt_log2_q;
      REG_MU_TRACK_LOG2:    rd_value[2:0] = mu_track_log2_q;
      REG_MU_HALVE_UPDATES: rd_value[7:0] = mu_halve_updates_q;
      REG_TRACK_HYST:       rd_value[CODE_FRAC-2:0] = track_hyst_q;
      REG_GOOD_THRESH:      rd_value[15:0] = good_thresh_q;
      REG_TRACK_COUNT:      rd_value[7:0] = track_count_q;
      REG_SAVE_COUNT:       rd_value[7:0] = save_count_q;
      REG_IDENT_HOLDOFF:    rd_value[7:0] = ident_holdoff_q;
      REG_WD_GAIN_LOG2:     rd_value[3:0] = wd_gain_log2_q;
      REG_WD_COUNT:         rd_value[7:0] = wd_count_q;
      REG_ADAPT_LIMIT:      rd_value[7:0] = adapt_limit_q;
      REG_TRIP_LIMIT:       rd_value[3:0] = trip_limit_q;
      REG_WD_FLOOR:         rd_value[METRIC_W-1:0] = wd_floor_q;
      REG_DWELL_RESULTS:    rd_value[7:0] = dwell_results_q;
      REG_DWELL_WINDOWS:    rd_value[7:0] = dwell_windows_q;
      REG_SKEW_EN:          rd_value[0] = skew_en_q;
      REG_SKEW_AVG_LOG2:    rd_value[2:0] = skew_avg_log2_q;
      REG_SKEW_MARGIN:      rd_value[RHO2_W-1:0] = skew_margin_q;
      REG_SKEW_BUDGET:      rd_value[5:0] = skew_budget_q;
      default:              rd_value = '0;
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
