// =============================================================================
// nsd_regs.sv
// SPI slave, register file, counters and interrupt
// =============================================================================

module nsd_regs
  import nsd_pkg::*;
  import nsd_reg_pkg::*;
#(
    parameter int NUM_ELEMENTS = 1,
    parameter int LOG2N_LOW    = LOG2N_MIN
) (
    input logic clk,
    input logic rst_n,

    input  logic spi_sclk,
    input  logic spi_cs_n,
    input  logic spi_mosi,
    output logic spi_miso,
    output logic spi_miso_oe,

    output cfg_t regs_cfg,

    input  fe_status_t                                       fe_status,
    input  logic                                             fe_regs_open,
    input  verdict_t                                         qual_verdict,
    input  qual_stats_t                                      qual_stats,
    output logic         [  HIST_BIN_W-1:0]                  regs_qual_hist_addr,
    input  logic         [     COUNT_W-1:0]                  qual_regs_hist_data,
    input  result_t                                          solver_result,
    input  bank_status_t [NUM_ELEMENTS-1:0]                  ctrl_bank_status,
    input  logic         [NUM_ELEMENTS-1:0][EVENT_CNT_W-1:0] ctrl_load_count,
    input  ctrl_event_t                                      ctrl_event,
    input  logic         [NUM_ELEMENTS-1:0][     CODE_W-1:0] dac_i,
    input  logic         [NUM_ELEMENTS-1:0][     CODE_W-1:0] dac_q,
    input  mode_e        [NUM_ELEMENTS-1:0]                  seq_mode,
    input  seq_status_t                                      seq_status,
    input  logic         [NUM_ELEMENTS-1:0]                  seq_enable_refused,
    input  logic         [      SKEW_W-1:0]                  obs_skew,
    input  logic         [NUM_ELEMENTS-1:0][     RHO2_W-1:0] solver_resid_ref,
    input  logic         [NUM_ELEMENTS-1:0]                  solver_ref_valid,

    output logic irq
);

  // ---------------------------------------------------------------------------
  // SPI slave
  // ---------------------------------------------------------------------------
  logic      spi_regs_rd_req;
  logic      spi_regs_rd_load;
  logic      spi_regs_rd_start;
  logic      spi_regs_wr_req;
  reg_addr_t spi_regs_addr;
  reg_data_t spi_regs_wr_data;
  reg_data_t regs_spi_rd_data;

  nsd_spi_slave u_spi_slave (
      .clk              (clk),
      .rst_n            (rst_n),
      .spi_sclk         (spi_sclk),
      .spi_cs_n         (spi_cs_n),
      .spi_mosi         (spi_mosi),
      .spi_miso         (spi_miso),
      .spi_miso_oe      (spi_miso_oe),
      .spi_regs_rd_req  (spi_regs_rd_req),
      .spi_regs_rd_load (spi_regs_rd_load),
      .spi_regs_rd_start(spi_regs_rd_start),
      .spi_regs_wr_req  (spi_regs_wr_req),
      .spi_regs_addr    (spi_regs_addr),
      .spi_regs_wr_data (spi_regs_wr_data),
      .regs_spi_rd_data (regs_spi_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Two-word access
  // ---------------------------------------------------------------------------
  // Units see a two-word register at its even address only. The low word of
  // a write is staged and the low word of a read latches the high word.
  logic      access_wide;
  logic      access_high;
  reg_addr_t access_addr;
  reg_data_t stage_data_q;
  reg_addr_t stage_addr_q;
  logic      latch_pending_q;
  reg_data_t latch_data_q;
  reg_addr_t latch_addr_q;

  assign access_wide = reg_is_wide(spi_regs_addr);
  assign access_high = spi_regs_addr[0];
  assign access_addr = access_wide ? {spi_regs_addr[REG_ADDR_W-1:1], 1'b0} : spi_regs_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_data_q <= '0;
      stage_addr_q <= '0;
    end else if (spi_regs_wr_req && access_wide && !access_high) begin
      stage_data_q <= spi_regs_wr_data;
      stage_addr_q <= access_addr;
    end
  end

  // ---------------------------------------------------------------------------
  // Internal write bus
  // ---------------------------------------------------------------------------
  logic        wr_valid;
  logic [31:0] wr_data;
  logic        wr_low;

  assign wr_valid = spi_regs_wr_req && (!access_wide || access_high);
  assign wr_data  = access_wide ? {spi_regs_wr_data, stage_data_q} : {16'h0000, spi_regs_wr_data};
  assign wr_low   = !access_wide || stage_addr_q == access_addr;

  // ---------------------------------------------------------------------------
  // Register groups
  // ---------------------------------------------------------------------------
  logic [31:0] cfg_rd_data;
  logic [31:0] status_rd_data;
  logic [31:0] events_rd_data;
  logic        cnt_clear;

  nsd_regs_cfg #(
      .NUM_ELEMENTS(NUM_ELEMENTS),
      .LOG2N_LOW   (LOG2N_LOW)
  ) u_cfg (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_valid      (wr_valid),
      .wr_addr       (access_addr),
      .wr_data       (wr_data),
      .wr_low        (wr_low),
      .rd_req        (spi_regs_rd_req),
      .rd_addr       (access_addr),
      .rd_data       (cfg_rd_data),
      .regs_cfg      (regs_cfg),
      .regs_cnt_clear(cnt_clear)
  );

  nsd_regs_status #(
      .NUM_ELEMENTS(NUM_ELEMENTS)
  ) u_status (
      .clk                (clk),
      .rst_n              (rst_n),
      .rd_req             (spi_regs_rd_req),
      .rd_addr            (access_addr),
      .rd_data            (status_rd_data),
      .tlm_hold           (regs_cfg.tlm_hold),
      .cnt_clear          (cnt_clear),
      .fe_status          (fe_status),
      .qual_verdict       (qual_verdict),
      .qual_stats         (qual_stats),
      .regs_qual_hist_addr(regs_qual_hist_addr),
      .qual_regs_hist_data(qual_regs_hist_data),
      .solver_result      (solver_result),
      .ctrl_bank_status   (ctrl_bank_status),
      .ctrl_load_count    (ctrl_load_count),
      .dac_i              (dac_i),
      .dac_q              (dac_q),
      .seq_mode           (seq_mode),
      .seq_status         (seq_status),
      .seq_enable_refused (seq_enable_refused),
      .obs_skew           (obs_skew),
      .solver_resid_ref   (solver_resid_ref),
      .solver_ref_valid   (solver_ref_valid)
  );

  nsd_regs_events u_events (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_valid     (wr_valid),
      .wr_addr      (access_addr),
      .wr_data      (spi_regs_wr_data),
      .rd_req       (spi_regs_rd_req),
      .rd_addr      (access_addr),
      .rd_data      (events_rd_data),
      .cnt_clear    (cnt_clear),
      .fe_regs_open (fe_regs_open),
      .qual_verdict (qual_verdict),
      .solver_result(solver_result),
      .ctrl_event   (ctrl_event),
      .seq_status   (seq_status),
      .irq          (irq)
  );

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  // Each group returns zero outside its own addresses.
  logic [31:0] rd_value;
  logic        latch_hit;

  assign rd_value  = cfg_rd_data | status_rd_data | events_rd_data;
  assign latch_hit = access_wide && latch_addr_q == access_addr;

  always_comb begin
    if (!access_wide || !access_high) begin
      regs_spi_rd_data = rd_value[15:0];
    end else if (latch_hit) begin
      regs_spi_rd_data = latch_data_q;
    end else begin
      regs_spi_rd_data = rd_value[31:16];
    end
  end

  // The latch moves only once the host clocks the first bit of a loaded low
  // word, so a word lost to a rising spi_cs_n leaves it alone. A fetch or
  // write after the load can only come from a later frame and drops the
  // pending move. Until the move, the group read data and the address still
  // hold the loaded word.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latch_pending_q <= 1'b0;
    end else if (spi_regs_rd_load) begin
      latch_pending_q <= access_wide && !access_high;
    end else if (spi_regs_rd_start || spi_regs_rd_req || spi_regs_wr_req) begin
      latch_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latch_data_q <= '0;
      latch_addr_q <= '0;
    end else if (spi_regs_rd_start && latch_pending_q) begin
      latch_data_q <= rd_value[31:16];
      latch_addr_q <= access_addr;
    end
  end

endmodule
