// =============================================================================
// nsd_core.sv
// Nisida-DPD core, shared by both builds
// =============================================================================

module nsd_core
  import nsd_pkg::*;
#(
  parameter int NUM_ELEMENTS = 1,
  parameter int LOG2N_LOW    = LOG2N_MIN
) (
  input  logic                                clk,
  input  logic                                rst_n,

  input  logic                                adc_valid,
  input  sample_t                             ref_i,
  input  sample_t                             ref_q,
  input  sample_t                             obs_i,
  input  sample_t                             obs_q,
  input  logic                                tx_en,
  input  logic                                load_strobe,

  output logic [NUM_ELEMENTS-1:0][CODE_W-1:0] dac_i,
  output logic [NUM_ELEMENTS-1:0][CODE_W-1:0] dac_q,
  output logic [NUM_ELEMENTS-1:0]             dac_load,
  output logic [ELEM_W-1:0]                   obs_sel,
  output logic [SKEW_W-1:0]                   obs_skew,

  input  logic                                spi_sclk,
  input  logic                                spi_cs_n,
  input  logic                                spi_mosi,
  output logic                                spi_miso,
  output logic                                spi_miso_oe,

  output logic                                irq
);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  logic rst_n_sync;

  nsd_reset_sync u_reset_sync (
    .clk         (clk),
    .rst_n_async (rst_n),
    .rst_n_sync  (rst_n_sync)
  );

  // ---------------------------------------------------------------------------
  // Unit interconnect
  // ---------------------------------------------------------------------------
  cfg_t                                     regs_cfg;

  sample_bus_t                              fe_bus;
  tail_event_t                              fe_tail;
  fe_status_t                               fe_status;
  logic                                     fe_seq_busy;
  logic                                     fe_regs_open;

  verdict_t                                 qual_verdict;
  qual_stats_t                              qual_stats;
  logic                                     qual_seq_busy;
  logic [HIST_BIN_W-1:0]                    regs_qual_hist_addr;
  logic [COUNT_W-1:0]                       qual_regs_hist_data;

  corr_close_t                              corr_close;
  logic                                     corr_snap_valid;
  snapshot_t                                corr_snap;
  logic                                     corr_seq_busy;

  logic                                     solver_corr_release;
  logic                                     solver_jac_ready;
  result_t                                  solver_result;
  logic                                     solver_busy;
  logic [NUM_ELEMENTS-1:0][RHO2_W-1:0]      solver_resid_ref;
  logic [NUM_ELEMENTS-1:0]                  solver_ref_valid;
  logic [NUM_ELEMENTS-1:0]                  ctrl_solver_ref_clear;

  jac_req_t                                 ctrl_jac_req;
  logic [NUM_ELEMENTS-1:0]                  ctrl_seq_ident_done;
  logic [NUM_ELEMENTS-1:0]                  ctrl_seq_ident_fail;
  logic [NUM_ELEMENTS-1:0]                  ctrl_seq_converge;
  logic [NUM_ELEMENTS-1:0]                  ctrl_seq_rollback;
  logic [NUM_ELEMENTS-1:0]                  ctrl_seq_park;
  logic [NUM_ELEMENTS-1:0]                  ctrl_seq_load_pending;
  logic [NUM_ELEMENTS-1:0]                  ctrl_seq_restore_pending;
  logic                                     ctrl_seq_busy;
  logic                                     ctrl_seq_jac_pending;
  bank_status_t [NUM_ELEMENTS-1:0]          ctrl_bank_status;
  logic [NUM_ELEMENTS-1:0][EVENT_CNT_W-1:0] ctrl_load_count;
  ctrl_event_t                              ctrl_event;

  mode_e [NUM_ELEMENTS-1:0]                 seq_ctrl_mode;
  logic [NUM_ELEMENTS-1:0]                  seq_ctrl_enable;
  logic [NUM_ELEMENTS-1:0]                  seq_ctrl_ident_start;
  logic [NUM_ELEMENTS-1:0]                  seq_ctrl_abandon;
  logic [NUM_ELEMENTS-1:0]                  seq_ctrl_grant;
  logic [ELEM_W-1:0]                        seq_ctrl_obs_elem;
  logic                                     seq_ctrl_obs_settled;
  logic                                     seq_fe_win_en;
  logic [ELEM_W-1:0]                        seq_fe_elem;
  logic                                     seq_fe_blank_start;
  logic                                     seq_fe_look_en;
  seq_status_t                              seq_status;
  logic [NUM_ELEMENTS-1:0]                  seq_enable_refused;
  logic [NUM_ELEMENTS-1:0]                  seq_skew_start;

  logic [NUM_ELEMENTS-1:0][SKEW_W-1:0]      skew_seq_code;
  logic [NUM_ELEMENTS-1:0]                  skew_seq_done;

  // ---------------------------------------------------------------------------
  // Observation front end
  // ---------------------------------------------------------------------------
  nsd_obs_frontend #(
    .LOG2N_LOW (LOG2N_LOW)
  ) u_obs_frontend (
    .clk                (clk),
    .rst_n              (rst_n_sync),
    .cfg                (regs_cfg),
    .adc_valid          (adc_valid),
    .ref_i              (ref_i),
    .ref_q              (ref_q),
    .obs_i              (obs_i),
    .obs_q              (obs_q),
    .tx_en              (tx_en),
    .seq_fe_win_en      (seq_fe_win_en),
    .seq_fe_elem        (seq_fe_elem),
    .seq_fe_blank_start (seq_fe_blank_start),
    .seq_fe_look_en     (seq_fe_look_en),
    .ctrl_fe_load       (|dac_load),
    .fe_bus             (fe_bus),
    .fe_tail            (fe_tail),
    .fe_status          (fe_status),
    .fe_seq_busy        (fe_seq_busy),
    .fe_regs_open       (fe_regs_open)
  );

  // ---------------------------------------------------------------------------
  // Window qualifier
  // ---------------------------------------------------------------------------
  nsd_qualifier u_qualifier (
    .clk                 (clk),
    .rst_n               (rst_n_sync),
    .cfg                 (regs_cfg),
    .fe_bus              (fe_bus),
    .fe_tail             (fe_tail),
    .corr_close          (corr_close),
    .regs_qual_hist_addr (regs_qual_hist_addr),
    .qual_regs_hist_data (qual_regs_hist_data),
    .qual_verdict        (qual_verdict),
    .qual_stats          (qual_stats),
    .qual_seq_busy       (qual_seq_busy)
  );

  // ---------------------------------------------------------------------------
  // Correlation engine
  // ---------------------------------------------------------------------------
  nsd_corr #(
    .LOG2N_LOW (LOG2N_LOW)
  ) u_corr (
    .clk                 (clk),
    .rst_n               (rst_n_sync),
    .fe_bus              (fe_bus),
    .corr_close          (corr_close),
    .corr_snap_valid     (corr_snap_valid),
    .corr_snap           (corr_snap),
    .solver_corr_release (solver_corr_release),
    .corr_seq_busy       (corr_seq_busy)
  );

  // ---------------------------------------------------------------------------
  // Solver
  // ---------------------------------------------------------------------------
  nsd_solver #(
    .NUM_ELEMENTS (NUM_ELEMENTS)
  ) u_solver (
    .clk                 (clk),
    .rst_n               (rst_n_sync),
    .cfg                 (regs_cfg),
    .qual_verdict        (qual_verdict),
    .corr_snap_valid     (corr_snap_valid),
    .corr_snap           (corr_snap),
    .solver_corr_release (solver_corr_release),
    .ctrl_jac_req        (ctrl_jac_req),
    .solver_jac_ready    (solver_jac_ready),
    .solver_result         (solver_result),
    .solver_busy           (solver_busy),
    .ctrl_solver_ref_clear (ctrl_solver_ref_clear),
    .solver_resid_ref      (solver_resid_ref),
    .solver_ref_valid      (solver_ref_valid)
  );

  // ---------------------------------------------------------------------------
  // Coefficient controller
  // ---------------------------------------------------------------------------
  nsd_coef_ctrl #(
    .NUM_ELEMENTS (NUM_ELEMENTS)
  ) u_coef_ctrl (
    .clk                      (clk),
    .rst_n                    (rst_n_sync),
    .cfg                      (regs_cfg),
    .solver_result            (solver_result),
    .ctrl_jac_req             (ctrl_jac_req),
    .solver_jac_ready         (solver_jac_ready),
    .fe_next_seq              (fe_status.next_seq),
    .seq_ctrl_mode            (seq_ctrl_mode),
    .seq_ctrl_enable          (seq_ctrl_enable),
    .seq_ctrl_ident_start     (seq_ctrl_ident_start),
    .seq_ctrl_abandon         (seq_ctrl_abandon),
    .seq_ctrl_grant           (seq_ctrl_grant),
    .seq_ctrl_obs_elem        (seq_ctrl_obs_elem),
    .seq_ctrl_obs_settled     (seq_ctrl_obs_settled),
    .ctrl_seq_ident_done      (ctrl_seq_ident_done),
    .ctrl_seq_ident_fail      (ctrl_seq_ident_fail),
    .ctrl_seq_converge        (ctrl_seq_converge),
    .ctrl_seq_rollback        (ctrl_seq_rollback),
    .ctrl_seq_park            (ctrl_seq_park),
    .ctrl_seq_load_pending    (ctrl_seq_load_pending),
    .ctrl_seq_restore_pending (ctrl_seq_restore_pending),
    .ctrl_seq_busy            (ctrl_seq_busy),
    .ctrl_seq_jac_pending     (ctrl_seq_jac_pending),
    .dac_i                    (dac_i),
    .dac_q                    (dac_q),
    .dac_load                 (dac_load),
    .ctrl_bank_status         (ctrl_bank_status),
    .ctrl_load_count          (ctrl_load_count),
    .ctrl_event               (ctrl_event),
    .ctrl_solver_ref_clear    (ctrl_solver_ref_clear)
  );

  // ---------------------------------------------------------------------------
  // Skew search
  // ---------------------------------------------------------------------------
  nsd_skew_search #(
    .NUM_ELEMENTS (NUM_ELEMENTS)
  ) u_skew_search (
    .clk                  (clk),
    .rst_n                (rst_n_sync),
    .cfg                  (regs_cfg),
    .seq_ctrl_mode        (seq_ctrl_mode),
    .seq_skew_start       (seq_skew_start),
    .seq_ctrl_obs_elem    (seq_ctrl_obs_elem),
    .seq_ctrl_obs_settled (seq_ctrl_obs_settled),
    .seq_fe_blank_start   (seq_fe_blank_start),
    .fe_next_seq          (fe_status.next_seq),
    .solver_result        (solver_result),
    .skew_seq_code        (skew_seq_code),
    .skew_seq_done        (skew_seq_done)
  );

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  nsd_sequencer #(
    .NUM_ELEMENTS (NUM_ELEMENTS)
  ) u_sequencer (
    .clk                      (clk),
    .rst_n                    (rst_n_sync),
    .cfg                      (regs_cfg),
    .tx_en                    (tx_en),
    .load_strobe              (load_strobe),
    .fe_seq_busy              (fe_seq_busy),
    .qual_seq_busy            (qual_seq_busy),
    .corr_seq_busy            (corr_seq_busy),
    .solver_busy              (solver_busy),
    .solver_seq_solve_start   (qual_verdict.valid && qual_verdict.accept),
    .solver_seq_job_start     (solver_jac_ready),
    .qual_verdict             (qual_verdict),
    .solver_result            (solver_result),
    .ctrl_seq_ident_done      (ctrl_seq_ident_done),
    .ctrl_seq_ident_fail      (ctrl_seq_ident_fail),
    .ctrl_seq_converge        (ctrl_seq_converge),
    .ctrl_seq_rollback        (ctrl_seq_rollback),
    .ctrl_seq_park            (ctrl_seq_park),
    .ctrl_seq_load_pending    (ctrl_seq_load_pending),
    .ctrl_seq_restore_pending (ctrl_seq_restore_pending),
    .ctrl_seq_busy            (ctrl_seq_busy),
    .ctrl_seq_jac_pending     (ctrl_seq_jac_pending),
    .skew_seq_code            (skew_seq_code),
    .skew_seq_done            (skew_seq_done),
    .seq_ctrl_mode            (seq_ctrl_mode),
    .seq_ctrl_enable          (seq_ctrl_enable),
    .seq_ctrl_ident_start     (seq_ctrl_ident_start),
    .seq_ctrl_abandon         (seq_ctrl_abandon),
    .seq_ctrl_grant           (seq_ctrl_grant),
    .seq_ctrl_obs_elem        (seq_ctrl_obs_elem),
    .seq_ctrl_obs_settled     (seq_ctrl_obs_settled),
    .seq_skew_start           (seq_skew_start),
    .seq_fe_win_en            (seq_fe_win_en),
    .seq_fe_elem              (seq_fe_elem),
    .seq_fe_blank_start       (seq_fe_blank_start),
    .seq_fe_look_en           (seq_fe_look_en),
    .obs_sel                  (obs_sel),
    .obs_skew                 (obs_skew),
    .seq_status               (seq_status),
    .seq_enable_refused       (seq_enable_refused)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  nsd_regs #(
    .NUM_ELEMENTS (NUM_ELEMENTS),
    .LOG2N_LOW    (LOG2N_LOW)
  ) u_regs (
    .clk                 (clk),
    .rst_n               (rst_n_sync),
    .spi_sclk            (spi_sclk),
    .spi_cs_n            (spi_cs_n),
    .spi_mosi            (spi_mosi),
    .spi_miso            (spi_miso),
    .spi_miso_oe         (spi_miso_oe),
    .regs_cfg            (regs_cfg),
    .fe_status           (fe_status),
    .fe_regs_open        (fe_regs_open),
    .qual_verdict        (qual_verdict),
    .qual_stats          (qual_stats),
    .regs_qual_hist_addr (regs_qual_hist_addr),
    .qual_regs_hist_data (qual_regs_hist_data),
    .solver_result       (solver_result),
    .ctrl_bank_status    (ctrl_bank_status),
    .ctrl_load_count     (ctrl_load_count),
    .ctrl_event          (ctrl_event),
    .dac_i               (dac_i),
    .dac_q               (dac_q),
    .seq_mode            (seq_ctrl_mode),
    .seq_status          (seq_status),
    .seq_enable_refused  (seq_enable_refused),
    .obs_skew            (obs_skew),
    .solver_resid_ref    (solver_resid_ref),
    .solver_ref_valid    (solver_ref_valid),
    .irq                 (irq)
  );

endmodule
