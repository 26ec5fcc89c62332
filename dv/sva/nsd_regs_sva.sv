// =============================================================================
// nsd_regs_sva.sv
// Bound assertions of the SPI slave and register file
// =============================================================================

module nsd_regs_sva
  import nsd_pkg::*;
  import nsd_reg_pkg::*;
#(
    parameter int NUM_ELEMENTS = 1
) (
    input logic clk,
    input logic rst_n,

    input logic spi_miso,
    input logic spi_miso_oe,
    input logic spi_armed,
    input logic spi_selected,
    input logic spi_sclk_rise,

    input logic             spi_regs_rd_req,
    input logic             spi_regs_rd_load,
    input logic             spi_regs_rd_start,
    input logic             spi_regs_wr_req,
    input logic             wr_valid,
    input logic             wr_low,
    input reg_addr_t        access_addr,
    input reg_data_t        spi_regs_wr_data,
    input logic             latch_hit,
    input logic             latch_pending,
    input reg_data_t        latch_data,
    input reg_addr_t        latch_addr,
    input logic             access_high,
    input logic      [31:0] rd_value,

    input cfg_t regs_cfg,
    input logic cnt_clear,

    input verdict_t qual_verdict,
    input result_t  solver_result,

    input logic [EVENT_COUNTERS-1:0]                  event_hit,
    input logic [EVENT_COUNTERS-1:0][EVENT_CNT_W-1:0] event_count,
    input logic [        CAUSES-1:1]                  cause_hit,
    input logic [        CAUSES-1:1][EVENT_CNT_W-1:0] cause_count,
    input logic [         IRQ_W-1:0]                  irq_set,
    input logic [         IRQ_W-1:0]                  irq_status,
    input logic [         IRQ_W-1:0]                  irq_enable,
    input logic                                       irq
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [4*CODE_W+7-1:0] locked_fields;
  cfg_t                  held_cfg;
  logic                  command_write;

  assign locked_fields = {
    regs_cfg.code_min_i,
    regs_cfg.code_max_i,
    regs_cfg.code_min_q,
    regs_cfg.code_max_q,
    regs_cfg.step_max,
    regs_cfg.delta_log2
  };

  // Every field but the self-clearing command pulses
  always_comb begin
    held_cfg          = regs_cfg;
    held_cfg.skew_cmd = '0;
  end

  assign command_write = wr_valid && access_addr == REG_COMMAND;

  // ---------------------------------------------------------------------------
  // SPI slave
  // ---------------------------------------------------------------------------
  assert property (!(spi_regs_rd_req && spi_regs_wr_req));

  assert property (spi_regs_wr_req |-> $past(spi_sclk_rise));

  assert property (spi_regs_rd_load |-> $past(spi_sclk_rise));

  assert property (spi_regs_rd_start |-> $past(spi_sclk_rise));

  // A host within the SCLK limits leaves the register file a cycle to fetch.
  assert property (spi_regs_rd_req |-> !spi_regs_rd_load ##1 !spi_regs_rd_load);

  assert property ($changed(spi_miso) |-> $past(spi_sclk_rise || !spi_selected));

  assert property (!spi_selected |=> !spi_miso);

  assert property (spi_miso_oe == $past(spi_selected));

  assert property (spi_selected |-> spi_armed);

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  assert property ($changed(held_cfg) |-> $past(wr_valid));

  // Command pulses last one cycle and follow a write of their own bit
  for (genvar e = 0; e < NUM_ELEMENTS; e++) begin : g_skew_cmd
    assert property (regs_cfg.skew_cmd[e] |-> $past(
        command_write && spi_regs_wr_data[COMMAND_SKEW_SEARCH_LSB+e]
    ));
    assert property (command_write && spi_regs_wr_data[COMMAND_SKEW_SEARCH_LSB+e] |=>
                     regs_cfg.skew_cmd[e]);
    assert property (regs_cfg.skew_cmd[e] |=> !regs_cfg.skew_cmd[e]);
  end

  assert property (cnt_clear |-> $past(command_write && spi_regs_wr_data[COMMAND_CNT_CLEAR_BIT]));
  assert property (command_write && spi_regs_wr_data[COMMAND_CNT_CLEAR_BIT] |=> cnt_clear);
  assert property (cnt_clear |=> !cnt_clear);

  assert property ($past(|regs_cfg.enable) |-> $stable(locked_fields));

  for (genvar e = 0; e < NUM_ELEMENTS; e++) begin : g_start_lock
    assert property ($past(
        regs_cfg.enable[e]
    ) |-> $stable(
        regs_cfg.start_i[e]
    ) && $stable(
        regs_cfg.start_q[e]
    ));
  end

  for (genvar e = NUM_ELEMENTS; e < MAX_ELEMENTS; e++) begin : g_absent
    assert property (!regs_cfg.enable[e] && !regs_cfg.skew_cmd[e] &&
                     regs_cfg.start_i[e] == CODE_W'(RESET_START_CODE) &&
                     regs_cfg.start_q[e] == CODE_W'(RESET_START_CODE));
  end

  // Both halves of a two-word field change in the same cycle
  assert property ($changed(regs_cfg.pwr_min) |-> $past(wr_valid && access_addr == REG_PWR_MIN));
  assert property ($changed(regs_cfg.pwr_max) |-> $past(wr_valid && access_addr == REG_PWR_MAX));
  assert property ($changed(regs_cfg.occ_min) |-> $past(wr_valid && access_addr == REG_OCC_MIN));
  assert property ($changed(
      regs_cfg.gap_floor
  ) |-> $past(
      wr_valid && access_addr == REG_GAP_FLOOR
  ));
  assert property ($changed(regs_cfg.wd_floor) |-> $past(wr_valid && access_addr == REG_WD_FLOOR));

  // The short-fault limits and the growth floor change only on their own write
  assert property ($changed(regs_cfg.gap_run) |-> $past(wr_valid && access_addr == REG_GAP_RUN));
  assert property ($changed(regs_cfg.dc_limit) |-> $past(wr_valid && access_addr == REG_DC_LIMIT));
  assert property ($changed(
      regs_cfg.crest_min
  ) |-> $past(
      wr_valid && access_addr == REG_CREST_MIN
  ));
  assert property ($changed(
      regs_cfg.level_tol
  ) |-> $past(
      wr_valid && access_addr == REG_LEVEL_TOL
  ));
  assert property ($changed(
      regs_cfg.wd_floor_f
  ) |-> $past(
      wr_valid && access_addr == REG_WD_FLOOR_F
  ));

  // ---------------------------------------------------------------------------
  // High word latch
  // ---------------------------------------------------------------------------
  // The latch moves when the host clocks the first bit of a low word
  assert property ($changed(
      {latch_data, latch_addr}
  ) |-> $past(
      spi_regs_rd_start && !access_high && reg_is_wide(access_addr)
  ));

  // Read data holds between fetches, so a later move copies the loaded word
  assert property ($changed(rd_value) |-> $past(spi_regs_rd_req));

  // ---------------------------------------------------------------------------
  // Outcome inputs, each counted in exactly one cause or status counter
  // ---------------------------------------------------------------------------
  assert property (qual_verdict.valid |-> qual_verdict.accept == (qual_verdict.cause == CAUSE_NONE));

  assert property (qual_verdict.valid |-> int'(qual_verdict.cause) < CAUSES);

  assert property (solver_result.valid |-> solver_result.jacobian ==
                   (solver_result.status inside {RES_JAC_OK, RES_JAC_ILL}));

  assert property (solver_result.valid |-> int'(solver_result.status) < STATUS_COUNTERS);

  assert property (qual_verdict.valid && !qual_verdict.accept |-> $onehot(cause_hit));

  assert property (!(qual_verdict.valid && !qual_verdict.accept) |-> cause_hit == '0);

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < EVENT_COUNTERS; i++) begin : g_counter
    assert property (cnt_clear |=> event_count[i] == '0);
    assert property (!cnt_clear && event_hit[i] |=> event_count[i] == $past(event_count[i]) + 1'b1);
    assert property (!cnt_clear && !event_hit[i] |=> $stable(event_count[i]));
  end

  for (genvar c = 1; c < CAUSES; c++) begin : g_cause_counter
    assert property (cnt_clear |=> cause_count[c] == '0);
    assert property (!cnt_clear && cause_hit[c] |=> cause_count[c] == $past(cause_count[c]) + 1'b1);
    assert property (!cnt_clear && !cause_hit[c] |=> $stable(cause_count[c]));
  end

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < IRQ_W; i++) begin : g_irq
    assert property (irq_set[i] |=> irq_status[i]);
    assert property ($fell(
        irq_status[i]
    ) |-> $past(
        wr_valid && access_addr == REG_IRQ_STATUS && spi_regs_wr_data[i]
    ));
  end

  assert property (irq == $past(|(irq_status & irq_enable)));

  // Starvation is judged only on a window outcome, and a solved window in the
  // same cycle resets the count instead
  logic window_reject;
  logic window_unsolved;
  logic window_solved;

  assign window_reject   = qual_verdict.valid && !qual_verdict.accept;
  assign window_unsolved = solver_result.valid && !solver_result.jacobian && solver_result.status != RES_OK;
  assign window_solved   = solver_result.valid && !solver_result.jacobian && solver_result.status == RES_OK;

  a_starve_on_outcome :
  assert property (irq_set[IRQ_STARVE_BIT] |-> window_reject || window_unsolved);

  a_starve_not_solved :
  assert property (irq_set[IRQ_STARVE_BIT] |-> !window_solved);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cover property (spi_regs_rd_load ##[1:$] spi_regs_rd_load);
  cover property (wr_valid && !wr_low);
  cover property (spi_regs_rd_req && access_high && latch_hit);
  cover property (latch_pending && spi_regs_rd_start);
  cover property (latch_pending && spi_regs_rd_req);
  cover property (wr_valid && |regs_cfg.enable && access_addr == REG_CODE_MIN_I);
  cover property (|(irq_set & irq_status) && wr_valid && access_addr == REG_IRQ_STATUS);
  cover property (cnt_clear && |event_hit);

endmodule

bind nsd_regs nsd_regs_sva #(
    .NUM_ELEMENTS(NUM_ELEMENTS)
) u_regs_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .spi_miso         (spi_miso),
    .spi_miso_oe      (spi_miso_oe),
    .spi_armed        (u_spi_slave.armed_q),
    .spi_selected     (u_spi_slave.selected),
    .spi_sclk_rise    (u_spi_slave.sclk_rise),
    .spi_regs_rd_req  (spi_regs_rd_req),
    .spi_regs_rd_load (spi_regs_rd_load),
    .spi_regs_rd_start(spi_regs_rd_start),
    .spi_regs_wr_req  (spi_regs_wr_req),
    .wr_valid         (wr_valid),
    .wr_low           (wr_low),
    .access_addr      (access_addr),
    .spi_regs_wr_data (spi_regs_wr_data),
    .latch_hit        (latch_hit),
    .latch_pending    (latch_pending_q),
    .latch_data       (latch_data_q),
    .latch_addr       (latch_addr_q),
    .access_high      (access_high),
    .rd_value         (rd_value),
    .regs_cfg         (regs_cfg),
    .cnt_clear        (cnt_clear),
    .qual_verdict     (qual_verdict),
    .solver_result    (solver_result),
    .event_hit        (u_events.event_hit),
    .event_count      (u_events.event_count_q),
    .cause_hit        (u_events.cause_hit),
    .cause_count      (u_events.cause_count_q),
    .irq_set          (u_events.irq_set),
    .irq_status       (u_events.irq_status_q),
    .irq_enable       (u_events.irq_enable_q),
    .irq              (irq)
);
