// =============================================================================
// nsd_ctrl_bank.sv
// Next state of the element banks
// =============================================================================

module nsd_ctrl_bank
  import nsd_pkg::*;
  import nsd_ctrl_pkg::*;
#(
    parameter int NUM_ELEMENTS = 1
) (
    // Every unit takes the whole configuration and the whole result, and reads
    // only the fields it needs.
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t    cfg,
    input result_t solver_result,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [NUM_ELEMENTS-1:0] seq_ctrl_enable,
    input logic [NUM_ELEMENTS-1:0] seq_ctrl_ident_start,
    input logic [NUM_ELEMENTS-1:0] seq_ctrl_abandon,

    input logic signed [CODE_X_W-1:0] delta,
    input logic signed [CODE_X_W-1:0] centre_low_i,
    input logic signed [CODE_X_W-1:0] centre_high_i,
    input logic signed [CODE_X_W-1:0] centre_low_q,
    input logic signed [CODE_X_W-1:0] centre_high_q,
    input logic        [         2:0] mu_adapt,
    input logic        [         2:0] mu_track,

    input logic [NUM_ELEMENTS-1:0] dac_pending,
    input logic [NUM_ELEMENTS-1:0] centre_wait,
    input logic [NUM_ELEMENTS-1:0] centre_done,
    input logic [NUM_ELEMENTS-1:0] job_apply,
    input logic                    job_ok,

    input logic                     in_ident_a,
    input logic                     in_holdoff_a,
    input logic        [ELEM_W-1:0] in_elem_a,
    input logic                     ident_minus,
    input logic                     ident_point_done,
    input logic signed [ SUM_W-1:0] ident_sum_re,
    input logic signed [ SUM_W-1:0] ident_sum_im,
    input logic signed [CSUM_W-1:0] centre_sum_re,
    input logic signed [CSUM_W-1:0] centre_sum_im,
    input logic signed [ JAC_W-1:0] ident_col_re,
    input logic signed [ JAC_W-1:0] ident_col_im,

    input logic                        move_write,
    input logic                        upd_centre_q,
    input logic        [   ELEM_W-1:0] upd_elem_q,
    input logic                        upd_track_q,
    input logic        [   CODE_W-1:0] move_code_i,
    input logic        [   CODE_W-1:0] move_code_q,
    input logic signed [    RES_W-1:0] move_res_i,
    input logic signed [    RES_W-1:0] move_res_q,
    input logic signed [    ERR_W-1:0] err_i_m1,
    input logic signed [    ERR_W-1:0] err_q_m1,
    input logic signed [    ERR_W-1:0] filt_i_m1,
    input logic signed [    ERR_W-1:0] filt_q_m1,
    input logic signed [    ERR_W-1:0] fm_i_m1,
    input logic signed [    ERR_W-1:0] fm_q_m1,
    input logic        [ METRIC_W-1:0] metric_m1,
    input logic        [ METRIC_W-1:0] fmetric_m1,
    input logic                        held_i_m1,
    input logic                        held_q_m1,
    input logic                        good_m1,
    input logic        [COUNTER_W-1:0] settle_i_m1,
    input logic        [COUNTER_W-1:0] settle_q_m1,
    input move_dir_e                   last_i_m1,
    input move_dir_e                   last_q_m1,
    input logic        [COUNTER_W-1:0] still_i_m1,
    input logic        [COUNTER_W-1:0] still_q_m1,

    input logic        [COUNTER_W-1:0] wd_good_run,
    input logic        [COUNTER_W-1:0] wd_run,
    input logic        [COUNTER_W-1:0] wd_growth_run,
    input logic        [COUNTER_W-1:0] wd_bound_run_i,
    input logic        [COUNTER_W-1:0] wd_bound_run_q,
    input trip_cause_e                 wd_cause,
    input logic        [  ADAPT_W-1:0] wd_adapt_count,
    input logic        [   TRIP_W-1:0] wd_trip_count,
    input logic                        wd_converge,
    input logic                        wd_save,
    input logic                        wd_trip_any,
    input logic                        wd_park,

    input bank_t [NUM_ELEMENTS-1:0] bank_q,

    output bank_t [NUM_ELEMENTS-1:0] bank_d,
    output logic  [NUM_ELEMENTS-1:0] bank_we,
    output logic  [NUM_ELEMENTS-1:0] bank_force,
    output logic  [NUM_ELEMENTS-1:0] bank_restore_set,
    output logic  [NUM_ELEMENTS-1:0] bank_restore_clear,
    output logic  [NUM_ELEMENTS-1:0] bank_centre_set,
    output logic  [NUM_ELEMENTS-1:0] done_d,
    output logic  [NUM_ELEMENTS-1:0] fail_d,
    output logic  [NUM_ELEMENTS-1:0] converge_d,
    output logic  [NUM_ELEMENTS-1:0] rollback_d,
    output logic  [NUM_ELEMENTS-1:0] park_d,
    output logic  [NUM_ELEMENTS-1:0] bank_update,
    output logic  [NUM_ELEMENTS-1:0] wd_trip,
    output logic  [NUM_ELEMENTS-1:0] ref_clear_d
);

  function automatic bank_t adapt_entry(input bank_t bank, input logic [2:0] mu);
    bank_t next;
    next             = bank;
    next.ident_step  = IDENT_CENTRE;
    next.mu_log2     = mu;
    next.halve_count = '0;
    next.good_run    = '0;
    next.alarm       = 1'b0;
    return next;
  endfunction

  function automatic logic [METRIC_W-1:0] larger(input logic [METRIC_W-1:0] a,
                                                 input logic [METRIC_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  always_comb begin
    for (int e = 0; e < NUM_ELEMENTS; e++) begin
      bank_t bank;
      logic  restart;
      logic  ident_hit;
      logic  upd_hit;
      logic  centre_hit;
      logic  job_hit;

      bank                  = bank_q[e];
      bank_we[e]            = 1'b0;
      bank_force[e]         = 1'b0;
      bank_restore_set[e]   = 1'b0;
      bank_restore_clear[e] = 1'b0;
      bank_centre_set[e]    = 1'b0;
      done_d[e]             = 1'b0;
      fail_d[e]             = 1'b0;
      bank_update[e]        = 1'b0;
      converge_d[e]         = 1'b0;
      rollback_d[e]         = 1'b0;
      park_d[e]             = 1'b0;
      wd_trip[e]            = 1'b0;
      ref_clear_d[e]        = 1'b0;
      restart               = 1'b0;
      ident_hit             = in_ident_a && in_elem_a == ELEM_W'(unsigned'(e));
      upd_hit               = move_write && !upd_centre_q && upd_elem_q == ELEM_W'(unsigned'(e));
      centre_hit            = move_write && upd_centre_q && upd_elem_q == ELEM_W'(unsigned'(e))
                           && bank.ident_step == IDENT_CENTRE;
      job_hit = job_apply[e];

      if (seq_ctrl_enable[e]) begin
        // Enable
        bank.code_i           = cfg.start_i[e];
        bank.code_q           = cfg.start_q[e];
        bank.res_i            = '0;
        bank.res_q            = '0;
        bank.err_i            = '0;
        bank.err_q            = '0;
        bank.filt_i           = '0;
        bank.filt_q           = '0;
        bank.ident_step       = IDENT_IDLE;
        bank.centre_i         = cfg.start_i[e];
        bank.centre_q         = cfg.start_q[e];
        bank.ident_count      = '0;
        bank.ident_sum_re     = '0;
        bank.ident_sum_im     = '0;
        bank.centre_sum_re    = '0;
        bank.centre_sum_im    = '0;
        bank.centre_err_i     = '0;
        bank.centre_err_q     = '0;
        bank.centre_fmetric   = '0;
        bank.mu_log2          = '0;
        bank.halve_count      = '0;
        bank.good_run         = '0;
        bank.adapt_ref        = '0;
        bank.adapt_ref_valid  = 1'b0;
        bank.held_i           = 1'b0;
        bank.held_q           = 1'b0;
        bank.settle_i         = '0;
        bank.settle_q         = '0;
        bank.last_move_i      = MOVE_NONE;
        bank.last_move_q      = MOVE_NONE;
        bank.still_i          = '0;
        bank.still_q          = '0;
        bank.alarm            = 1'b0;
        bank.good_i           = cfg.start_i[e];
        bank.good_q           = cfg.start_q[e];
        bank.good_metric      = '0;
        bank.good_fmetric     = '0;
        bank.run_metric       = '0;
        bank.run_fmetric      = '0;
        bank.wd_armed         = 1'b0;
        bank.wd_run           = '0;
        bank.growth_run       = '0;
        bank.bound_run_i      = '0;
        bank.bound_run_q      = '0;
        bank.adapt_count      = '0;
        bank.trip_count       = '0;
        bank.trip_cause       = TRIP_NONE;
        bank_we[e]            = 1'b1;
        bank_force[e]         = 1'b1;
        bank_restore_clear[e] = 1'b1;
        ref_clear_d[e]        = 1'b1;

      end else if (seq_ctrl_abandon[e]) begin
        // Abandon: restore the centre
        if (bank.ident_step != IDENT_IDLE || centre_wait[e]) begin
          bank.code_i         = clamp_code(widen(bank.centre_i), cfg.code_min_i, cfg.code_max_i);
          bank.code_q         = clamp_code(widen(bank.centre_q), cfg.code_min_q, cfg.code_max_q);
          bank.ident_step     = IDENT_IDLE;
          bank_we[e]          = 1'b1;
          bank_restore_set[e] = 1'b1;
        end

      end else if (seq_ctrl_ident_start[e]) begin
        // Identification start
        if (bank.ident_step == IDENT_IDLE) begin
          bank.centre_i =
              CODE_W'($unsigned(clamp_x(widen(bank.code_i), centre_low_i, centre_high_i)));
          bank.centre_q =
              CODE_W'($unsigned(clamp_x(widen(bank.code_q), centre_low_q, centre_high_q)));
        end
        restart = 1'b1;

      end else if (ident_hit) begin
        // Identification measurement
        bank.centre_sum_re = centre_sum_re;
        bank.centre_sum_im = centre_sum_im;
        if (!ident_point_done) begin
          bank.ident_count  = bank.ident_count + 1'b1;
          bank.ident_sum_re = ident_sum_re;
          bank.ident_sum_im = ident_sum_im;
        end else begin
          bank.ident_count  = '0;
          bank.ident_sum_re = ident_sum_re;
          bank.ident_sum_im = ident_sum_im;
          if (ident_minus) begin
            bank.ident_sum_re = '0;
            bank.ident_sum_im = '0;
          end
          bank.code_i = clamp_code(widen(bank.centre_i), cfg.code_min_i, cfg.code_max_i);
          bank.code_q = clamp_code(widen(bank.centre_q), cfg.code_min_q, cfg.code_max_q);
          case (bank.ident_step)
            IDENT_PLUS_I: begin
              bank.code_i =
                  clamp_code(widen(bank.centre_i) - delta, cfg.code_min_i, cfg.code_max_i);
              bank.ident_step = IDENT_MINUS_I;
            end
            IDENT_MINUS_I: begin
              bank.jac.j00 = ident_col_re;
              bank.jac.j10 = ident_col_im;
              bank.code_q =
                  clamp_code(widen(bank.centre_q) + delta, cfg.code_min_q, cfg.code_max_q);
              bank.ident_step = IDENT_PLUS_Q;
            end
            IDENT_PLUS_Q: begin
              bank.code_q =
                  clamp_code(widen(bank.centre_q) - delta, cfg.code_min_q, cfg.code_max_q);
              bank.ident_step = IDENT_MINUS_Q;
            end
            IDENT_MINUS_Q: begin
              bank.jac.j01    = ident_col_re;
              bank.jac.j11    = ident_col_im;
              bank.ident_step = IDENT_JOB;
            end
            IDENT_IDLE, IDENT_JOB, IDENT_CENTRE, IDENT_HOLDOFF: begin
            end
            default: begin
            end
          endcase
          bank_restore_clear[e] = 1'b1;
        end
        bank_we[e] = 1'b1;

      end else if (job_hit) begin
        // Jacobian result
        if (job_ok) begin
          bank.kinv = solver_result.kinv;
          bank      = adapt_entry(bank, mu_adapt);
        end else begin
          bank.ident_step  = IDENT_HOLDOFF;
          bank.ident_count = cfg.ident_holdoff;
          bank.alarm       = 1'b1;
          fail_d[e]        = 1'b1;
        end
        bank_we[e] = 1'b1;

      end else if (centre_hit) begin
        // Centre error of the identification
        bank.ident_step      = IDENT_IDLE;
        bank.centre_err_i    = err_i_m1;
        bank.centre_err_q    = err_q_m1;
        bank.filt_i          = fm_i_m1;
        bank.filt_q          = fm_q_m1;
        bank.adapt_ref       = metric_m1;
        bank.adapt_ref_valid = 1'b1;
        bank.centre_fmetric  = fmetric_m1;
        bank_we[e]           = 1'b1;
        if (dac_pending[e]) begin
          bank_centre_set[e] = 1'b1;
        end else begin
          done_d[e] = 1'b1;
        end

      end else if (centre_done[e]) begin
        // Centre loaded
        done_d[e] = 1'b1;

      end else if (bank.ident_step == IDENT_HOLDOFF) begin
        // Hold-off after a rejected Jacobian
        restart = bank.ident_count == '0;
        if (!restart && in_holdoff_a && in_elem_a == ELEM_W'(unsigned'(e))) begin
          bank.ident_count = bank.ident_count - 1'b1;
          bank_we[e]       = 1'b1;
        end

      end else if (upd_hit) begin
        // Update
        bank_update[e]   = 1'b1;
        bank.code_i      = move_code_i;
        bank.code_q      = move_code_q;
        bank.res_i       = move_res_i;
        bank.res_q       = move_res_q;
        bank.err_i       = err_i_m1;
        bank.err_q       = err_q_m1;
        bank.filt_i      = filt_i_m1;
        bank.filt_q      = filt_q_m1;
        bank.held_i      = held_i_m1;
        bank.held_q      = held_q_m1;
        bank.settle_i    = settle_i_m1;
        bank.settle_q    = settle_q_m1;
        bank.last_move_i = last_i_m1;
        bank.last_move_q = last_q_m1;
        bank.still_i     = still_i_m1;
        bank.still_q     = still_q_m1;
        bank.good_run    = wd_good_run;
        bank.wd_run      = wd_run;
        bank.growth_run  = wd_growth_run;
        bank.bound_run_i = wd_bound_run_i;
        bank.bound_run_q = wd_bound_run_q;
        bank.adapt_count = wd_adapt_count;
        bank.trip_count  = wd_trip_count;
        converge_d[e]    = wd_converge;

        // Largest metrics of the good run
        if (good_m1) begin
          bank.run_metric  = metric_m1;
          bank.run_fmetric = fmetric_m1;
          if (bank_q[e].good_run != '0) begin
            bank.run_metric  = larger(bank_q[e].run_metric, metric_m1);
            bank.run_fmetric = larger(bank_q[e].run_fmetric, fmetric_m1);
          end
        end

        if (upd_track_q) begin
          bank.mu_log2 = mu_track;
        end else begin
          bank.halve_count = bank.halve_count + 1'b1;
          if (cfg.mu_halve_updates != '0 && bank.halve_count == cfg.mu_halve_updates) begin
            bank.halve_count = '0;
            if (bank.mu_log2 < mu_track) begin
              bank.mu_log2 = bank.mu_log2 + 1'b1;
            end
          end

          if (!bank.adapt_ref_valid) begin
            bank.adapt_ref       = metric_m1;
            bank.adapt_ref_valid = 1'b1;
            bank.centre_err_i    = err_i_m1;
            bank.centre_err_q    = err_q_m1;
            bank.centre_fmetric  = fmetric_m1;
          end
        end

        if (wd_trip_any) begin
          // Trip: roll back to last good
          bank.code_i         = bank.good_i;
          bank.code_q         = bank.good_q;
          bank.res_i          = '0;
          bank.res_q          = '0;
          bank.filt_i         = '0;
          bank.filt_q         = '0;
          bank.settle_i       = '0;
          bank.settle_q       = '0;
          bank.last_move_i    = MOVE_NONE;
          bank.last_move_q    = MOVE_NONE;
          bank.still_i        = '0;
          bank.still_q        = '0;
          bank.trip_cause     = wd_cause;
          bank.wd_armed       = 1'b0;
          bank.alarm          = 1'b1;
          wd_trip[e]          = 1'b1;
          ref_clear_d[e]      = 1'b1;
          rollback_d[e]       = !wd_park;
          park_d[e]           = wd_park;
          bank_restore_set[e] = 1'b1;
        end else if (wd_save) begin
          // Save the codes the window was measured at
          bank.good_i       = bank_q[e].code_i;
          bank.good_q       = bank_q[e].code_q;
          bank.good_metric  = bank.run_metric;
          bank.good_fmetric = bank.run_fmetric;
          bank.wd_armed     = 1'b1;
        end
        bank_we[e]            = 1'b1;
        bank_restore_clear[e] = !wd_trip_any;
      end

      if (restart) begin
        // Perturb the I axis first
        bank.code_i = clamp_code(widen(bank.centre_i) + delta, cfg.code_min_i, cfg.code_max_i);
        bank.code_q = clamp_code(widen(bank.centre_q), cfg.code_min_q, cfg.code_max_q);
        bank.res_i = '0;
        bank.res_q = '0;
        bank.ident_step = IDENT_PLUS_I;
        bank.ident_count = '0;
        bank.ident_avg_log2 = cfg.ident_avg_log2;
        bank.ident_sum_re = '0;
        bank.ident_sum_im = '0;
        bank.centre_sum_re = '0;
        bank.centre_sum_im = '0;
        bank.adapt_ref_valid = 1'b0;
        bank.settle_i = '0;
        bank.settle_q = '0;
        bank.last_move_i = MOVE_NONE;
        bank.last_move_q = MOVE_NONE;
        bank.still_i = '0;
        bank.still_q = '0;
        bank.wd_armed = 1'b0;
        bank.wd_run = '0;
        bank.growth_run = '0;
        bank.bound_run_i = '0;
        bank.bound_run_q = '0;
        bank.adapt_count = '0;
        bank_we[e] = 1'b1;
        bank_restore_clear[e] = 1'b1;
        ref_clear_d[e] = 1'b1;
      end

      bank_d[e] = bank;
    end
  end

endmodule
