// =============================================================================
// nsd_regs_status.sv
// Status, last verdict, histogram and telemetry registers
// =============================================================================

module nsd_regs_status
  import nsd_pkg::*;
  import nsd_reg_pkg::*;
#(
    parameter int NUM_ELEMENTS = 1
) (
    input logic clk,
    input logic rst_n,

    input  logic             rd_req,
    input  reg_addr_t        rd_addr,
    output logic      [31:0] rd_data,
    input  logic             tlm_hold,
    input  logic             cnt_clear,

    // The phi scales of elements that the build does not have are not read.
    // The window tag of the statistics repeats the verdict's.
    /* verilator lint_off UNUSEDSIGNAL */
    input  fe_status_t                                       fe_status,
    input  verdict_t                                         qual_verdict,
    input  qual_stats_t                                      qual_stats,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [  HIST_BIN_W-1:0]                  regs_qual_hist_addr,
    input  logic         [     COUNT_W-1:0]                  qual_regs_hist_data,
    // Results and banks carry fields that only the controller uses.
    /* verilator lint_off UNUSEDSIGNAL */
    input  result_t                                          solver_result,
    input  bank_status_t [NUM_ELEMENTS-1:0]                  ctrl_bank_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [NUM_ELEMENTS-1:0][EVENT_CNT_W-1:0] ctrl_load_count,
    input  logic         [NUM_ELEMENTS-1:0][     CODE_W-1:0] dac_i,
    input  logic         [NUM_ELEMENTS-1:0][     CODE_W-1:0] dac_q,
    input  mode_e        [NUM_ELEMENTS-1:0]                  seq_mode,
    // Hold entries and switches are counted by the event counters.
    /* verilator lint_off UNUSEDSIGNAL */
    input  seq_status_t                                      seq_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [NUM_ELEMENTS-1:0]                  seq_enable_refused,
    input  logic         [      SKEW_W-1:0]                  obs_skew,
    input  logic         [NUM_ELEMENTS-1:0][     RHO2_W-1:0] solver_resid_ref,
    input  logic         [NUM_ELEMENTS-1:0]                  solver_ref_valid
);

  // ---------------------------------------------------------------------------
  // Last verdict and statistics
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                          accept;
    logic                          block_step;
    cause_e                        cause;
    cause_mask_t                   cause_mask;
    win_tag_t                      tag;
    logic [POW_W-1:0]              pwr_x;
    logic [POW_W-1:0]              pwr_y;
    logic [POW_W-1:0]              peak_x;
    logic [RAILS-1:0][COUNT_W-1:0] clip_rail;
    logic [COUNT_W-1:0]            clip_pair;
    logic [COUNT_W-1:0]            occ_count;
    logic signed [7:0]             gain_dev_max;
    logic signed [7:0]             block_dev_max;
  } last_verdict_t;

  logic          verdict_capture;
  last_verdict_t verdict_q;

  logic [       CAUSE_MASK_LOW_W-1:0] cause_mask_low;
  logic [CAUSES-CAUSE_MASK_LOW_W-1:0] cause_mask_high;

  assign verdict_capture = qual_verdict.valid && !tlm_hold;
  assign {cause_mask_high, cause_mask_low} = verdict_q.cause_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_q <= '0;
    end else if (verdict_capture) begin
      verdict_q.accept       <= qual_verdict.accept;
      verdict_q.block_step   <= qual_verdict.block_step;
      verdict_q.cause        <= qual_verdict.cause;
      verdict_q.cause_mask   <= qual_verdict.cause_mask;
      verdict_q.tag          <= qual_verdict.tag;
      verdict_q.pwr_x        <= qual_stats.pwr_x;
      verdict_q.pwr_y        <= qual_stats.pwr_y;
      verdict_q.peak_x       <= qual_stats.peak_x;
      verdict_q.clip_rail    <= qual_stats.clip_rail;
      verdict_q.clip_pair    <= qual_stats.clip_pair;
      verdict_q.occ_count    <= qual_stats.occ_count;
      verdict_q.gain_dev_max <= qual_stats.gain_dev_max;
      verdict_q.block_dev_max <= qual_stats.block_dev_max;
    end
  end

  // ---------------------------------------------------------------------------
  // Telemetry snapshot
  // ---------------------------------------------------------------------------
  typedef struct packed {
    res_status_e             status;
    logic                    seeding;
    logic [ELEM_W-1:0]       elem;
    mode_e                   mode;
    logic [PHI_SHIFT_W-1:0]  phi_shift;
    logic [SEQ_W-1:0]        seq;
    logic signed [R3_W-1:0]  r3_re;
    logic signed [R3_W-1:0]  r3_im;
    logic [RHO2_W-1:0]       rho2;
    logic [RHO2_W-1:0]       resid;
    logic [CODE_W-1:0]       code_i;
    logic [CODE_W-1:0]       code_q;
    logic signed [ERR_W-1:0] err_i;
    logic signed [ERR_W-1:0] err_q;
  } snapshot_t;

  logic                          window_result;
  logic        [     CODE_W-1:0] result_code_i;
  logic        [     CODE_W-1:0] result_code_q;
  logic signed [      ERR_W-1:0] result_err_i;
  logic signed [      ERR_W-1:0] result_err_q;
  mode_e                         result_mode;
  snapshot_t                     snapshot_q;
  logic        [EVENT_CNT_W-1:0] missed_q;

  assign window_result = solver_result.valid && !solver_result.jacobian;

  always_comb begin
    result_code_i = ctrl_bank_status[0].code_i;
    result_code_q = ctrl_bank_status[0].code_q;
    result_err_i  = ctrl_bank_status[0].err_i;
    result_err_q  = ctrl_bank_status[0].err_q;
    result_mode   = seq_mode[0];
    for (int e = 1; e < NUM_ELEMENTS; e++) begin
      if (int'(solver_result.tag.elem) == e) begin
        result_code_i = ctrl_bank_status[e].code_i;
        result_code_q = ctrl_bank_status[e].code_q;
        result_err_i  = ctrl_bank_status[e].err_i;
        result_err_q  = ctrl_bank_status[e].err_q;
        result_mode   = seq_mode[e];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_q <= '0;
    end else if (window_result && !tlm_hold) begin
      snapshot_q.status <= solver_result.status;
      snapshot_q.seeding <= solver_result.seeding;
      snapshot_q.phi_shift <= solver_result.tag.phi_shift;
      snapshot_q.elem   <= solver_result.tag.elem;
      snapshot_q.mode   <= result_mode;
      snapshot_q.seq    <= solver_result.tag.seq;
      snapshot_q.r3_re  <= solver_result.r3_re;
      snapshot_q.r3_im  <= solver_result.r3_im;
      snapshot_q.rho2   <= solver_result.rho2;
      snapshot_q.resid  <= solver_result.resid;
      snapshot_q.code_i <= result_code_i;
      snapshot_q.code_q <= result_code_q;
      snapshot_q.err_i  <= result_err_i;
      snapshot_q.err_q  <= result_err_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      missed_q <= '0;
    end else if (cnt_clear) begin
      missed_q <= '0;
    end else if (window_result && tlm_hold) begin
      missed_q <= missed_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Skew code per element
  // ---------------------------------------------------------------------------
  logic [NUM_ELEMENTS-1:0][SKEW_W-1:0] skew_code_q;

  for (genvar e = 0; e < NUM_ELEMENTS; e++) begin : g_skew
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        skew_code_q[e] <= SKEW_W'(RESET_SKEW_START);
      end else if (seq_status.obs_settled && int'(seq_status.obs_elem) == e) begin
        skew_code_q[e] <= obs_skew;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Histogram read port
  // ---------------------------------------------------------------------------
  assign regs_qual_hist_addr = rd_addr[HIST_BIN_W:1];

  // ---------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------
  localparam int ELEM_OFFSET_W = $clog2(int'(REG_ELEM_STRIDE));

  logic         [             31:0] rd_value;
  logic         [             31:0] elem_value;
  logic         [ELEM_OFFSET_W-1:0] elem_offset;
  logic         [       ELEM_W-1:0] elem_index;
  logic                             in_elem;
  logic                             in_hist;
  bank_status_t                     bank;

  assign elem_offset = rd_addr[ELEM_OFFSET_W-1:0];
  assign elem_index  = rd_addr[ELEM_OFFSET_W+:ELEM_W];
  assign in_elem     = rd_addr[REG_ADDR_W-1:8] == REG_ELEM_BASE[REG_ADDR_W-1:8];
  assign in_hist     = rd_addr >= REG_HIST_BASE && rd_addr <= REG_HIST_LAST;

  // Element block
  always_comb begin
    elem_value = '0;
    bank       = '0;
    for (int e = 0; e < NUM_ELEMENTS; e++) begin
      if (int'(elem_index) == e) begin
        bank = ctrl_bank_status[e];
        case (int'(elem_offset))
          ELEM_STATE_OFFSET: begin
            elem_value[STATE_MODE_LSB+:STATE_MODE_W]             = seq_mode[e];
            elem_value[STATE_ALARM_BIT]                          = bank.alarm;
            elem_value[STATE_LOAD_PENDING_BIT]                   = bank.load_pending;
            elem_value[STATE_HELD_I_BIT]                         = bank.held_i;
            elem_value[STATE_HELD_Q_BIT]                         = bank.held_q;
            elem_value[STATE_IDENT_STEP_LSB+:STATE_IDENT_STEP_W] = bank.ident_step;
            elem_value[STATE_MU_LOG2_LSB+:STATE_MU_LOG2_W]       = bank.mu_log2;
            elem_value[STATE_REF_VALID_BIT]                      = solver_ref_valid[e];
          end
          ELEM_DAC_I_OFFSET:       elem_value[CODE_W-1:0] = dac_i[e];
          ELEM_DAC_Q_OFFSET:       elem_value[CODE_W-1:0] = dac_q[e];
          ELEM_CODE_I_OFFSET:      elem_value[CODE_W-1:0] = bank.code_i;
          ELEM_CODE_Q_OFFSET:      elem_value[CODE_W-1:0] = bank.code_q;
          ELEM_GOOD_I_OFFSET:      elem_value[CODE_W-1:0] = bank.good_i;
          ELEM_GOOD_Q_OFFSET:      elem_value[CODE_W-1:0] = bank.good_q;
          ELEM_SKEW_CODE_OFFSET:   elem_value[SKEW_W-1:0] = skew_code_q[e];
          ELEM_RES_I_OFFSET:       elem_value = unsigned'(32'(bank.res_i));
          ELEM_RES_Q_OFFSET:       elem_value = unsigned'(32'(bank.res_q));
          ELEM_K_EXP_OFFSET:       elem_value = unsigned'(32'(bank.kinv.k_exp));
          ELEM_RESID_REF_OFFSET:   elem_value[RHO2_W-1:0] = solver_resid_ref[e];
          ELEM_PHI_SHIFT_OFFSET:   elem_value[PHI_SHIFT_W-1:0] = fe_status.phi_shift[e];
          ELEM_TRIP_CAUSE_OFFSET:  elem_value[2:0] = bank.trip_cause;
          ELEM_ERR_I_OFFSET:       elem_value = unsigned'(32'(bank.err_i));
          ELEM_ERR_Q_OFFSET:       elem_value = unsigned'(32'(bank.err_q));
          ELEM_GOOD_METRIC_OFFSET: elem_value = bank.good_metric;
          ELEM_J00_OFFSET:         elem_value = unsigned'(32'(bank.jac.j00));
          ELEM_J01_OFFSET:         elem_value = unsigned'(32'(bank.jac.j01));
          ELEM_J10_OFFSET:         elem_value = unsigned'(32'(bank.jac.j10));
          ELEM_J11_OFFSET:         elem_value = unsigned'(32'(bank.jac.j11));
          ELEM_K00_OFFSET:         elem_value = unsigned'(32'(bank.kinv.k00));
          ELEM_K01_OFFSET:         elem_value = unsigned'(32'(bank.kinv.k01));
          ELEM_K10_OFFSET:         elem_value = unsigned'(32'(bank.kinv.k10));
          ELEM_K11_OFFSET:         elem_value = unsigned'(32'(bank.kinv.k11));
          ELEM_LOAD_COUNT_OFFSET:  elem_value = ctrl_load_count[e];
          ELEM_FILT_I_OFFSET:      elem_value = unsigned'(32'(bank.filt_i));
          ELEM_FILT_Q_OFFSET:      elem_value = unsigned'(32'(bank.filt_q));
          ELEM_CENTRE_ERR_I_OFFSET: elem_value = unsigned'(32'(bank.centre_err_i));
          ELEM_CENTRE_ERR_Q_OFFSET: elem_value = unsigned'(32'(bank.centre_err_q));
          default:                 elem_value = '0;
        endcase
      end
    end
  end

  always_comb begin
    rd_value = '0;
    case (rd_addr)
      REG_RUN_STATUS: begin
        rd_value[RUN_STATE_LSB+:RUN_STATE_W]       = seq_status.run_state;
        rd_value[RUN_OBS_ELEM_LSB+:RUN_OBS_ELEM_W] = seq_status.obs_elem;
        rd_value[RUN_OBS_SETTLED_BIT]              = seq_status.obs_settled;
        rd_value[RUN_WINDOW_OPEN_BIT]              = fe_status.window_open;
        rd_value[RUN_TAIL_PENDING_BIT]             = fe_status.tail_pending;
      end
      REG_NEXT_SEQ:       rd_value[SEQ_W-1:0] = fe_status.next_seq;
      REG_OBS_SKEW:       rd_value[SKEW_W-1:0] = obs_skew;
      REG_ENABLE_REFUSED: rd_value[NUM_ELEMENTS-1:0] = seq_enable_refused;
      REG_DC_EST_REF_I:   rd_value = unsigned'(32'(fe_status.dc_est_ref_i));
      REG_DC_EST_REF_Q:   rd_value = unsigned'(32'(fe_status.dc_est_ref_q));
      REG_DC_EST_OBS_I:   rd_value = unsigned'(32'(fe_status.dc_est_obs_i));
      REG_DC_EST_OBS_Q:   rd_value = unsigned'(32'(fe_status.dc_est_obs_q));
      REG_VERDICT: begin
        rd_value[VERDICT_ACCEPT_BIT]                 = verdict_q.accept;
        rd_value[VERDICT_BLOCK_STEP_BIT]             = verdict_q.block_step;
        rd_value[VERDICT_CAUSE_LSB+:VERDICT_CAUSE_W] = verdict_q.cause;
        rd_value[VERDICT_ELEM_LSB+:VERDICT_ELEM_W]   = verdict_q.tag.elem;
        rd_value[VERDICT_LOG2N_LSB+:VERDICT_LOG2N_W] = verdict_q.tag.log2n;
      end
      REG_VERDICT_SEQ: begin
        rd_value[SEQ_W-1:0] = verdict_q.tag.seq;
        rd_value[VERDICT_SEQ_PHI_SHIFT_LSB+:VERDICT_SEQ_PHI_SHIFT_W] = verdict_q.tag.phi_shift;
      end
      REG_CAUSE_MASK:     rd_value[CAUSE_MASK_LOW_W-1:0] = cause_mask_low;
      REG_CAUSE_MASK_HI:  rd_value[CAUSES-CAUSE_MASK_LOW_W-1:0] = cause_mask_high;
      REG_GAIN_DEV_MAX:   rd_value = unsigned'(32'(verdict_q.gain_dev_max));
      REG_BLOCK_DEV_MAX:  rd_value = unsigned'(32'(verdict_q.block_dev_max));
      REG_PWR_X:          rd_value[POW_W-1:0] = verdict_q.pwr_x;
      REG_PWR_Y:          rd_value[POW_W-1:0] = verdict_q.pwr_y;
      REG_PEAK_X:         rd_value[POW_W-1:0] = verdict_q.peak_x;
      REG_CLIP_PAIR:      rd_value[COUNT_W-1:0] = verdict_q.clip_pair;
      REG_OCC_COUNT:      rd_value[COUNT_W-1:0] = verdict_q.occ_count;
      REG_CLIP_RAIL:      rd_value[COUNT_W-1:0] = verdict_q.clip_rail[RAIL_REF_I];
      REG_CLIP_RAIL_1:    rd_value[COUNT_W-1:0] = verdict_q.clip_rail[RAIL_REF_Q];
      REG_CLIP_RAIL_2:    rd_value[COUNT_W-1:0] = verdict_q.clip_rail[RAIL_OBS_I];
      REG_CLIP_RAIL_3:    rd_value[COUNT_W-1:0] = verdict_q.clip_rail[RAIL_OBS_Q];
      REG_TLM_INFO: begin
        rd_value[TLM_STATUS_LSB+:TLM_STATUS_W] = snapshot_q.status;
        rd_value[TLM_SEEDING_BIT]              = snapshot_q.seeding;
        rd_value[TLM_ELEM_LSB+:TLM_ELEM_W]     = snapshot_q.elem;
        rd_value[TLM_MODE_LSB+:TLM_MODE_W]     = snapshot_q.mode;
        rd_value[TLM_PHI_SHIFT_LSB+:TLM_PHI_SHIFT_W] = snapshot_q.phi_shift;
      end
      REG_TLM_SEQ:        rd_value[SEQ_W-1:0] = snapshot_q.seq;
      REG_TLM_RHO2:       rd_value[RHO2_W-1:0] = snapshot_q.rho2;
      REG_TLM_RESID:      rd_value[RHO2_W-1:0] = snapshot_q.resid;
      REG_TLM_CODE_I:     rd_value[CODE_W-1:0] = snapshot_q.code_i;
      REG_TLM_CODE_Q:     rd_value[CODE_W-1:0] = snapshot_q.code_q;
      REG_TLM_R3_RE:      rd_value = unsigned'(32'(snapshot_q.r3_re));
      REG_TLM_R3_IM:      rd_value = unsigned'(32'(snapshot_q.r3_im));
      REG_TLM_ERR_I:      rd_value = unsigned'(32'(snapshot_q.err_i));
      REG_TLM_ERR_Q:      rd_value = unsigned'(32'(snapshot_q.err_q));
      REG_TLM_MISSED:     rd_value = missed_q;
      default:            rd_value = '0;
    endcase

    if (in_elem) begin
      rd_value = elem_value;
    end
    if (in_hist) begin
      rd_value = 32'(qual_regs_hist_data);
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
