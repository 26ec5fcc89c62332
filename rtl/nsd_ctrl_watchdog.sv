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
    input logic [          2:0] upd_wd_keff,
    input logic [COUNTER_W-1:0] bank_wd_good_run,
    input logic [COUNTER_W-1:0] bank_wd_run,
    input logic [COUNTER_W-1:0] bank_wd_adapt_count,
    input logic [   TRIP_W-1:0] bank_wd_trip_count,

    output logic [COUNTER_W-1:0] wd_bank_good_run,
    output logic [COUNTER_W-1:0] wd_bank_run,
    output logic [COUNTER_W-1:0] wd_bank_adapt_count,
    output logic [   TRIP_W-1:0] wd_bank_trip_count,
    output logic                 wd_bank_converge,
    output logic                 wd_bank_save,
    output logic                 wd_bank_trip,
    output logic                 wd_bank_park
);

  logic [COUNTER_W-1:0] track_count;
  logic [COUNTER_W-1:0] good_next;
  logic [COUNTER_W-1:0] min_updates;
  logic                 entry;
  logic                 save_full;
  logic                 run_full;
  logic                 limit_full;
  logic [   TRIP_W-1:0] trips;

  always_comb begin
    track_count = (cfg.track_count == '0) ? COUNTER_W'(1) : cfg.track_count;
    good_next   = (bank_wd_good_run == '1) ? bank_wd_good_run : bank_wd_good_run + 1'b1;
    min_updates = COUNTER_W'(1'b1) << upd_wd_keff;

    // ADAPT updates without TRACK entry
    wd_bank_adapt_count = bank_wd_adapt_count;
    if (!move_wd_track && bank_wd_adapt_count != '1) begin
      wd_bank_adapt_count = bank_wd_adapt_count + 1'b1;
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

    // Run of results above the threshold
    wd_bank_run = '0;
    run_full = 1'b0;
    if (move_wd_above && cfg.wd_count != '0) begin
      wd_bank_run = (bank_wd_run == '1) ? bank_wd_run : bank_wd_run + 1'b1;
      run_full = wd_bank_run >= cfg.wd_count;
    end

    // Trip and parking
    wd_bank_trip = run_full || limit_full;
    trips = (bank_wd_trip_count == '1) ? bank_wd_trip_count : bank_wd_trip_count + 1'b1;
    wd_bank_park = wd_bank_trip && cfg.trip_limit != '0 && trips >= cfg.trip_limit;
    wd_bank_converge = entry && !wd_bank_trip;
    wd_bank_save = save_full && !wd_bank_trip;

    wd_bank_trip_count = bank_wd_trip_count;
    if (wd_bank_trip) begin
      wd_bank_good_run    = '0;
      wd_bank_run         = '0;
      wd_bank_adapt_count = '0;
      wd_bank_trip_count  = trips;
    end else if (wd_bank_save) begin
      wd_bank_trip_count = '0;
    end
  end

endmodule
