// =============================================================================
// nsd_elem_checker.sv
// Element sequencing, bank writes and skew observed per element
// =============================================================================

package nsd_elem_pkg;

  localparam int ELEMS = 4;

  // ---------------------------------------------------------------------------
  // Scoreboard shared with the element tests
  // ---------------------------------------------------------------------------
  int unsigned elem_verdicts      [ELEMS];
  int unsigned elem_accepts       [ELEMS];
  int unsigned elem_solved        [ELEMS];
  int unsigned elem_poor_fit      [ELEMS];
  int unsigned elem_block_step    [ELEMS];
  int unsigned elem_seeding       [ELEMS];
  int unsigned elem_reseeds       [ELEMS];
  int unsigned elem_updates       [ELEMS];
  int unsigned elem_switches_to   [ELEMS];
  int unsigned elem_alarm_events  [ELEMS];
  int unsigned elem_priority_picks[ELEMS];
  int unsigned elem_bank_writes   [ELEMS];
  int unsigned elem_bank_faults;
  int unsigned elem_port_faults;
  int unsigned elem_switches;
  int unsigned elem_dwell_verdicts_max;
  int unsigned elem_dwell_results_max;
  int unsigned elem_skew_loads;
  longint      elem_last_switch_cycle;

  // Windows cut by a switch: 1 open or in its tail guard when the framer
  // stopped, 2 the first window after obs_sel moved
  int          elem_switch_mark   [256];

  // Results of one element, in order, for the tests
  typedef struct {
    longint cycle;
    int     seq;
    int     elem;
    int     status;
    int     r3_re;
    int     r3_im;
    int     rho2;
    int     resid;
    int     skew;
  } elem_result_t;

  elem_result_t elem_results[$];

  function automatic void elem_clear();
    for (int e = 0; e < ELEMS; e++) begin
      elem_verdicts[e]       = 0;
      elem_accepts[e]        = 0;
      elem_solved[e]         = 0;
      elem_poor_fit[e]       = 0;
      elem_block_step[e]     = 0;
      elem_seeding[e]        = 0;
      elem_reseeds[e]        = 0;
      elem_updates[e]        = 0;
      elem_switches_to[e]    = 0;
      elem_alarm_events[e]   = 0;
      elem_priority_picks[e] = 0;
      elem_bank_writes[e]    = 0;
    end
    elem_bank_faults          = 0;
    elem_port_faults          = 0;
    elem_switches             = 0;
    elem_dwell_verdicts_max   = 0;
    elem_dwell_results_max    = 0;
    elem_skew_loads           = 0;
    elem_last_switch_cycle    = -1;
    foreach (elem_switch_mark[index]) elem_switch_mark[index] = 0;
    elem_results.delete();
  endfunction

endpackage

module nsd_elem_checker
  import nsd_pkg::*;
  import nsd_elem_pkg::*;
