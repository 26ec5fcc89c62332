// =============================================================================
// nsd_regs_cfg_loop.sv
// Solver and controller configuration registers
// =============================================================================

module nsd_regs_cfg_loop
  import nsd_pkg::*;
  import nsd_reg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic             wr_valid,
    input  reg_addr_t        wr_addr,
    input  logic      [31:0] wr_data,
    input  logic             wr_low,
    input  logic             any_enabled,
    input  reg_addr_t        rd_addr,
    output logic             rd_hit,
    output logic      [31:0] rd_value,

    input  cfg_t cfg_in,
    output cfg_t cfg_out
);

  // ---------------------------------------------------------------------------
  // Solver
  // ---------------------------------------------------------------------------
  logic [15:0] det_tau_q;
  logic [15:0] resid_max_q;
  logic [15:0] jac_tau_q;
  logic [ 2:0] resid_ref_log2_q;
  logic [ 2:0] resid_ref_gain_log2_q;
  logic [ 7:0] poor_fit_reseed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_tau_q   <= 16'(RESET_DET_TAU);
      resid_max_q <= 16'(RESET_RESID_MAX);
      jac_tau_q   <= 16'(RESET_JAC_TAU);
      resid_ref_log2_q      <= 3'(RESET_RESID_REF_LOG2);
      resid_ref_gain_log2_q <= 3'(RESET_RESID_REF_GAIN_LOG2);
      poor_fit_reseed_q     <= 8'(RESET_POOR_FIT_RESEED);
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
      if (wr_valid && wr_addr == REG_RESID_REF_LOG2) begin
        resid_ref_log2_q <= wr_data[2:0];
      end
      if (wr_valid && wr_addr == REG_RESID_REF_GAIN_LOG2) begin
        resid_ref_gain_log2_q <= wr_data[2:0];
      end
      if (wr_valid && wr_addr == REG_POOR_FIT_RESEED) begin
        poor_fit_reseed_q <= wr_data[7:0];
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
  logic [          2:0] conv_filt_log2_q;
  logic [ METRIC_W-1:0] wd_floor_q;
  logic [         15:0] wd_floor_f_q;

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
      conv_filt_log2_q   <= 3'(RESET_CONV_FILT_LOG2);
      wd_floor_f_q       <= 16'(RESET_WD_FLOOR_F);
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
      if (wr_valid && wr_addr == REG_CONV_FILT_LOG2) begin
        conv_filt_log2_q <= wr_data[2:0];
      end
      if (wr_valid && wr_addr == REG_WD_FLOOR_F) begin
        wd_floor_f_q <= wr_data[15:0];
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
  // Configuration out
  // ---------------------------------------------------------------------------
  always_comb begin
    cfg_out                     = cfg_in;
    cfg_out.det_tau             = det_tau_q;
    cfg_out.resid_max           = resid_max_q;
    cfg_out.jac_tau             = jac_tau_q;
    cfg_out.resid_ref_log2      = resid_ref_log2_q;
    cfg_out.resid_ref_gain_log2 = resid_ref_gain_log2_q;
    cfg_out.poor_fit_reseed     = poor_fit_reseed_q;
    cfg_out.code_min_i          = code_min_i_q;
    cfg_out.code_max_i          = code_max_i_q;
    cfg_out.code_min_q          = code_min_q_q;
    cfg_out.code_max_q          = code_max_q_q;
    cfg_out.step_max            = step_max_q;
    cfg_out.delta_log2          = delta_log2_q;
    cfg_out.ident_avg_log2      = ident_avg_log2_q;
    cfg_out.mu_adapt_log2       = mu_adapt_log2_q;
    cfg_out.mu_track_log2       = mu_track_log2_q;
    cfg_out.mu_halve_updates    = mu_halve_updates_q;
    cfg_out.track_hyst          = track_hyst_q;
    cfg_out.good_thresh         = good_thresh_q;
    cfg_out.track_count         = track_count_q;
    cfg_out.conv_filt_log2      = conv_filt_log2_q;
    cfg_out.save_count          = save_count_q;
    cfg_out.ident_holdoff       = ident_holdoff_q;
    cfg_out.wd_floor            = wd_floor_q;
    cfg_out.wd_floor_f          = wd_floor_f_q;
    cfg_out.wd_gain_log2        = wd_gain_log2_q;
    cfg_out.wd_count            = wd_count_q;
    cfg_out.adapt_limit         = adapt_limit_q;
    cfg_out.trip_limit          = trip_limit_q;
  end

  // ---------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------
  always_comb begin
    rd_value = '0;
    rd_hit   = 1'b1;
    case (rd_addr)
      REG_DET_TAU:             rd_value[15:0] = det_tau_q;
      REG_RESID_MAX:           rd_value[15:0] = resid_max_q;
      REG_JAC_TAU:             rd_value[15:0] = jac_tau_q;
      REG_RESID_REF_LOG2:      rd_value[2:0] = resid_ref_log2_q;
      REG_RESID_REF_GAIN_LOG2: rd_value[2:0] = resid_ref_gain_log2_q;
      REG_POOR_FIT_RESEED:     rd_value[7:0] = poor_fit_reseed_q;
      REG_CODE_MIN_I:          rd_value[CODE_W-1:0] = code_min_i_q;
      REG_CODE_MAX_I:          rd_value[CODE_W-1:0] = code_max_i_q;
      REG_CODE_MIN_Q:          rd_value[CODE_W-1:0] = code_min_q_q;
      REG_CODE_MAX_Q:          rd_value[CODE_W-1:0] = code_max_q_q;
      REG_STEP_MAX:            rd_value[3:0] = step_max_q;
      REG_DELTA_LOG2:          rd_value[2:0] = delta_log2_q;
      REG_IDENT_AVG_LOG2:      rd_value[2:0] = ident_avg_log2_q;
      REG_MU_ADAPT_LOG2:       rd_value[2:0] = mu_adapt_log2_q;
      REG_MU_TRACK_LOG2:       rd_value[2:0] = mu_track_log2_q;
      REG_MU_HALVE_UPDATES:    rd_value[7:0] = mu_halve_updates_q;
      REG_TRACK_HYST:          rd_value[CODE_FRAC-2:0] = track_hyst_q;
      REG_GOOD_THRESH:         rd_value[15:0] = good_thresh_q;
      REG_TRACK_COUNT:         rd_value[7:0] = track_count_q;
      REG_CONV_FILT_LOG2:      rd_value[2:0] = conv_filt_log2_q;
      REG_SAVE_COUNT:          rd_value[7:0] = save_count_q;
      REG_IDENT_HOLDOFF:       rd_value[7:0] = ident_holdoff_q;
      REG_WD_GAIN_LOG2:        rd_value[3:0] = wd_gain_log2_q;
      REG_WD_COUNT:            rd_value[7:0] = wd_count_q;
      REG_ADAPT_LIMIT:         rd_value[7:0] = adapt_limit_q;
      REG_TRIP_LIMIT:          rd_value[3:0] = trip_limit_q;
      REG_WD_FLOOR:            rd_value[METRIC_W-1:0] = wd_floor_q;
      REG_WD_FLOOR_F:          rd_value[15:0] = wd_floor_f_q;
      default:                 rd_hit = 1'b0;
    endcase
  end

endmodule
