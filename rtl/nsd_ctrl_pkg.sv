// =============================================================================
// nsd_ctrl_pkg.sv
// Bank type and code helpers of the controller
// =============================================================================

package nsd_ctrl_pkg;
  import nsd_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam int SUM_W       = 32;
  localparam int CSUM_W      = SUM_W + 1;
  localparam int COUNTER_W   = 8;
  localparam int ADAPT_W     = 10;
  localparam int TRIP_W      = 4;
  localparam int CODE_X_W    = CODE_W + 2;
  localparam int SHIFT_W     = 5;
  localparam int MU_LOG2_MAX = 6;
  localparam int DELTA_MAX   = 4;
  localparam int KEFF_W      = 3;

  localparam logic [CODE_W-1:0] CODE_MID = CODE_W'(2 ** (CODE_W - 1));

  // d r3 / d code in 2^-24 units from an r3 sum in 2^-20 units over 2 delta
  localparam int JAC_SHIFT_BASE = JAC_FRAC - R3_FRAC - 1;

  // ---------------------------------------------------------------------------
  // Element bank
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    MOVE_NONE = 2'd0,
    MOVE_UP   = 2'd1,
    MOVE_DOWN = 2'd2
  } move_dir_e;

  typedef struct packed {
    logic [CODE_W-1:0]        code_i;
    logic [CODE_W-1:0]        code_q;
    logic signed [RES_W-1:0]  res_i;
    logic signed [RES_W-1:0]  res_q;
    logic signed [ERR_W-1:0]  err_i;
    logic signed [ERR_W-1:0]  err_q;
    logic signed [ERR_W-1:0]  filt_i;
    logic signed [ERR_W-1:0]  filt_q;
    jmat_t                    jac;
    kmat_t                    kinv;
    ident_step_e              ident_step;
    logic [CODE_W-1:0]        centre_i;
    logic [CODE_W-1:0]        centre_q;
    logic [COUNTER_W-1:0]     ident_count;
    logic [2:0]               ident_avg_log2;
    logic signed [SUM_W-1:0]  ident_sum_re;
    logic signed [SUM_W-1:0]  ident_sum_im;
    logic signed [CSUM_W-1:0] centre_sum_re;
    logic signed [CSUM_W-1:0] centre_sum_im;
    logic signed [ERR_W-1:0]  centre_err_i;
    logic signed [ERR_W-1:0]  centre_err_q;
    logic [METRIC_W-1:0]      centre_fmetric;
    logic [2:0]               mu_log2;
    logic [COUNTER_W-1:0]     halve_count;
    logic [COUNTER_W-1:0]     good_run;
    logic [METRIC_W-1:0]      adapt_ref;
    logic                     adapt_ref_valid;
    logic                     held_i;
    logic                     held_q;
    logic [COUNTER_W-1:0]     settle_i;
    logic [COUNTER_W-1:0]     settle_q;
    move_dir_e                last_move_i;
    move_dir_e                last_move_q;
    logic [COUNTER_W-1:0]     still_i;
    logic [COUNTER_W-1:0]     still_q;
    logic                     alarm;
    logic [CODE_W-1:0]        good_i;
    logic [CODE_W-1:0]        good_q;
    logic [METRIC_W-1:0]      good_metric;
    logic [METRIC_W-1:0]      good_fmetric;
    logic [METRIC_W-1:0]      run_metric;
    logic [METRIC_W-1:0]      run_fmetric;
    logic                     wd_armed;
    logic [COUNTER_W-1:0]     wd_run;
    logic [COUNTER_W-1:0]     growth_run;
    logic [COUNTER_W-1:0]     bound_run_i;
    logic [COUNTER_W-1:0]     bound_run_q;
    logic [ADAPT_W-1:0]       adapt_count;
    logic [TRIP_W-1:0]        trip_count;
    trip_cause_e              trip_cause;
  } bank_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic signed [CODE_X_W-1:0] clamp_x(input logic signed [CODE_X_W-1:0] value,
                                                         input logic signed [CODE_X_W-1:0] low,
                                                         input logic signed [CODE_X_W-1:0] high);
    if (value < low) begin
      return low;
    end else if (value > high) begin
      return high;
    end
    return value;
  endfunction

  function automatic logic signed [CODE_X_W-1:0] widen(input logic [CODE_W-1:0] code);
    return $signed({2'b00, code});
  endfunction

  function automatic logic [CODE_W-1:0] clamp_code(input logic signed [CODE_X_W-1:0] value,
                                                   input logic [CODE_W-1:0] low,
                                                   input logic [CODE_W-1:0] high);
    return CODE_W'($unsigned(clamp_x(value, widen(low), widen(high))));
  endfunction

  function automatic logic [2:0] limit_mu(input logic [2:0] value);
    return (value > 3'(unsigned'(MU_LOG2_MAX))) ? 3'(unsigned'(MU_LOG2_MAX)) : value;
  endfunction

  // Filter exponent keff = max(0, k - max(0, L - 10))
  function automatic logic [KEFF_W-1:0] filter_exponent(input logic [2:0] k,
                                                        input logic [LOG2N_W-1:0] log2n);
    logic [LOG2N_W-1:0] excess;
    excess = (log2n > LOG2N_W'(unsigned'(LOG2N_MIN))) ? log2n - LOG2N_W'(unsigned'(LOG2N_MIN)) : '0;
    return (excess >= LOG2N_W'(k)) ? '0 : KEFF_W'(LOG2N_W'(k) - excess);
  endfunction

  // Growth floor shift x = max(0, max(0, L - 10) - k)
  function automatic logic [KEFF_W-1:0] floor_shift(input logic [2:0] k,
                                                    input logic [LOG2N_W-1:0] log2n);
    logic [LOG2N_W-1:0] excess;
    excess = (log2n > LOG2N_W'(unsigned'(LOG2N_MIN))) ? log2n - LOG2N_W'(unsigned'(LOG2N_MIN)) : '0;
    return (excess <= LOG2N_W'(k)) ? '0 : KEFF_W'(excess - LOG2N_W'(k));
  endfunction

endpackage
