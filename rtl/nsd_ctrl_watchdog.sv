// =============================================================================
// nsd_ctrl_watchdog.sv
// Good runs, last-good save and watchdog trip decision
// =============================================================================

module nsd_ctrl_watchdog
  import nsd_pkg::*;
#(
    parameter int COUNTER_W = 8,
    parameter int ADAPT_W   = 10,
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
    input logic [  ADAPT_W-1:0] bank_wd_adapt_count,
    input logic [   TRIP_W-1:0] bank_wd_trip_count,

    output logic        [COUNTER_W-1:0] wd_bank_good_run,
    output logic        [COUNTER_W-1:0] wd_bank_run,
    output logic        [COUNTER_W-1:0] wd_bank_growth_run,
    output logic        [COUNTER_W-1:0] wd_bank_bound_run_i,
    output logic        [COUNTER_W-1:0] wd_bank_bound_run_q,
    output logic        [  ADAPT_W-1:0] wd_bank_adapt_count,
    output logic        [   TRIP_W-1:0] wd_bank_trip_count,
    output trip_cause_e                 wd_bank_cause,
    output logic                        wd_bank_converge,
    output logic                        wd_bank_save,
    output logic                        wd_bank_trip,
    output logic                        wd_bank_park
);

  // ---------------------------------------------------------------------------
  // Saturating counters
  // ---------------------------------------------------------------------------
  localparam int SAT_W = ADAPT_W;

  localparam logic [SAT_W-1:0] COUNTER_MAX = SAT_W'({COUNTER_W{1'b1}});
  localparam logic [SAT_W-1:0] ADAPT_MAX   = '1;
  localparam logic [SAT_W-1:0] TRIP_MAX    = SAT_W'({TRIP_W{1'b1}});

  function automatic logic [SAT_W-1:0] count_up(input logic [SAT_W-1:0] value,
                                                input logic [SAT_W-1:0] limit);
    return (value >= limit) ? limit : value + 1'b1;
  endfunction

  function automatic logic [COUNTER_W-1:0] run_up(input logic [COUNTER_W-1:0] value);
    return COUNTER_W'(count_up(SAT_W'(value), COUNTER_MAX));
  endfunction

  // ---------------------------------------------------------------------------
  // Runs, limit, entry, save and trip
  // ---------------------------------------------------------------------------
  // The ADAPT limit is counted in units of 2^(keff - 5) updates above
  // keff = 5, because TRACK entry waits for f and the settle counts, whose
  // time constant is 2^keff updates.
  localparam logic [2:0] LIMIT_KEFF = 3'd5;

  logic [COUNTER_W-1:0] track_count;
  logic [COUNTER_W-1:0] good_next;
  logic [COUNTER_W-1:0] min_updates;
  logic [          2:0] limit_shift;
  logic [  ADAPT_W-1:0] adapt_limit;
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
    good_next   = run_up(bank_wd_good_run);
    min_updates = COUNTER_W'(1'b1) << upd_wd_keff;
    limit_shift = (upd_wd_keff > LIMIT_KEFF) ? upd_wd_keff - LIMIT_KEFF : '0;
    adapt_limit = ADAPT_W'(cfg.adapt_limit) << limit_shift;
    tests_on    = cfg.wd_count != '0;

    // ADAPT updates without TRACK entry
    wd_bank_adapt_count = bank_wd_adapt_count;
    if (!move_wd_track) begin
      wd_bank_adapt_count = count_up(bank_wd_adapt_count, ADAPT_MAX);
    end

    // TRACK entry and save
    entry = !move_wd_track && move_wd_good && good_next >= track_count
         && wd_bank_adapt_count >= ADAPT_W'(min_updates);
    save_full = move_wd_track && move_wd_good && cfg.save_count != '0
             && good_next >= cfg.save_count;

    // Good run toward TRACK entry or a save
    wd_bank_good_run = '0;
    if (move_wd_good && (!move_wd_track || cfg.save_count != '0) && !entry && !save_full) begin
      wd_bank_good_run = good_next;
    end

    limit_full = !move_wd_track && cfg.adapt_limit != '0
              && wd_bank_adapt_count >= adapt_limit && !entry;

    // Runs above the one-window and growth thresholds, and at a bound
    wd_bank_run         = (tests_on && move_wd_above) ? run_up(bank_wd_run) : '0;
    wd_bank_growth_run  = (tests_on && move_wd_growth) ? run_up(bank_wd_growth_run) : '0;
    wd_bank_bound_run_i = (tests_on && move_wd_bound_i) ? run_up(bank_wd_bound_run_i) : '0;
    wd_bank_bound_run_q = (tests_on && move_wd_bound_q) ? run_up(bank_wd_bound_run_q) : '0;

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
    trips            = TRIP_W'(count_up(SAT_W'(bank_wd_trip_count), TRIP_MAX));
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