#(
    parameter int NUM_ELEMENTS = 1
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic               [NUM_ELEMENTS-1:0]          dac_load,
    input logic               [      ELEM_W-1:0]          obs_sel,
    input logic               [      SKEW_W-1:0]          obs_skew,
    input logic                                           seq_fe_win_en,
    input logic               [      ELEM_W-1:0]          seq_fe_elem,
    input logic                                           seq_fe_blank_start,
    input logic               [      ELEM_W-1:0]          seq_ctrl_obs_elem,
    input logic                                           seq_ctrl_obs_settled,
    input logic               [NUM_ELEMENTS-1:0]          seq_ctrl_enable,
    input logic               [NUM_ELEMENTS-1:0]          seq_ctrl_abandon,
    input mode_e              [NUM_ELEMENTS-1:0]          seq_ctrl_mode,
    input seq_status_t                                    seq_status,
    input logic               [NUM_ELEMENTS-1:0]          ctrl_seq_ident_fail,
    input logic               [NUM_ELEMENTS-1:0]          ctrl_seq_rollback,
    input logic               [NUM_ELEMENTS-1:0]          ctrl_seq_park,
    input logic               [NUM_ELEMENTS-1:0]          ctrl_seq_load_pending,
    input logic               [NUM_ELEMENTS-1:0]          ctrl_bank_we,
    input ctrl_event_t                                    ctrl_event,
    input fe_status_t                                     fe_status,
    input verdict_t                                       qual_verdict,
    input result_t                                        solver_result
);

  localparam int REPORT_LIMIT = 3;

  longint     cycle;
  logic [ELEM_W-1:0] obs_sel_q;
  logic [SKEW_W-1:0] obs_skew_q;
  logic       win_en_q;
  logic       run_q;
  logic       known_q;
  int         dwell_verdicts;
  int         dwell_results;
  bit         pick_pending [NUM_ELEMENTS];
  bit         mark_next;

  function automatic void port_fault(input string what);
    if (elem_port_faults < REPORT_LIMIT) $error("cycle %0d: %s", cycle, what);
    elem_port_faults++;
  endfunction

  function automatic bit is_active(input mode_e mode);
    return mode inside {MODE_SKEW, MODE_IDENTIFY, MODE_ADAPT, MODE_TRACK};
  endfunction

  initial elem_clear();

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      known_q        = 1'b0;
      dwell_verdicts = 0;
      dwell_results  = 0;
      mark_next      = 1'b0;
      foreach (pick_pending[e]) pick_pending[e] = 1'b0;
    end else begin

      // Observed element as the model and the controller take it
      if (seq_fe_elem !== obs_sel)
        port_fault($sformatf("seq_fe_elem %0d differs from obs_sel %0d", seq_fe_elem, obs_sel));
      if (seq_ctrl_obs_elem !== obs_sel)
        port_fault($sformatf("seq_ctrl_obs_elem %0d differs from obs_sel %0d", seq_ctrl_obs_elem,
                             obs_sel));
      if (seq_status.obs_elem !== obs_sel) port_fault("seq_status.obs_elem differs from obs_sel");
      if (known_q && seq_fe_blank_start !== (obs_sel != obs_sel_q || obs_skew != obs_skew_q))
        port_fault($sformatf("seq_fe_blank_start %b with obs_sel %0d to %0d and obs_skew %0d to %0d",
                             seq_fe_blank_start, obs_sel_q, obs_sel, obs_skew_q, obs_skew));
      if (known_q && seq_status.switched !== (obs_sel != obs_sel_q))
        port_fault("seq_status.switched differs from a change of obs_sel");

      // Bank writes only while settled on the element, or from the host
      for (int e = 0; e < NUM_ELEMENTS; e++) begin
        if (ctrl_bank_we[e]) begin
          elem_bank_writes[e]++;
          bank_write_settled :
          assert ((obs_sel == e && seq_ctrl_obs_settled) || seq_ctrl_enable[e] ||
                  seq_ctrl_abandon[e])
          else begin
            if (elem_bank_faults < REPORT_LIMIT)
              $error("cycle %0d: bank %0d written with obs_sel %0d, settled %b", cycle, e,
                     obs_sel, seq_ctrl_obs_settled);
            elem_bank_faults++;
          end
        end
      end

      // Per-element outcomes
      if (qual_verdict.valid) begin
        elem_verdicts[qual_verdict.tag.elem]++;
        if (qual_verdict.accept) elem_accepts[qual_verdict.tag.elem]++;
        if (qual_verdict.tag.elem == obs_sel) dwell_verdicts++;
      end
      if (solver_result.valid && !solver_result.jacobian) begin
        if (solver_result.status == RES_OK) elem_solved[solver_result.tag.elem]++;
        if (solver_result.status == RES_RESIDUAL) elem_poor_fit[solver_result.tag.elem]++;
        if (solver_result.status == RES_BLOCK_STEP) elem_block_step[solver_result.tag.elem]++;
        if (solver_result.seeding) elem_seeding[solver_result.tag.elem]++;
        if (solver_result.reseed) elem_reseeds[solver_result.tag.elem]++;
        if (solver_result.tag.elem == obs_sel) dwell_results++;
        elem_results.push_back('{cycle: cycle, seq: int'(solver_result.tag.seq),
                                 elem: int'(solver_result.tag.elem),
                                 status: int'(solver_result.status),
                                 r3_re: int'(solver_result.r3_re), r3_im: int'(solver_result.r3_im),
                                 rho2: int'(solver_result.rho2), resid: int'(solver_result.resid),
                                 skew: int'(obs_skew)});
      end
      if (ctrl_event.update) elem_updates[ctrl_event.elem]++;

      // Alarm events earn a priority pick
      for (int e = 0; e < NUM_ELEMENTS; e++) begin
        // An alarm of the observed element can be served by a new dwell on
        // it without a switch, which this checker cannot see, so only alarms
        // of other elements are followed to their pick.
        if (ctrl_seq_ident_fail[e] || ctrl_seq_rollback[e] || ctrl_seq_park[e]) begin
          elem_alarm_events[e]++;
          if (obs_sel != e) pick_pending[e] = 1'b1;
        end
        if (!is_active(seq_ctrl_mode[e])) pick_pending[e] = 1'b0;
        if (seq_ctrl_mode[e] == MODE_SKEW && dac_load[e]) elem_skew_loads++;
      end

      // Framer stopped for a switch in RUN
      if (known_q && win_en_q && !seq_fe_win_en && run_q &&
          seq_status.run_state == RUN_RUN) begin
        // The enable acts after the tx_en delay, so the next window can still
        // open and be halted
        elem_switch_mark[int'(fe_status.next_seq-2)&8'hFF] = 1;
        elem_switch_mark[int'(fe_status.next_seq-1)&8'hFF] = 1;
        elem_switch_mark[int'(fe_status.next_seq)&8'hFF]   = 1;
      end

      // Switch made
      if (known_q && obs_sel != obs_sel_q) begin
        elem_switches++;
        elem_switches_to[obs_sel]++;
        if (pick_pending[obs_sel]) elem_priority_picks[obs_sel]++;
        pick_pending[obs_sel] = 1'b0;
        elem_last_switch_cycle = cycle;
        if (dwell_verdicts > elem_dwell_verdicts_max) elem_dwell_verdicts_max = dwell_verdicts;
        if (dwell_results > elem_dwell_results_max) elem_dwell_results_max = dwell_results;
        dwell_verdicts = 0;
        dwell_results  = 0;
        elem_switch_mark[int'(fe_status.next_seq)&8'hFF] = 2;
      end
    end

    obs_sel_q  = obs_sel;
    obs_skew_q = obs_skew;
    win_en_q   = seq_fe_win_en;
    run_q      = seq_status.run_state == RUN_RUN;
    known_q    = rst_n === 1'b1;
    cycle++;
  end

endmodule

bind nsd_core nsd_elem_checker #(
    .NUM_ELEMENTS(NUM_ELEMENTS)
) u_elem_checker (
    .clk                 (clk),
    .rst_n               (rst_n_sync),
    .dac_load            (dac_load),
    .obs_sel             (obs_sel),
    .obs_skew            (obs_skew),
    .seq_fe_win_en       (seq_fe_win_en),
    .seq_fe_elem         (seq_fe_elem),
    .seq_fe_blank_start  (seq_fe_blank_start),
    .seq_ctrl_obs_elem   (seq_ctrl_obs_elem),
    .seq_ctrl_obs_settled(seq_ctrl_obs_settled),
    .seq_ctrl_enable     (seq_ctrl_enable),
    .seq_ctrl_abandon    (seq_ctrl_abandon),
    .seq_ctrl_mode       (seq_ctrl_mode),
    .seq_status          (seq_status),
    .ctrl_seq_ident_fail (ctrl_seq_ident_fail),
    .ctrl_seq_rollback   (ctrl_seq_rollback),
    .ctrl_seq_park       (ctrl_seq_park),
    .ctrl_seq_load_pending(ctrl_seq_load_pending),
    .ctrl_bank_we        (u_coef_ctrl.bank_we),
    .ctrl_event          (ctrl_event),
    .fe_status           (fe_status),
    .qual_verdict        (qual_verdict),
    .solver_result       (solver_result)
);
