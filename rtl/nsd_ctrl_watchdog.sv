// =============================================================================
// nsd_ctrl_watchdog.sv
// Good runs, last-good save and watchdog trip decision
// =============================================================================

module nsd_ctrl_watchdog
  import nsd_pkg::*;
#(
    parameter int COUNTER_W = 8,
    parameter int TRIP_W    = 4
) (
    // Every unit takes the whole configuration and reads only its own fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                 move_wd_track,
    input logic                 move_wd_good,
    input logic                 move_wd_above,
    input logic                 move_wd_growth,
    input logic                 move_wd_bound_i,
    input logic                 move_wd_bound_q,
    input logic [          2:0] upd_wd_keff,
    input logic [COUNTER_W-1:0] bank_wd_good_run,
    input logic [COUNTER_W-1:0] bank_wd_run,
    input logic [COUNTER_W-1:0] bank_wd_growth_run,
    input logic [COUNTER_W-1:0] bank_wd_bound_run_i,
    input logic [COUNTER_W-1:0] bank_wd_bound_run_q,
    input logic [COUNTER_W-1:0] bank_wd_adapt_count,
    input logic [   TRIP_W-1:0] bank_wd_trip_count,

    output logic        [COUNTER_W-1:0] wd_bank_good_run,
    output logic        [COUNTER_W-1:0] wd_bank_run,
    output logic        [COUNTER_W-1:0] wd_bank_growth_run,
    output logic        [COUNTER_W-1:0] wd_bank_bound_run_i,
    output logic        [COUNTER_W-1:0] wd_bank_bound_run_q,
    output logic        [COUNTER_W-1:0] wd_bank_adapt_count,
    output logic        [   TRIP_W-1:0] wd_bank_trip_count,
    output trip_cause_e                 wd_bank_cause,
    output logic                        wd_bank_converge,
    output logic                        wd_bank_save,
    output logic                        wd_bank_trip,
    output logic                        wd_bank_park
);

  function automatic logic [COUNTER_W-1:0] count_up(input logic [COUNTER_W-1:0] value);
    return (value == '1) ? value : value + 1'b1;
  endfunction

  logic [COUNTER_W-1:0] track_count;
  logic [COUNTER_W-1:0] good_next;
  logic [COUNTER_W-1:0] min_updates;
  logic                 tests_on;
  logic                 entry;
  logic                 save_full;
  logic                 run_full;
  logic                 limit_full;
  logic                 growth_full;
  logic                 bound_full;
  logic [   TRIP_W-1:0] trips;

  always_comb begin
    track_count = (cfg.track_count == '0) ? COUNTER_W'(1) : cfg.track_count;
    good_next   = count_up(bank_wd_good_run);
    min_updates = COUNTER_W'(1'b1) << upd_wd_keff;
    tests_on    = cfg.wd_count != '0;

    // ADAPT updates without TRACK entry
    wd_bank_adapt_count = bank_wd_adapt_count;
    if (!move_wd_track) begin
      wd_bank_adapt_count = count_up(bank_wd_adapt_count);
    end

    // TRACK entry and save
    entry = !move_wd_track && move_wd_good && good_next >= track_count
         && wd_bank_adapt_count >= min_updates;
    save_full = move_wd_track && move_wd_good && cfg.save_count != '0
             && good_next >= cfg.save_count;

    // Good run toward TRACK entry or a save
    wd_bank_good_run = '0;
    if (move_wd_good && (!move_wd_track || cfg.save_count != '0) && !entry && !save_full) begin
      wd_bank_good_run = good_next;
    end

    limit_full = !move_wd_track && cfg.adapt_limit != '0
              && wd_bank_adapt_count >= cfg.adapt_limit && !entry;

    // Runs above the one-window and growth thresholds, and at a bound
    wd_bank_run         = (tests_on && move_wd_above) ? count_up(bank_wd_run) : '0;
    wd_bank_growth_run  = (tests_on && move_wd_growth) ? count_up(bank_wd_growth_run) : '0;
    wd_bank_bound_run_i = (tests_on && move_wd_bound_i) ? count_up(bank_wd_bound_run_i) : '0;
    wd_bank_bound_run_q = (tests_on && move_wd_bound_q) ? count_up(bank_wd_bound_run_q) : '0;

    run_full    = tests_on && move_wd_above && wd_bank_run >= cfg.wd_count;
    growth_full = tests_on && move_wd_growth && wd_bank_growth_run >= cfg.wd_count;
    bound_full  = tests_on && ((move_wd_bound_i && wd_bank_bound_run_i >= cfg.wd_count)
                           ||  (move_wd_bound_q && wd_bank_bound_run_q >= cfg.wd_count));

    // Trip cause by priority
    if (run_full) begin
      wd_bank_cause = TRIP_METRIC;
    end else if (limit_full) begin
      wd_bank_cause = TRIP_LIMIT;
    end else if (growth_full) begin
      wd_bank_cause = TRIP_GROWTH;
    end else if (bound_full) begin
      wd_bank_cause = TRIP_BOUND;
    end else begin
      wd_bank_cause = TRIP_NONE;
    end

    // Trip and parking
    wd_bank_trip     = run_full || limit_full || growth_full || bound_full;
    trips            = (bank_wd_trip_count == '1) ? bank_wd_trip_count : bank_wd_trip_count + 1'b1;
    wd_bank_park     = wd_bank_trip && cfg.trip_limit != '0 && trips >= cfg.trip_limit;
    wd_bank_converge = entry && !wd_bank_trip;
    wd_bank_save     = save_full && !wd_bank_trip;

    wd_bank_trip_count = bank_wd_trip_count;
    if (wd_bank_trip) begin
      wd_bank_good_run    = '0;
      wd_bank_run         = '0;
      wd_bank_growth_run  = '0;
      wd_bank_bound_run_i = '0;
      wd_bank_bound_run_q = '0;
      wd_bank_adapt_count = '0;
      wd_bank_trip_count  = trips;
    end else if (wd_bank_save) begin
      wd_bank_trip_count = '0;
    end
  end

endmodule
