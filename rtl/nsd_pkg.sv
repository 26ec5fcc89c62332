// =============================================================================
// nsd_pkg.sv
// Shared widths, formats and types of Nisida-DPD
// =============================================================================

package nsd_pkg;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int MAX_ELEMENTS    = 4;
  localparam int ELEM_W          = 2;
  localparam int ADC_W           = 10;
  localparam int POW_W           = 20;
  localparam int PHI_W           = 16;
  localparam int PHI_SHIFT_W     = 4;
  localparam int PHI_MARGIN_W    = 2;
  localparam int ACC_W           = 48;
  localparam int SEQ_W           = 8;
  localparam int LOG2N_W         = 5;
  localparam int LOG2N_MIN       = 10;
  localparam int LOG2N_MIN_SMALL = 4;
  localparam int LOG2N_MAX       = 16;
  localparam int COUNT_W         = 17;
  localparam int HIST_BINS       = 64;
  localparam int HIST_BIN_W      = 6;
  localparam int SEGMENT_LOG2    = 3;
  localparam int RAILS           = 4;
  localparam int CODE_W          = 8;
  localparam int SKEW_W          = 6;
  localparam int R3_W            = 24;
  localparam int R3_FRAC         = 20;
  localparam int RHO2_W          = 16;
  localparam int JAC_W           = 24;
  localparam int JAC_FRAC        = 24;
  localparam int K_W             = 18;
  localparam int K_EXP_W         = 6;
  localparam int RES_W           = 14;
  localparam int ERR_W           = 21;
  localparam int CODE_FRAC       = 12;
  localparam int CODE_ACC_W      = ERR_W + 2;
  localparam int METRIC_W        = 32;
  localparam int EVENT_CNT_W     = 32;

  // ---------------------------------------------------------------------------
  // Samples and window tags
  // ---------------------------------------------------------------------------
  typedef logic signed [ADC_W-1:0] sample_t;

  typedef struct packed {
    sample_t re;
    sample_t im;
  } cplx_sample_t;

  typedef logic [PHI_MARGIN_W-1:0] phi_margin_t;

  typedef struct packed {
    logic [SEQ_W-1:0]   seq;
    logic [ELEM_W-1:0]  elem;
    logic [LOG2N_W-1:0]     log2n;
    logic [PHI_SHIFT_W-1:0] phi_shift;
  } win_tag_t;

  // Rail order in every per-rail vector
  localparam int RAIL_REF_I = 0;
  localparam int RAIL_REF_Q = 1;
  localparam int RAIL_OBS_I = 2;
  localparam int RAIL_OBS_Q = 3;

  // ---------------------------------------------------------------------------
  // Outcome causes, listed in priority order (lowest nonzero value wins)
  // ---------------------------------------------------------------------------
  // The causes added after release 1.0 follow the earlier ones, so that
  // every earlier cause keeps its value and its counter address.
  typedef enum logic [4:0] {
    CAUSE_NONE        = 5'd0,
    CAUSE_ABORT       = 5'd1,
    CAUSE_HALT        = 5'd2,
    CAUSE_TAIL        = 5'd3,
    CAUSE_OVERRUN     = 5'd4,
    CAUSE_GAP         = 5'd5,
    CAUSE_GAIN_STEP   = 5'd6,
    CAUSE_CLIP        = 5'd7,
    CAUSE_POWER_LOW   = 5'd8,
    CAUSE_POWER_HIGH  = 5'd9,
    CAUSE_PAPR_LOW    = 5'd10,
    CAUSE_PAPR_HIGH   = 5'd11,
    CAUSE_OCCUPANCY   = 5'd12,
    CAUSE_PHI_SAT     = 5'd13,
    CAUSE_PHI_SCALE   = 5'd14,
    CAUSE_GAP_RUN     = 5'd15,
    CAUSE_DC          = 5'd16,
    CAUSE_CREST       = 5'd17,
    CAUSE_BLOCK_LEVEL = 5'd18
  } cause_e;

  localparam int CAUSES = 19;

  typedef logic [CAUSES-1:0] cause_mask_t;

  // ---------------------------------------------------------------------------
  // Front end to qualifier and correlation engine
  // ---------------------------------------------------------------------------
  // One entry per cycle. pair marks a pair of the open window. abort marks a
  // cycle without a pair in which the open window (tag) ends early. service
  // marks an in-service pair while the engine runs, inside a window or not,
  // and feeds the qualifier's look-ahead block. phi_margin counts the steps
  // by which the window's scale was clamped at p = 0.
  typedef struct packed {
    logic             service;
    logic             pair;
    logic             first;
    logic             last;
    logic             clip;
    logic [RAILS-1:0] rail_hit;
    logic             abort;
    cause_e           abort_cause;
    win_tag_t         tag;
    phi_margin_t      phi_margin;
    cplx_sample_t     x;
    cplx_sample_t     y;
    logic [POW_W-1:0] x_pow;
    logic [POW_W-1:0] y_pow;
  } sample_bus_t;

  // End of the tail guard of a closed window. halt marks a tail cut short by
  // the sequencer stopping the framer.
  typedef struct packed {
    logic     valid;
    logic     ok;
    logic     halt;
    win_tag_t tag;
  } tail_event_t;

  typedef struct packed {
    logic signed [ADC_W-1:0] dc_est_ref_i;
    logic signed [ADC_W-1:0] dc_est_ref_q;
    logic signed [ADC_W-1:0] dc_est_obs_i;
    logic signed [ADC_W-1:0] dc_est_obs_q;
    logic                    window_open;
    logic                    tail_pending;
    logic [SEQ_W-1:0]        next_seq;
    logic [MAX_ELEMENTS-1:0][PHI_SHIFT_W-1:0] phi_shift;
  } fe_status_t;

  // ---------------------------------------------------------------------------
  // Correlation engine
  // ---------------------------------------------------------------------------
  // phi_low marks a window whose peak phi lies below the scale's prediction
  // by more than the headroom plus one step (CAUSE_PHI_SCALE).
  typedef struct packed {
    logic     valid;
    logic     overrun;
    logic     phi_sat;
    logic     phi_low;
    win_tag_t tag;
  } corr_close_t;

  typedef struct packed {
    win_tag_t                tag;
    logic        [ACC_W-1:0] a;
    logic signed [ACC_W-1:0] b_re;
    logic signed [ACC_W-1:0] b_im;
    logic        [ACC_W-1:0] c;
    logic signed [ACC_W-1:0] c1_re;
    logic signed [ACC_W-1:0] c1_im;
    logic signed [ACC_W-1:0] c2_re;
    logic signed [ACC_W-1:0] c2_im;
    logic        [ACC_W-1:0] py;
  } snapshot_t;

  // ---------------------------------------------------------------------------
  // Qualifier
  // ---------------------------------------------------------------------------
  // block_step marks an accepted window that failed the short-block gain test.
  // The solver solves it and reports RES_BLOCK_STEP.
  typedef struct packed {
    logic        valid;
    logic        accept;
    logic        block_step;
    cause_e      cause;
    cause_mask_t cause_mask;
    win_tag_t    tag;
  } verdict_t;

  typedef struct packed {
    win_tag_t                    tag;
    logic [POW_W-1:0]            pwr_x;
    logic [POW_W-1:0]            pwr_y;
    logic [POW_W-1:0]            peak_x;
    logic [RAILS-1:0][COUNT_W-1:0] clip_rail;
    logic [COUNT_W-1:0]          clip_pair;
    logic [COUNT_W-1:0]          occ_count;
    logic signed [7:0]           gain_dev_max;
    logic signed [7:0]           block_dev_max;
  } qual_stats_t;

  // ---------------------------------------------------------------------------
  // Solver
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    RES_OK         = 3'd0,
    RES_SINGULAR   = 3'd1,
    RES_RANGE      = 3'd2,
    RES_RESIDUAL   = 3'd3,
    RES_JAC_OK     = 3'd4,
    RES_JAC_ILL    = 3'd5,
    RES_BLOCK_STEP = 3'd6
  } res_status_e;

  // Jacobian: d r3 / d code, 2^-24 of full-scale r3 per code.
  // Row 0 is r3.re, row 1 is r3.im; column 0 is the I code, column 1 the Q code.
  typedef struct packed {
    logic signed [JAC_W-1:0] j00;
    logic signed [JAC_W-1:0] j01;
    logic signed [JAC_W-1:0] j10;
    logic signed [JAC_W-1:0] j11;
  } jmat_t;

  // Inverse Jacobian, codes per r3 LSB: K(i,j) = k(i,j) * 2^(k_exp - 17),
  // mantissas normalized so that the largest magnitude lies in [2^16, 2^17)
  typedef struct packed {
    logic signed [K_W-1:0]     k00;
    logic signed [K_W-1:0]     k01;
    logic signed [K_W-1:0]     k10;
    logic signed [K_W-1:0]     k11;
    logic signed [K_EXP_W-1:0] k_exp;
  } kmat_t;

  typedef struct packed {
    logic                   valid;
    logic [ELEM_W-1:0]      elem;
    jmat_t                  jac;
  } jac_req_t;

  // seeding marks a window result judged by the absolute poor-fit limit alone
  // while its element's reference collects, which the controller never
  // applies as an update. reseed marks the result that restarted the
  // collection after poor_fit_reseed consecutive poor fits.
  typedef struct packed {
    logic                    valid;
    logic                    jacobian;
    logic                    seeding;
    logic                    reseed;
    res_status_e             status;
    win_tag_t                tag;
    logic signed [R3_W-1:0]  r3_re;
    logic signed [R3_W-1:0]  r3_im;
    logic [RHO2_W-1:0]       rho2;
    logic [RHO2_W-1:0]       resid;
    kmat_t                   kinv;
  } result_t;

  // ---------------------------------------------------------------------------
  // Element modes and engine state
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    MODE_DISABLED = 3'd0,
    MODE_SKEW     = 3'd1,
    MODE_IDENTIFY = 3'd2,
    MODE_ADAPT    = 3'd3,
    MODE_TRACK    = 3'd4,
    MODE_PARKED   = 3'd5
  } mode_e;

  typedef enum logic [1:0] {
    RUN_HOLD  = 2'd0,
    RUN_DRAIN = 2'd1,
    RUN_RUN   = 2'd2
  } run_state_e;

  // ---------------------------------------------------------------------------
  // Controller status and events
  // ---------------------------------------------------------------------------
  // Cause of the last watchdog trip of an element
  typedef enum logic [2:0] {
    TRIP_NONE   = 3'd0,
    TRIP_METRIC = 3'd1,
    TRIP_LIMIT  = 3'd2,
    TRIP_GROWTH = 3'd3,
    TRIP_BOUND  = 3'd4
  } trip_cause_e;

  typedef enum logic [2:0] {
    IDENT_IDLE    = 3'd0,
    IDENT_PLUS_I  = 3'd1,
    IDENT_MINUS_I = 3'd2,
    IDENT_PLUS_Q  = 3'd3,
    IDENT_MINUS_Q = 3'd4,
    IDENT_JOB     = 3'd5,
    IDENT_CENTRE  = 3'd6,
    IDENT_HOLDOFF = 3'd7
  } ident_step_e;

  typedef struct packed {
    logic [CODE_W-1:0]        code_i;
    logic [CODE_W-1:0]        code_q;
    logic signed [RES_W-1:0]  res_i;
    logic signed [RES_W-1:0]  res_q;
    logic signed [ERR_W-1:0]  err_i;
    logic signed [ERR_W-1:0]  err_q;
    logic signed [ERR_W-1:0]  filt_i;
    logic signed [ERR_W-1:0]  filt_q;
    logic signed [ERR_W-1:0]  centre_err_i;
    logic signed [ERR_W-1:0]  centre_err_q;
    trip_cause_e              trip_cause;
    jmat_t                    jac;
    kmat_t                    kinv;
    logic [2:0]               ident_step;
    logic [2:0]               mu_log2;
    logic                     load_pending;
    logic                     alarm;
    logic                     held_i;
    logic                     held_q;
    logic [CODE_W-1:0]        good_i;
    logic [CODE_W-1:0]        good_q;
    logic [METRIC_W-1:0]      good_metric;
  } bank_status_t;

  typedef struct packed {
    logic              update;
    logic              stale;
    logic              ident_done;
    logic              ident_fail;
    logic              converge;
    logic              rollback;
    logic              alarm;
    logic              load;
    logic [ELEM_W-1:0] elem;
  } ctrl_event_t;

  typedef struct packed {
    run_state_e        run_state;
    logic [ELEM_W-1:0] obs_elem;
    logic              obs_settled;
    logic              hold_entry;
    logic              switched;
  } seq_status_t;

  // ---------------------------------------------------------------------------
  // Configuration from the register file
  // ---------------------------------------------------------------------------
  typedef struct packed {
    // front end
    logic                                 dc_en;
    logic [4:0]                           dc_shift;
    logic [5:0]                           rail_margin;
    logic [5:0]                           tx_delay;
    logic [7:0]                           guard_on;
    logic [7:0]                           guard_off;
    logic [9:0]                           settle_cycles;
    logic [LOG2N_W-1:0]                   win_log2;
    // qualifier
    logic [POW_W-1:0]                     pwr_min;
    logic [POW_W-1:0]                     pwr_max;
    logic [7:0]                           papr_min;
    logic [7:0]                           papr_max;
    logic [15:0]                          clip_frac;
    logic [4:0]                           hist_shift;
    logic [HIST_BIN_W-1:0]                occ_bin;
    logic [COUNT_W-1:0]                   occ_min;
    logic [7:0]                           gain_tol;
    logic [POW_W-1:0]                     gap_floor;
    logic [7:0]                           block_tol;
    logic [9:0]                           gap_run;
    logic [15:0]                          dc_limit;
    logic [7:0]                           crest_min;
    logic [7:0]                           level_tol;
    // solver
    logic [15:0]                          det_tau;
    logic [15:0]                          resid_max;
    logic [15:0]                          jac_tau;
    logic [2:0]                           resid_ref_log2;
    logic [2:0]                           resid_ref_gain_log2;
    logic [7:0]                           poor_fit_reseed;
    // controller
    logic [MAX_ELEMENTS-1:0][CODE_W-1:0]  start_i;
    logic [MAX_ELEMENTS-1:0][CODE_W-1:0]  start_q;
    logic [CODE_W-1:0]                    code_min_i;
    logic [CODE_W-1:0]                    code_max_i;
    logic [CODE_W-1:0]                    code_min_q;
    logic [CODE_W-1:0]                    code_max_q;
    logic [3:0]                           step_max;
    logic [2:0]                           delta_log2;
    logic [2:0]                           ident_avg_log2;
    logic [2:0]                           mu_adapt_log2;
    logic [2:0]                           mu_track_log2;
    logic [7:0]                           mu_halve_updates;
    logic [CODE_FRAC-2:0]                 track_hyst;
    logic [15:0]                          good_thresh;
    logic [7:0]                           track_count;
    logic [2:0]                           conv_filt_log2;
    logic [7:0]                           save_count;
    logic [7:0]                           ident_holdoff;
    logic [METRIC_W-1:0]                  wd_floor;
    logic [15:0]                          wd_floor_f;
    logic [3:0]                           wd_gain_log2;
    logic [7:0]                           wd_count;
    logic [7:0]                           adapt_limit;
    logic [3:0]                           trip_limit;
    // sequencer
    logic [MAX_ELEMENTS-1:0]              enable;
    logic                                 freeze;
    logic [7:0]                           load_guard;
    logic                                 boundary_load_en;
    logic [7:0]                           dwell_results;
    logic [7:0]                           dwell_windows;
    // skew search
    logic [MAX_ELEMENTS-1:0][SKEW_W-1:0]  skew_start;
    logic                                 skew_en;
    logic [2:0]                           skew_avg_log2;
    logic [RHO2_W-1:0]                    skew_margin;
    logic [5:0]                           skew_budget;
    logic [MAX_ELEMENTS-1:0]              skew_cmd;
    // telemetry
    logic                                 tlm_hold;
  } cfg_t;

  // ---------------------------------------------------------------------------
  // Phi scale of a level
  // ---------------------------------------------------------------------------
  localparam int PHI_BLOCK_LOG2_MAX = 6;
  localparam int PHI_LEVEL_W        = POW_W + PHI_BLOCK_LOG2_MAX;
  localparam int PHI_LOG_EXP_W      = 5;
  localparam int PHI_LOG_MANT_W     = 4;
  localparam int PHI_LOG_W          = PHI_LOG_EXP_W + PHI_LOG_MANT_W;
  localparam int PHI_RATIO_W        = 6;
  localparam int PHI_SCALE_OFFSET   = 832;
  localparam int PHI_SCALE_STEP_W   = 5;

  // Scale block of every window, 2^s pairs, fixed per build
  function automatic int phi_block_log2(input int log2n_low);
    return (log2n_low - 3 < PHI_BLOCK_LOG2_MAX) ? log2n_low - 3 : PHI_BLOCK_LOG2_MAX;
  endfunction

  // Expected peak-to-mean ratio of |x|^2 over 2^L pairs, 1/16 octave
  function automatic logic [PHI_RATIO_W-1:0] phi_peak_ratio(input logic [LOG2N_W-1:0] log2n);
    case (log2n)
      5'd4:    return 6'd28;
      5'd5:    return 6'd33;
      5'd6:    return 6'd36;
      5'd7:    return 6'd40;
      5'd8:    return 6'd42;
      5'd9:    return 6'd45;
      5'd10:   return 6'd47;
      5'd11:   return 6'd49;
      5'd12:   return 6'd51;
      5'd13:   return 6'd53;
      5'd14:   return 6'd54;
      5'd15:   return 6'd56;
      default: return 6'd57;
    endcase
  endfunction

  // 16 log2 with a truncated linear mantissa, 0 for a level of 0
  function automatic logic [PHI_LOG_W-1:0] phi_level_log(input logic [PHI_LEVEL_W-1:0] level);
    logic [PHI_LOG_EXP_W-1:0] exponent;
    // Only the bits below the leading one are read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [  PHI_LEVEL_W-1:0] aligned;
    /* verilator lint_on UNUSEDSIGNAL */

    exponent = '0;
    for (int bit_index = 1; bit_index < PHI_LEVEL_W; bit_index++) begin
      if (level[bit_index]) exponent = PHI_LOG_EXP_W'(unsigned'(bit_index));
    end
    aligned = level << (PHI_LEVEL_W - 1 - int'(exponent));
    return {exponent, aligned[PHI_LEVEL_W-2-:PHI_LOG_MANT_W]};
  endfunction

endpackage
