// =============================================================================
// nsd_regs.sv
// SPI slave, register file, counters and interrupt
// =============================================================================

module nsd_regs
  import nsd_pkg::*;
#(
  parameter int NUM_ELEMENTS = 1
) (
  input  logic                                     clk,
  input  logic                                     rst_n,

  input  logic                                     spi_sclk,
  input  logic                                     spi_cs_n,
  input  logic                                     spi_mosi,
  output logic                                     spi_miso,
  output logic                                     spi_miso_oe,

  output cfg_t                                     regs_cfg,

  input  fe_status_t                               fe_status,
  input  logic                                     fe_regs_open,
  input  verdict_t                                 qual_verdict,
  input  qual_stats_t                              qual_stats,
  output logic [HIST_BIN_W-1:0]                    regs_qual_hist_addr,
  input  logic [COUNT_W-1:0]                       qual_regs_hist_data,
  input  result_t                                  solver_result,
  input  bank_status_t [NUM_ELEMENTS-1:0]          ctrl_bank_status,
  input  logic [NUM_ELEMENTS-1:0][EVENT_CNT_W-1:0] ctrl_load_count,
  input  ctrl_event_t                              ctrl_event,
  input  logic [NUM_ELEMENTS-1:0][CODE_W-1:0]      dac_i,
  input  logic [NUM_ELEMENTS-1:0][CODE_W-1:0]      dac_q,
  input  mode_e [NUM_ELEMENTS-1:0]                 seq_mode,
  input  seq_status_t                              seq_status,
  input  logic [NUM_ELEMENTS-1:0]                  seq_enable_refused,

  output logic                                     irq
);

endmodule
