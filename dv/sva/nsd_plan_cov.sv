// =============================================================================
// nsd_plan_cov.sv
// Cover points of the loop, sequencer and DAC loads
// =============================================================================

module nsd_plan_cov
  import nsd_pkg::*;
#(
    parameter int NUM_ELEMENTS = 1
) (
    input logic clk,
    input logic rst_n,

    // Only the valid flags, kinds, status, element tags and events are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input result_t     solver_result,
    input ctrl_event_t ctrl_event,
    input seq_status_t seq_status,
    input cfg_t        cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                    load_strobe,
    input logic [NUM_ELEMENTS-1:0] dac_load,
    input logic [NUM_ELEMENTS-1:0] ctrl_seq_rollback,
    input logic [NUM_ELEMENTS-1:0] ctrl_seq_park
);

  localparam int LAST = NUM_ELEMENTS - 1;

  // ---------------------------------------------------------------------------
  // Solver results
  // ---------------------------------------------------------------------------
  covergroup result_cg @(posedge clk iff (rst_n && solver_result.valid));
    status : coverpoint solver_result.status {
      bins solved = {RES_OK};
      bins ill_conditioned = {RES_SINGULAR};
      bins out_of_range = {RES_RANGE};
      bins poor_fit = {RES_RESIDUAL};
      bins jacobian_ok = {RES_JAC_OK};
      bins jacobian_ill = {RES_JAC_ILL};
    }
    kind : coverpoint solver_result.jacobian {
      bins window = {1'b0};
      bins job = {1'b1};
    }
    element : coverpoint solver_result.tag.elem {bins elem[] = {[0 : LAST]};}
    kind_element : cross kind, element;
  endgroup

  // ---------------------------------------------------------------------------
  // Controller events
  // ---------------------------------------------------------------------------
  covergroup event_cg @(posedge clk iff (rst_n && |ctrl_event[$bits(ctrl_event)-1:ELEM_W]));
    update : coverpoint ctrl_event.update {bins hit = {1'b1};}
    stale : coverpoint ctrl_event.stale {bins hit = {1'b1};}
    ident_done : coverpoint ctrl_event.ident_done {bins hit = {1'b1};}
    ident_fail : coverpoint ctrl_event.ident_fail {bins hit = {1'b1};}
    converge : coverpoint ctrl_event.converge {bins hit = {1'b1};}
    rollback : coverpoint ctrl_event.rollback {bins hit = {1'b1};}
    alarm : coverpoint ctrl_event.alarm {bins hit = {1'b1};}
    load : coverpoint ctrl_event.load {bins hit = {1'b1};}
    element : coverpoint ctrl_event.elem {bins elem[] = {[0 : LAST]};}
    update_element : cross update, element;
    converge_element : cross converge, element;
  endgroup

  covergroup trip_cg @(posedge clk iff (rst_n && |(ctrl_seq_rollback | ctrl_seq_park)));
    rollback : coverpoint |ctrl_seq_rollback {bins hit = {1'b1};}
    park : coverpoint |ctrl_seq_park {bins hit = {1'b1};}
  endgroup

  // ---------------------------------------------------------------------------
  // Run state
  // ---------------------------------------------------------------------------
  run_state_e run_state_prev;

  always_ff @(posedge clk) begin
    run_state_prev <= seq_status.run_state;
  end

  covergroup run_cg @(posedge clk iff (rst_n && seq_status.run_state != run_state_prev));
    step : coverpoint {run_state_prev, seq_status.run_state} {
      bins run_to_drain = {{RUN_RUN, RUN_DRAIN}};
      bins drain_to_hold = {{RUN_DRAIN, RUN_HOLD}};
      bins drain_to_run = {{RUN_DRAIN, RUN_RUN}};
      bins hold_to_run = {{RUN_HOLD, RUN_RUN}};
    }
    frozen : coverpoint cfg.freeze {
      bins running = {1'b0};
      bins frozen = {1'b1};
    }
  endgroup

  // ---------------------------------------------------------------------------
  // DAC loads
  // ---------------------------------------------------------------------------
  covergroup load_cg @(posedge clk iff (rst_n && |dac_load));
    source : coverpoint load_strobe && cfg.boundary_load_en {
      bins gap = {1'b0};
      bins boundary = {1'b1};
    }
    several : coverpoint $countones(dac_load) > 1 {
      bins one = {1'b0};
      bins several = {1'b1};
    }
  endgroup

  // ---------------------------------------------------------------------------
  // Element switches
  // ---------------------------------------------------------------------------
  covergroup switch_cg @(posedge clk iff (rst_n && seq_status.switched));
    element : coverpoint seq_status.obs_elem {bins elem[] = {[0 : LAST]};}
  endgroup

  result_cg result_cov = new();
  event_cg  event_cov = new();
  trip_cg   trip_cov = new();
  run_cg    run_cov = new();
  load_cg   load_cov = new();
  switch_cg switch_cov = new();

endmodule

bind nsd_core nsd_plan_cov #(
    .NUM_ELEMENTS(NUM_ELEMENTS)
) u_plan_cov (
    .clk              (clk),
    .rst_n            (rst_n_sync),
    .solver_result    (solver_result),
    .ctrl_event       (ctrl_event),
    .seq_status       (seq_status),
    .cfg              (regs_cfg),
    .load_strobe      (load_strobe),
    .dac_load         (dac_load),
    .ctrl_seq_rollback(ctrl_seq_rollback),
    .ctrl_seq_park    (ctrl_seq_park)
);
