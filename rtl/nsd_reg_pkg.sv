// =============================================================================
// nsd_reg_pkg.sv
// Register word addresses, field positions and reset values
// =============================================================================

package nsd_reg_pkg;

  // verilog_format: off

  localparam int REG_ADDR_W = 14;
  localparam int REG_DATA_W = 16;

  typedef logic [REG_ADDR_W-1:0] reg_addr_t;
  typedef logic [REG_DATA_W-1:0] reg_data_t;

  // ---------------------------------------------------------------------------
  // Identification and global control
  // ---------------------------------------------------------------------------
  localparam reg_addr_t REG_ID           = 14'h0000;
  localparam reg_addr_t REG_VERSION      = 14'h0001;
  localparam reg_addr_t REG_BUILD        = 14'h0002;
  localparam reg_addr_t REG_SCRATCH      = 14'h0003;
  localparam reg_addr_t REG_CTRL         = 14'h0010;
  localparam reg_addr_t REG_LOAD_GUARD   = 14'h0011;
  localparam reg_addr_t REG_COMMAND      = 14'h0012;
  localparam reg_addr_t REG_ERROR        = 14'h0013;
  localparam reg_addr_t REG_IRQ_STATUS   = 14'h0020;
  localparam reg_addr_t REG_IRQ_ENABLE   = 14'h0021;
  localparam reg_addr_t REG_STARVE_LIMIT = 14'h0022;

  localparam reg_data_t ID_VALUE      = 16'h4E53;
  localparam reg_data_t VERSION_VALUE = 16'h0101;

  localparam int BUILD_ELEMENTS_LSB  = 0;
  localparam int BUILD_ELEMENTS_W    = 3;
  localparam int BUILD_LOG2N_LOW_LSB = 8;
  localparam int BUILD_LOG2N_LOW_W   = 5;

  localparam int CTRL_ENABLE_LSB        = 0;
  localparam int CTRL_ENABLE_W          = 4;
  localparam int CTRL_FREEZE_BIT        = 4;
  localparam int CTRL_BOUNDARY_LOAD_BIT = 5;
  localparam int CTRL_TLM_HOLD_BIT      = 6;

  localparam int COMMAND_CNT_CLEAR_BIT = 0;
  localparam int COMMAND_SKEW_SEARCH_LSB = 4;

  localparam int ERROR_LOCKED_WRITE_BIT = 0;

  localparam int IRQ_ROLLBACK_BIT   = 0;
  localparam int IRQ_IDENT_DONE_BIT = 1;
  localparam int IRQ_IDENT_FAIL_BIT = 2;
  localparam int IRQ_CONVERGE_BIT   = 3;
  localparam int IRQ_ALARM_BIT      = 4;
  localparam int IRQ_STARVE_BIT     = 5;
  localparam int IRQ_W              = 6;

  // ---------------------------------------------------------------------------
  // Front end
  // ---------------------------------------------------------------------------
  localparam reg_addr_t REG_DC_EN         = 14'h0100;
  localparam reg_addr_t REG_DC_SHIFT      = 14'h0101;
  localparam reg_addr_t REG_RAIL_MARGIN   = 14'h0102;
  localparam reg_addr_t REG_TX_DELAY      = 14'h0103;
  localparam reg_addr_t REG_GUARD_ON      = 14'h0104;
  localparam reg_addr_t REG_GUARD_OFF     = 14'h0105;
  localparam reg_addr_t REG_SETTLE_CYCLES = 14'h0106;
  localparam reg_addr_t REG_WIN_LOG2      = 14'h0107;

  // ---------------------------------------------------------------------------
  // Qualifier
  // ---------------------------------------------------------------------------
  localparam reg_addr_t REG_PAPR_MIN   = 14'h0200;
  localparam reg_addr_t REG_PAPR_MAX   = 14'h0201;
  localparam reg_addr_t REG_CLIP_FRAC  = 14'h0202;
  localparam reg_addr_t REG_HIST_SHIFT = 14'h0203;
  localparam reg_addr_t REG_OCC_BIN    = 14'h0204;
  localparam reg_addr_t REG_GAIN_TOL   = 14'h0205;
  localparam reg_addr_t REG_BLOCK_TOL  = 14'h0206;
  localparam reg_addr_t REG_GAP_RUN    = 14'h0207;
  localparam reg_addr_t REG_DC_LIMIT   = 14'h0208;
  localparam reg_addr_t REG_CREST_MIN  = 14'h0209;
  localparam reg_addr_t REG_LEVEL_TOL  = 14'h020A;
  localparam reg_addr_t REG_PWR_MIN    = 14'h0210;
  localparam reg_addr_t REG_PWR_MAX    = 14'h0212;
  localparam reg_addr_t REG_OCC_MIN    = 14'h0214;
  localparam reg_addr_t REG_GAP_FLOOR  = 14'h0216;

  // ---------------------------------------------------------------------------
  // Solver
  // ---------------------------------------------------------------------------
  localparam reg_addr_t REG_DET_TAU   = 14'h0300;
  localparam reg_addr_t REG_RESID_MAX = 14'h0301;
  localparam reg_addr_t REG_JAC_TAU   = 14'h0302;
  localparam reg_addr_t REG_RESID_REF_LOG2      = 14'h0303;
  localparam reg_addr_t REG_RESID_REF_GAIN_LOG2 = 14'h0304;
  localparam reg_addr_t REG_POOR_FIT_RESEED     = 14'h0305;

  // ---------------------------------------------------------------------------
  // Coefficient controller
  // ---------------------------------------------------------------------------
  localparam reg_addr_t REG_CODE_MIN_I       = 14'h0400;
  localparam reg_addr_t REG_CODE_MAX_I       = 14'h0401;
  localparam reg_addr_t REG_CODE_MIN_Q       = 14'h0402;
  localparam reg_addr_t REG_CODE_MAX_Q       = 14'h0403;
  localparam reg_addr_t REG_STEP_MAX         = 14'h0404;
  localparam reg_addr_t REG_DELTA_LOG2       = 14'h0405;
  localparam reg_addr_t REG_IDENT_AVG_LOG2   = 14'h0406;
  localparam reg_addr_t REG_MU_ADAPT_LOG2    = 14'h0407;
  localparam reg_addr_t REG_MU_TRACK_LOG2    = 14'h0408;
  localparam reg_addr_t REG_MU_HALVE_UPDATES = 14'h0409;
  localparam reg_addr_t REG_TRACK_HYST       = 14'h040A;
  localparam reg_addr_t REG_GOOD_THRESH      = 14'h040B;
  localparam reg_addr_t REG_TRACK_COUNT      = 14'h040C;
  localparam reg_addr_t REG_SAVE_COUNT       = 14'h040D;
  localparam reg_addr_t REG_IDENT_HOLDOFF    = 14'h040E;
  localparam reg_addr_t REG_WD_GAIN_LOG2     = 14'h040F;
  localparam reg_addr_t REG_WD_COUNT         = 14'h0410;
  localparam reg_addr_t REG_ADAPT_LIMIT      = 14'h0411;
  localparam reg_addr_t REG_TRIP_LIMIT       = 14'h0412;
  localparam reg_addr_t REG_CONV_FILT_LOG2   = 14'h0413;
  localparam reg_addr_t REG_WD_FLOOR_F       = 14'h0414;
  localparam reg_addr_t REG_WD_FLOOR         = 14'h0420;

  // Per-element start codes, element e at base + e * stride
  localparam reg_addr_t REG_START_BASE   = 14'h0480;
  localparam reg_addr_t REG_START_STRIDE = 14'h0010;
  localparam reg_addr_t START_I_OFFSET   = 14'h0000;
  localparam reg_addr_t START_Q_OFFSET   = 14'h0001;

  // ---------------------------------------------------------------------------
  // Sequencer and skew search
  // ---------------------------------------------------------------------------
  localparam reg_addr_t REG_DWELL_RESULTS = 14'h0500;
  localparam reg_addr_t REG_DWELL_WINDOWS = 14'h0501;

  localparam reg_addr_t REG_SKEW_EN         = 14'h0600;
  localparam reg_addr_t REG_SKEW_AVG_LOG2   = 14'h0601;
  localparam reg_addr_t REG_SKEW_MARGIN     = 14'h0602;
  localparam reg_addr_t REG_SKEW_BUDGET     = 14'h0603;
  localparam reg_addr_t REG_SKEW_START_BASE = 14'h0610;

  // ---------------------------------------------------------------------------
  // Engine status
  // ---------------------------------------------------------------------------
  localparam reg_addr_t REG_RUN_STATUS     = 14'h1000;
  localparam reg_addr_t REG_NEXT_SEQ       = 14'h1001;
  localparam reg_addr_t REG_OBS_SKEW       = 14'h1002;
  localparam reg_addr_t REG_ENABLE_REFUSED = 14'h1003;
  localparam reg_addr_t REG_DC_EST_REF_I   = 14'h1004;
  localparam reg_addr_t REG_DC_EST_REF_Q   = 14'h1005;
  localparam reg_addr_t REG_DC_EST_OBS_I   = 14'h1006;
  localparam reg_addr_t REG_DC_EST_OBS_Q   = 14'h1007;

  localparam int RUN_STATE_LSB        = 0;
  localparam int RUN_STATE_W          = 2;
  localparam int RUN_OBS_ELEM_LSB     = 4;
  localparam int RUN_OBS_ELEM_W       = 2;
  localparam int RUN_OBS_SETTLED_BIT  = 6;
  localparam int RUN_WINDOW_OPEN_BIT  = 8;
  localparam int RUN_TAIL_PENDING_BIT = 9;

  // ---------------------------------------------------------------------------
  // Per-element status, element e at base + e * stride
  // ---------------------------------------------------------------------------
  localparam reg_addr_t REG_ELEM_BASE   = 14'h1100;
  localparam reg_addr_t REG_ELEM_STRIDE = 14'h0040;

  localparam int ELEM_STATE_OFFSET        = 'h00;
  localparam int ELEM_DAC_I_OFFSET        = 'h01;
  localparam int ELEM_DAC_Q_OFFSET        = 'h02;
  localparam int ELEM_CODE_I_OFFSET       = 'h03;
  localparam int ELEM_CODE_Q_OFFSET       = 'h04;
  localparam int ELEM_GOOD_I_OFFSET       = 'h05;
  localparam int ELEM_GOOD_Q_OFFSET       = 'h06;
  localparam int ELEM_SKEW_CODE_OFFSET    = 'h07;
  localparam int ELEM_RES_I_OFFSET        = 'h08;
  localparam int ELEM_RES_Q_OFFSET        = 'h09;
  localparam int ELEM_K_EXP_OFFSET        = 'h0A;
  localparam int ELEM_RESID_REF_OFFSET    = 'h0B;
  localparam int ELEM_PHI_SHIFT_OFFSET    = 'h0C;
  localparam int ELEM_TRIP_CAUSE_OFFSET   = 'h0D;
  localparam int ELEM_ERR_I_OFFSET        = 'h10;
  localparam int ELEM_ERR_Q_OFFSET        = 'h12;
  localparam int ELEM_GOOD_METRIC_OFFSET  = 'h14;
  localparam int ELEM_J00_OFFSET          = 'h16;
  localparam int ELEM_J01_OFFSET          = 'h18;
  localparam int ELEM_J10_OFFSET          = 'h1A;
  localparam int ELEM_J11_OFFSET          = 'h1C;
  localparam int ELEM_K00_OFFSET          = 'h1E;
  localparam int ELEM_K01_OFFSET          = 'h20;
  localparam int ELEM_K10_OFFSET          = 'h22;
  localparam int ELEM_K11_OFFSET          = 'h24;
  localparam int ELEM_LOAD_COUNT_OFFSET   = 'h26;
  localparam int ELEM_FILT_I_OFFSET       = 'h28;
  localparam int ELEM_FILT_Q_OFFSET       = 'h2A;
  localparam int ELEM_CENTRE_ERR_I_OFFSET = 'h2C;
  localparam int ELEM_CENTRE_ERR_Q_OFFSET = 'h2E;
  localparam int ELEM_WIDE_FIRST          = 'h10;
  localparam int ELEM_WIDE_LAST           = 'h2F;

  localparam int STATE_MODE_LSB         = 0;
  localparam int STATE_MODE_W           = 3;
  localparam int STATE_ALARM_BIT        = 4;
  localparam int STATE_LOAD_PENDING_BIT = 5;
  localparam int STATE_HELD_I_BIT       = 6;
  localparam int STATE_HELD_Q_BIT       = 7;
  localparam int STATE_IDENT_STEP_LSB   = 8;
  localparam int STATE_IDENT_STEP_W     = 3;
  localparam int STATE_MU_LOG2_LSB      = 12;
  localparam int STATE_MU_LOG2_W        = 3;
  localparam int STATE_REF_VALID_BIT    = 15;

  // ---------------------------------------------------------------------------
  // Last verdict and qualifier statistics
  // ---------------------------------------------------------------------------
  localparam reg_addr_t REG_VERDICT      = 14'h2000;
  localparam reg_addr_t REG_VERDICT_SEQ  = 14'h2001;
  localparam reg_addr_t REG_CAUSE_MASK   = 14'h2002;
  localparam reg_addr_t REG_GAIN_DEV_MAX = 14'h2003;
  localparam reg_addr_t REG_BLOCK_DEV_MAX = 14'h2004;
  localparam reg_addr_t REG_CAUSE_MASK_HI = 14'h2005;
  localparam reg_addr_t REG_PWR_X        = 14'h2010;
  localparam reg_addr_t REG_PWR_Y        = 14'h2012;
  localparam reg_addr_t REG_PEAK_X       = 14'h2014;
  localparam reg_addr_t REG_CLIP_PAIR    = 14'h2016;
  localparam reg_addr_t REG_OCC_COUNT    = 14'h2018;
  localparam reg_addr_t REG_CLIP_RAIL    = 14'h2020;
  localparam reg_addr_t REG_CLIP_RAIL_1  = 14'h2022;
  localparam reg_addr_t REG_CLIP_RAIL_2  = 14'h2024;
  localparam reg_addr_t REG_CLIP_RAIL_3  = 14'h2026;

  localparam int VERDICT_ACCEPT_BIT = 0;
  localparam int VERDICT_BLOCK_STEP_BIT = 1;
  localparam int VERDICT_CAUSE_LSB  = 3;
  localparam int VERDICT_CAUSE_W    = 5;
  localparam int VERDICT_ELEM_LSB   = 8;
  localparam int VERDICT_ELEM_W     = 2;
  localparam int VERDICT_LOG2N_LSB  = 10;
  localparam int VERDICT_LOG2N_W    = 5;
  localparam int VERDICT_SEQ_PHI_SHIFT_LSB = 8;
  localparam int VERDICT_SEQ_PHI_SHIFT_W   = 4;

  // CAUSE_MASK holds causes 15:0 and CAUSE_MASK_HI the rest
  localparam int CAUSE_MASK_LOW_W = 16;

  // Histogram copy, bin b at base + 2 * b
  localparam reg_addr_t REG_HIST_BASE = 14'h2100;
  localparam reg_addr_t REG_HIST_LAST = 14'h217F;

  // ---------------------------------------------------------------------------
  // Per-result telemetry
  // ---------------------------------------------------------------------------
  localparam reg_addr_t REG_TLM_INFO   = 14'h2200;
  localparam reg_addr_t REG_TLM_SEQ    = 14'h2201;
  localparam reg_addr_t REG_TLM_RHO2   = 14'h2202;
  localparam reg_addr_t REG_TLM_RESID  = 14'h2203;
  localparam reg_addr_t REG_TLM_CODE_I = 14'h2204;
  localparam reg_addr_t REG_TLM_CODE_Q = 14'h2205;
  localparam reg_addr_t REG_TLM_R3_RE  = 14'h2210;
  localparam reg_addr_t REG_TLM_R3_IM  = 14'h2212;
  localparam reg_addr_t REG_TLM_ERR_I  = 14'h2214;
  localparam reg_addr_t REG_TLM_ERR_Q  = 14'h2216;
  localparam reg_addr_t REG_TLM_MISSED = 14'h2218;

  localparam int TLM_STATUS_LSB = 0;
  localparam int TLM_STATUS_W   = 3;
  localparam int TLM_SEEDING_BIT = 3;
  localparam int TLM_ELEM_LSB   = 4;
  localparam int TLM_ELEM_W     = 2;
  localparam int TLM_MODE_LSB   = 8;
  localparam int TLM_MODE_W     = 3;
  localparam int TLM_PHI_SHIFT_LSB = 12;
  localparam int TLM_PHI_SHIFT_W   = 4;

  // ---------------------------------------------------------------------------
  // Event counters, two words each
  // ---------------------------------------------------------------------------
  localparam reg_addr_t REG_CNT_WINDOWS    = 14'h3000;
  localparam reg_addr_t REG_CNT_OUTCOMES   = 14'h3002;
  localparam reg_addr_t REG_CNT_ACCEPTS    = 14'h3004;
  localparam reg_addr_t REG_CNT_UPDATES    = 14'h3006;
  localparam reg_addr_t REG_CNT_STALE      = 14'h3008;
  localparam reg_addr_t REG_CNT_LOADS      = 14'h300A;
  localparam reg_addr_t REG_CNT_IDENT_DONE = 14'h300C;
  localparam reg_addr_t REG_CNT_IDENT_FAIL = 14'h300E;
  localparam reg_addr_t REG_CNT_ROLLBACKS  = 14'h3010;
  localparam reg_addr_t REG_CNT_CONVERGE   = 14'h3012;
  localparam reg_addr_t REG_CNT_ALARMS     = 14'h3014;
  localparam reg_addr_t REG_CNT_SWITCHES   = 14'h3016;
  localparam reg_addr_t REG_CNT_HOLDS      = 14'h3018;
  localparam reg_addr_t REG_CNT_RESEEDS    = 14'h301A;
  localparam int        EVENT_COUNTERS     = 14;

  // Qualifier cause c (cause_e) at base + 2 * c below CAUSE2_FIRST and at the
  // second base above it, solver status s at base + 2 * s
  localparam reg_addr_t REG_CNT_CAUSE_BASE  = 14'h3040;
  localparam reg_addr_t REG_CNT_STATUS_BASE = 14'h3060;
  localparam int        STATUS_COUNTERS     = 7;
  localparam reg_addr_t REG_CNT_CAUSE2_BASE = 14'h3070;
  localparam int        CAUSE2_FIRST        = 14;
  localparam reg_addr_t REG_CNT_LAST        = 14'h3079;

  // ---------------------------------------------------------------------------
  // Reset values
  // ---------------------------------------------------------------------------
  localparam int RESET_LOAD_GUARD       = 16;
  localparam int RESET_STARVE_LIMIT     = 256;
  localparam int RESET_DC_EN            = 1;
  localparam int RESET_DC_SHIFT         = 12;
  localparam int RESET_RAIL_MARGIN      = 2;
  localparam int RESET_TX_DELAY         = 0;
  localparam int RESET_GUARD_ON         = 16;
  localparam int RESET_GUARD_OFF        = 16;
  localparam int RESET_SETTLE_CYCLES    = 64;
  localparam int RESET_WIN_LOG2         = 10;
  localparam int RESET_PAPR_MIN         = 'h10;
  localparam int RESET_PAPR_MAX         = 'h80;
  localparam int RESET_CLIP_FRAC        = 'h0100;
  localparam int RESET_HIST_SHIFT       = 11;
  localparam int RESET_OCC_BIN          = 1;
  localparam int RESET_GAIN_TOL         = 32;
  localparam int RESET_PWR_MIN          = 256;
  localparam int RESET_PWR_MAX          = 'h20000;
  localparam int RESET_OCC_MIN          = 16;
  localparam int RESET_GAP_FLOOR        = 64;
  localparam int RESET_DET_TAU          = 'h0400;
  localparam int RESET_RESID_MAX        = 'h0080;
  localparam int RESET_JAC_TAU          = 'h1000;
  localparam int RESET_CODE_MIN         = 0;
  localparam int RESET_CODE_MAX         = 255;
  localparam int RESET_STEP_MAX         = 15;
  localparam int RESET_DELTA_LOG2       = 3;
  localparam int RESET_IDENT_AVG_LOG2   = 3;
  localparam int RESET_MU_ADAPT_LOG2    = 0;
  localparam int RESET_MU_TRACK_LOG2    = 6;
  localparam int RESET_MU_HALVE_UPDATES = 4;
  localparam int RESET_TRACK_HYST       = 'h400;
  localparam int RESET_GOOD_THRESH      = 'h0900;
  localparam int RESET_TRACK_COUNT      = 4;
  localparam int RESET_SAVE_COUNT       = 8;
  localparam int RESET_IDENT_HOLDOFF    = 16;
  localparam int RESET_WD_GAIN_LOG2     = 2;
  localparam int RESET_WD_COUNT         = 3;
  localparam int RESET_ADAPT_LIMIT      = 255;
  localparam int RESET_TRIP_LIMIT       = 3;
  localparam int RESET_WD_FLOOR         = 'h0004_0000;
  localparam int RESET_START_CODE       = 128;
  localparam int RESET_DWELL_RESULTS    = 8;
  localparam int RESET_DWELL_WINDOWS    = 32;
  localparam int RESET_SKEW_EN          = 0;
  localparam int RESET_SKEW_AVG_LOG2    = 2;
  localparam int RESET_SKEW_MARGIN      = 'h0010;
  localparam int RESET_SKEW_BUDGET      = 16;
  localparam int RESET_SKEW_START       = 32;
  localparam int RESET_BLOCK_TOL        = 8;
  localparam int RESET_RESID_REF_LOG2   = 3;
  localparam int RESET_RESID_REF_GAIN_LOG2 = 2;
  localparam int RESET_POOR_FIT_RESEED  = 16;
  localparam int RESET_CONV_FILT_LOG2   = 6;
  localparam int RESET_WD_FLOOR_F       = 'h2000;
  localparam int RESET_GAP_RUN          = 16;
  localparam int RESET_DC_LIMIT         = 512;
  localparam int RESET_CREST_MIN        = 16;
  localparam int RESET_LEVEL_TOL        = 80;

  // verilog_format: on

  // Low word of the counter of cause c
  function automatic reg_addr_t reg_cause_counter(int cause);
    if (cause < CAUSE2_FIRST) begin
      return REG_CNT_CAUSE_BASE + reg_addr_t'(2 * cause);
    end
    return REG_CNT_CAUSE2_BASE + reg_addr_t'(2 * (cause - CAUSE2_FIRST));
  endfunction

  // ---------------------------------------------------------------------------
  // Two-word registers
  // ---------------------------------------------------------------------------
  // The low word sits at the even address. Reading it latches the high word,
  // and writing the high word commits both.
  // Bit 0 of the address selects the word and takes no part in the test.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic reg_is_wide(reg_addr_t addr);
    reg_addr_t pair;
    logic      in_elem;
    logic      elem_wide;
    pair      = {addr[REG_ADDR_W-1:1], 1'b0};
    in_elem   = pair[REG_ADDR_W-1:8] == REG_ELEM_BASE[REG_ADDR_W-1:8];
    elem_wide = int'(pair[5:0]) >= ELEM_WIDE_FIRST && int'(pair[5:0]) <= ELEM_WIDE_LAST;
    return (pair == REG_PWR_MIN) || (pair == REG_PWR_MAX) || (pair == REG_OCC_MIN) ||
        (pair == REG_GAP_FLOOR) || (pair == REG_WD_FLOOR) || (in_elem && elem_wide) ||
        (pair >= REG_PWR_X && pair <= REG_CLIP_RAIL_3) ||
        (pair >= REG_HIST_BASE && pair <= REG_HIST_LAST) ||
        (pair >= REG_TLM_R3_RE && pair <= REG_TLM_MISSED) ||
        (pair >= REG_CNT_WINDOWS && pair <= REG_CNT_LAST);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
