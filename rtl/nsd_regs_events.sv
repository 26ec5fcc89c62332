// =============================================================================
// nsd_regs_events.sv
// Event counters, starvation test and interrupt
// =============================================================================

module nsd_regs_events
  import nsd_pkg::*;
  import nsd_reg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic             wr_valid,
    input  reg_addr_t        wr_addr,
    input  reg_data_t        wr_data,
    input  logic             rd_req,
    input  reg_addr_t        rd_addr,
    output logic      [31:0] rd_data,
    input  logic             cnt_clear,

    input logic        fe_regs_open,
    // Counters and interrupts take the event flags, not their payloads.
    /* verilator lint_off UNUSEDSIGNAL */
    input verdict_t    qual_verdict,
    input result_t     solver_result,
    input ctrl_event_t ctrl_event,
    input seq_status_t seq_status,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic irq
);

  localparam int STARVE_W = 16;

  typedef logic [EVENT_CNT_W-1:0] counter_t;

  // ---------------------------------------------------------------------------
  // Event strobes
  // ---------------------------------------------------------------------------
  logic [ EVENT_COUNTERS-1:0] event_hit;
  logic [         CAUSES-1:1] cause_hit;
  logic [STATUS_COUNTERS-1:0] status_hit;
  logic                       reject;
  logic                       solved;
  logic                       unsolved;

  assign reject = qual_verdict.valid && !qual_verdict.accept;
  assign solved = solver_result.valid && !solver_result.jacobian && solver_result.status == RES_OK;
  assign unsolved = solver_result.valid && !solver_result.jacobian &&
      solver_result.status != RES_OK;

  // Order as the counter addresses
  assign event_hit = {
    solver_result.valid && solver_result.reseed,
    seq_status.hold_entry,
    seq_status.switched,
    ctrl_event.alarm,
    ctrl_event.converge,
    ctrl_event.rollback,
    ctrl_event.ident_fail,
    ctrl_event.ident_done,
    ctrl_event.load,
    ctrl_event.stale,
    ctrl_event.update,
    qual_verdict.valid && qual_verdict.accept,
    qual_verdict.valid,
    fe_regs_open
  };

  always_comb begin
    for (int c = 1; c < CAUSES; c++) begin
      cause_hit[c] = reject && qual_verdict.cause == cause_e'(c);
    end
  end

  always_comb begin
    status_hit = '0;
    for (int s = 0; s < STATUS_COUNTERS; s++) begin
      status_hit[s] = solver_result.valid && solver_result.status == res_status_e'(s);
    end
  end

  // ---------------------------------------------------------------------------
  // Counters, a clear in the same cycle wins over the event
  // ---------------------------------------------------------------------------
  counter_t [ EVENT_COUNTERS-1:0] event_count_q;
  counter_t [         CAUSES-1:1] cause_count_q;
  counter_t [STATUS_COUNTERS-1:0] status_count_q;

  for (genvar i = 0; i < EVENT_COUNTERS; i++) begin : g_event_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        event_count_q[i] <= '0;
      end else if (cnt_clear) begin
        event_count_q[i] <= '0;
      end else if (event_hit[i]) begin
        event_count_q[i] <= event_count_q[i] + 1'b1;
      end
    end
  end

  for (genvar c = 1; c < CAUSES; c++) begin : g_cause_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cause_count_q[c] <= '0;
      end else if (cnt_clear) begin
        cause_count_q[c] <= '0;
      end else if (cause_hit[c]) begin
        cause_count_q[c] <= cause_count_q[c] + 1'b1;
      end
    end
  end

  for (genvar s = 0; s < STATUS_COUNTERS; s++) begin : g_status_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        status_count_q[s] <= '0;
      end else if (cnt_clear) begin
        status_count_q[s] <= '0;
      end else if (status_hit[s]) begin
        status_count_q[s] <= status_count_q[s] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Starvation
  // ---------------------------------------------------------------------------
  logic [STARVE_W-1:0] starve_limit_q;
  logic [STARVE_W-1:0] starve_count_q;
  logic [STARVE_W+1:0] starve_sum;
  logic [STARVE_W-1:0] starve_next;
  logic                starve_outcome;
  logic                starve_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starve_limit_q <= STARVE_W'(RESET_STARVE_LIMIT);
    end else if (wr_valid && wr_addr == REG_STARVE_LIMIT) begin
      starve_limit_q <= wr_data[STARVE_W-1:0];
    end
  end

  // A reject of one window and the solve of an earlier one can meet in a cycle
  assign starve_sum   = (solved ? '0 : (STARVE_W + 2)'(starve_count_q)) +
      (STARVE_W + 2)'(reject) + (STARVE_W + 2)'(unsolved);
  assign starve_next  = starve_sum >= (STARVE_W + 2)'(starve_limit_q) ? starve_limit_q :
      starve_sum[STARVE_W-1:0];
  // Only an outcome can set the bit. A count left above a lowered limit would
  // otherwise raise it in every cycle until the next outcome.
  assign starve_outcome = solved || reject || unsolved;
  assign starve_event   = starve_outcome && starve_limit_q != '0 && starve_next == starve_limit_q &&
      (solved || starve_count_q != starve_limit_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starve_count_q <= '0;
    end else if (starve_outcome) begin
      starve_count_q <= starve_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;

  always_comb begin
    irq_set                     = '0;
    irq_set[IRQ_ROLLBACK_BIT]   = ctrl_event.rollback;
    irq_set[IRQ_IDENT_DONE_BIT] = ctrl_event.ident_done;
    irq_set[IRQ_IDENT_FAIL_BIT] = ctrl_event.ident_fail;
    irq_set[IRQ_CONVERGE_BIT]   = ctrl_event.converge;
    irq_set[IRQ_ALARM_BIT]      = ctrl_event.alarm;
    irq_set[IRQ_STARVE_BIT]     = starve_event;
  end

  assign irq_clear = (wr_valid && wr_addr == REG_IRQ_STATUS) ? wr_data[IRQ_W-1:0] : '0;

  // A new event wins over a clear of the same bit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if (|irq_set || |irq_clear) begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (wr_valid && wr_addr == REG_IRQ_ENABLE) begin
      irq_enable_q <= wr_data[IRQ_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(irq_status_q & irq_enable_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------
  logic [31:0] rd_value;

  always_comb begin
    rd_value = '0;
    case (rd_addr)
      REG_IRQ_STATUS:   rd_value[IRQ_W-1:0] = irq_status_q;
      REG_IRQ_ENABLE:   rd_value[IRQ_W-1:0] = irq_enable_q;
      REG_STARVE_LIMIT: rd_value[STARVE_W-1:0] = starve_limit_q;
      default:          rd_value = '0;
    endcase

    case (rd_addr)
      REG_CNT_WINDOWS:    rd_value = event_count_q[0];
      REG_CNT_OUTCOMES:   rd_value = event_count_q[1];
      REG_CNT_ACCEPTS:    rd_value = event_count_q[2];
      REG_CNT_UPDATES:    rd_value = event_count_q[3];
      REG_CNT_STALE:      rd_value = event_count_q[4];
      REG_CNT_LOADS:      rd_value = event_count_q[5];
      REG_CNT_IDENT_DONE: rd_value = event_count_q[6];
      REG_CNT_IDENT_FAIL: rd_value = event_count_q[7];
      REG_CNT_ROLLBACKS:  rd_value = event_count_q[8];
      REG_CNT_CONVERGE:   rd_value = event_count_q[9];
      REG_CNT_ALARMS:     rd_value = event_count_q[10];
      REG_CNT_SWITCHES:   rd_value = event_count_q[11];
      REG_CNT_HOLDS:      rd_value = event_count_q[12];
      REG_CNT_RESEEDS:    rd_value = event_count_q[13];
      default:            ;
    endcase
    for (int c = 1; c < CAUSES; c++) begin
      if (rd_addr == reg_cause_counter(c)) begin
        rd_value = cause_count_q[c];
      end
    end
    for (int s = 0; s < STATUS_COUNTERS; s++) begin
      if (rd_addr == REG_CNT_STATUS_BASE + reg_addr_t'(2 * s)) begin
        rd_value = status_count_q[s];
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
