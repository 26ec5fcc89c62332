// =============================================================================
// nsd_tb_pkg.sv
// Testbench DPI imports and shared scoreboard state
// =============================================================================

package nsd_tb_pkg;

  // ---------------------------------------------------------------------------
  // Draws shared by both simulators
  // ---------------------------------------------------------------------------
  import "DPI-C" function void nsd_random_seed(input int seed);
  import "DPI-C" function int unsigned nsd_random_range(input int unsigned high,
                                                        input int unsigned low);

  // ---------------------------------------------------------------------------
  // Plant
  // ---------------------------------------------------------------------------
  import "DPI-C" function int nsd_plant_init(
    input string x_path,
    input int    elements,
    input int    seed
  );
  import "DPI-C" function int nsd_plant_set(
    input string name,
    input real   value
  );
  import "DPI-C" function int nsd_plant_set_elem(
    input int    elem,
    input string name,
    input real   value
  );
  import "DPI-C" function real nsd_plant_get(
    input int    elem,
    input string name
  );
  import "DPI-C" function int nsd_plant_fault(
    input string  kind,
    input int     index,
    input longint start,
    input longint length,
    input real    value
  );
  import "DPI-C" function void nsd_plant_clear_faults();
  import "DPI-C" function int nsd_plant_errors();
  import "DPI-C" function void nsd_plant_dac(
    input int elem,
    input int code_i,
    input int code_q,
    input int load
  );
  import "DPI-C" function void nsd_plant_step(
    input  int obs_sel,
    input  int obs_skew,
    output int ref_i,
    output int ref_q,
    output int obs_i,
    output int obs_q
  );

  // ---------------------------------------------------------------------------
  // Observation path model
  // ---------------------------------------------------------------------------
  import "DPI-C" function void nsd_obs_init(
    input int elements,
    input int log2n_low
  );
  import "DPI-C" function void nsd_obs_cfg_frontend(
    input int dc_en,
    input int dc_shift,
    input int rail_margin,
    input int tx_delay,
    input int guard_on,
    input int guard_off,
    input int settle_cycles,
    input int win_log2
  );
  import "DPI-C" function void nsd_obs_cfg_qualifier(
    input int pwr_min,
    input int pwr_max,
    input int papr_min,
    input int papr_max,
    input int clip_frac,
    input int hist_shift,
    input int occ_bin,
    input int occ_min,
    input int gain_tol,
    input int gap_floor
  );
  import "DPI-C" function void nsd_obs_cfg_hold(input int tlm_hold);
  import "DPI-C" function int nsd_obs_hist(input int bin);
  import "DPI-C" function void nsd_obs_step(
    input int rst_n,
    input int adc_valid,
    input int ref_i,
    input int ref_q,
    input int obs_i,
    input int obs_q,
    input int tx_en,
    input int win_en,
    input int elem,
    input int blank_start,
    input int dac_load,
    input int snap_release
  );
  import "DPI-C" function int nsd_obs_fe(
    output int pair,
    output int first,
    output int last,
    output int clip,
    output int rail_hit,
    output int abort_flag,
    output int abort_cause,
    output int tag,
    output int x_re,
    output int x_im,
    output int y_re,
    output int y_im,
    output int x_pow,
    output int y_pow
  );
  import "DPI-C" function int nsd_obs_tail(
    output int ok,
    output int halt,
    output int tag
  );
  import "DPI-C" function int nsd_obs_verdict(
    output int accept,
    output int cause,
    output int cause_mask,
    output int tag
  );
  import "DPI-C" function void nsd_obs_stats(
    output int tag,
    output int pwr_x,
    output int pwr_y,
    output int peak_x,
    output int clip_rail0,
    output int clip_rail1,
    output int clip_rail2,
    output int clip_rail3,
    output int clip_pair,
    output int occ_count,
    output int gain_dev_max
  );
  import "DPI-C" function int nsd_obs_close(
    output int overrun,
    output int tag
  );
  import "DPI-C" function int nsd_obs_snap(
    output int     tag,
    output longint a,
    output longint b_re,
    output longint b_im,
    output longint c,
    output longint c1_re,
    output longint c1_im,
    output longint c2_re,
    output longint c2_im,
    output longint py
  );
  import "DPI-C" function void nsd_obs_status(
    output int dc_ref_i,
    output int dc_ref_q,
    output int dc_obs_i,
    output int dc_obs_q,
    output int open,
    output int tail_pending,
    output int next_seq
  );
  import "DPI-C" function void nsd_obs_busy(
    output int fe_busy,
    output int qual_busy,
    output int corr_busy
  );
  import "DPI-C" function int nsd_obs_errors();
  import "DPI-C" function int nsd_obs_window(
    output int open,
    output int count,
    output int log2n,
    output int seq,
    output int tail_left
  );

  // ---------------------------------------------------------------------------
  // Scoreboard, written by the checkers and read by the tests
  // ---------------------------------------------------------------------------
  localparam int CAUSE_SLOTS = 32;

  int unsigned obs_verdicts;
  int unsigned obs_accepts;
  int unsigned obs_snapshots;
  int unsigned obs_overruns;
  int unsigned obs_mismatches;
  int unsigned obs_cause_count[CAUSE_SLOTS];
  int unsigned obs_only_count[CAUSE_SLOTS];
  int unsigned obs_last_seq;
  int obs_last_accept;
  int obs_last_cause;
  int obs_last_mask;
  int obs_last_tag;
  int unsigned obs_seq_breaks;
  int unsigned obs_back_to_back;
  longint obs_last_verdict_cycle;
  int obs_cause_by_seq[256];
  int unsigned obs_field_errors[string];
  longint obs_field_first[string];
  int unsigned tb_errors;

  function automatic void scoreboard_clear();
    obs_verdicts   = 0;
    obs_accepts    = 0;
    obs_snapshots  = 0;
    obs_overruns   = 0;
    obs_mismatches = 0;
    obs_field_errors.delete();
    obs_field_first.delete();
    obs_last_seq = 0;
    obs_seq_breaks = 0;
    obs_back_to_back = 0;
    obs_last_verdict_cycle = -1;
    foreach (obs_cause_by_seq[index]) obs_cause_by_seq[index] = -1;
    foreach (obs_cause_count[index]) begin
      obs_cause_count[index] = 0;
      obs_only_count[index]  = 0;
    end
  endfunction

endpackage
