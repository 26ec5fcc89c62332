// =============================================================================
// nsd_corr_sva.sv
// Bound assertions of the correlation engine
// =============================================================================

module nsd_corr_sva
  import nsd_pkg::*;
#(
    parameter int LOG2N_LOW = LOG2N_MIN
) (
    input logic clk,
    input logic rst_n,

    input sample_bus_t fe_bus,

    input corr_close_t corr_close,
    input logic        corr_snap_valid,
    input snapshot_t   corr_snap,
    input logic        solver_corr_release,
    input logic        corr_seq_busy,

    input logic                          cube_valid,
    input logic signed [  ADC_W+POW_W:0] cube_re,
    input logic signed [  ADC_W+POW_W:0] cube_im,
    input logic        [PHI_SHIFT_W-1:0] cube_phi_shift,
    input logic signed [      PHI_W-1:0] phi_re,
    input logic signed [      PHI_W-1:0] phi_im
);

  localparam int BLOCK_LOG2  = (LOG2N_LOW - 3 < 6) ? LOG2N_LOW - 3 : 6;
  localparam int LINE_DELAY  = 1 << BLOCK_LOG2;
  localparam int CLOSE_DELAY = 6;
  localparam int BUSY_CYCLES = LINE_DELAY + CLOSE_DELAY - 1;
  localparam int CUBE_W      = ADC_W + POW_W + 1;
  localparam int PHI_SHIFT   = 13;

  localparam logic signed [CUBE_W-1:0] PHI_HALF = CUBE_W'(1) <<< (PHI_SHIFT - 1);
  localparam logic signed [CUBE_W-1:0] PHI_LIMIT_HIGH = CUBE_W'(32767);
  localparam logic signed [CUBE_W-1:0] PHI_LIMIT_LOW = -CUBE_W'(32768);
  localparam longint PHI_MAX = 32767;
  localparam longint PHI_MIN = -32768;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic                     bus_close;
  logic                     snap_held;
  logic                     snap_capture;
  logic signed [CUBE_W-1:0] phi_re_full;
  logic signed [CUBE_W-1:0] phi_im_full;

  assign bus_close    = fe_bus.pair && fe_bus.last;
  assign snap_held    = corr_snap_valid && !solver_corr_release;
  assign snap_capture = corr_close.valid && !corr_close.overrun;

  assign phi_re_full = (cube_re + PHI_HALF) >>> PHI_SHIFT;
  assign phi_im_full = (cube_im + PHI_HALF) >>> PHI_SHIFT;

  // ---------------------------------------------------------------------------
  // Delay line model
  // ---------------------------------------------------------------------------
  // A window takes its tag and margin from fe_bus in the cycle its first pair
  // leaves the line, which is the window's entry just past its scale block.
  typedef struct packed {
    logic                 pair;
    logic                 first;
    logic                 last;
    logic                 clip;
    cplx_sample_t         x;
    logic [POW_W-1:0]     x_pow;
  } line_entry_t;

  line_entry_t [LINE_DELAY-1:0] line_q;
  line_entry_t                  line_out;
  win_tag_t                     window_tag_q;
  phi_margin_t                  window_margin_q;
  win_tag_t                     window_tag;
  phi_margin_t                  window_margin;
  logic                         line_close;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_q <= '0;
    end else begin
      line_q[0] <= '{pair: fe_bus.pair, first: fe_bus.first, last: fe_bus.last, clip: fe_bus.clip,
                     x: fe_bus.x, x_pow: fe_bus.x_pow};
      for (int i = 1; i < LINE_DELAY; i++) line_q[i] <= line_q[i-1];
    end
  end

  assign line_out      = line_q[LINE_DELAY-1];
  assign line_close    = line_out.pair && line_out.last;
  assign window_tag    = line_out.pair && line_out.first ? fe_bus.tag : window_tag_q;
  assign window_margin = line_out.pair && line_out.first ? fe_bus.phi_margin : window_margin_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_tag_q    <= '0;
      window_margin_q <= '0;
    end else if (line_out.pair && line_out.first) begin
      window_tag_q    <= fe_bus.tag;
      window_margin_q <= fe_bus.phi_margin;
    end
  end

  // ---------------------------------------------------------------------------
  // Close report
  // ---------------------------------------------------------------------------
  property close_report_p;
    win_tag_t tag;
    (line_close,
    tag = window_tag
    ) |-> ##CLOSE_DELAY corr_close.valid && corr_close.tag == tag;
  endproperty

  a_close_report :
  assert property (close_report_p);

  a_close_timing :
  assert property (corr_close.valid |-> $past(line_close, CLOSE_DELAY));

  a_overrun :
  assert property (corr_close.valid |-> corr_close.overrun == $past(snap_held));

  // ---------------------------------------------------------------------------
  // Snapshot hold and release
  // ---------------------------------------------------------------------------
  assert property (snap_capture |-> corr_snap_valid && corr_snap.tag == corr_close.tag);

  assert property (corr_close.valid && corr_close.overrun |-> corr_snap_valid && $stable(
      corr_snap
  ));

  assert property (!snap_capture |-> $stable(corr_snap));

  assert property (snap_held |=> corr_snap_valid);

  assert property (solver_corr_release |=> corr_snap_valid == snap_capture);

  assert property ($rose(corr_snap_valid) |-> snap_capture);

  // ---------------------------------------------------------------------------
  // Busy
  // ---------------------------------------------------------------------------
  // Busy from the cycle after a last pair on fe_bus until the cycle before
  // its close, and while a snapshot is held
  int  busy_left;
  bit  busy_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) busy_left <= 0;
    else if (bus_close) busy_left <= BUSY_CYCLES;
    else if (busy_left != 0) busy_left <= busy_left - 1;
  end

  assign busy_expected = corr_snap_valid || busy_left != 0;

  a_busy_set :
  assert property (busy_expected |-> corr_seq_busy);

  a_busy_clear :
  assert property (!busy_expected |-> !corr_seq_busy);

  // ---------------------------------------------------------------------------
  // Regressor
  // ---------------------------------------------------------------------------
  // Before the scale 2^p, every 10-bit x gives phi within 16 bits.
  longint phi_re_scaled;
  longint phi_im_scaled;
  longint phi_re_expected;
  longint phi_im_expected;

  assign phi_re_scaled = ((longint'(cube_re) <<< cube_phi_shift) + 4096) >>> PHI_SHIFT;
  assign phi_im_scaled = ((longint'(cube_im) <<< cube_phi_shift) + 4096) >>> PHI_SHIFT;
  assign phi_re_expected = phi_re_scaled > PHI_MAX ? PHI_MAX
                         : phi_re_scaled < PHI_MIN ? PHI_MIN : phi_re_scaled;
  assign phi_im_expected = phi_im_scaled > PHI_MAX ? PHI_MAX
                         : phi_im_scaled < PHI_MIN ? PHI_MIN : phi_im_scaled;

  assert property (cube_valid |=> longint'(phi_re) == $past(phi_re_expected));
  assert property (cube_valid |=> longint'(phi_im) == $past(phi_im_expected));

  assert property (cube_valid |-> phi_re_full <= PHI_LIMIT_HIGH && phi_re_full >= PHI_LIMIT_LOW);
  assert property (cube_valid |-> phi_im_full <= PHI_LIMIT_HIGH && phi_im_full >= PHI_LIMIT_LOW);

  // Every pair of a window, its scale block included, is scaled with the
  // window's own p
  a_cube_scale :
  assert property (cube_valid && $past(line_out.pair, 2)
                   |-> cube_phi_shift == $past(window_tag.phi_shift, 2));

  // ---------------------------------------------------------------------------
  // Saturation flag
  // ---------------------------------------------------------------------------
  // Recomputed from the delayed pairs, so the flag of every close is checked
  // end to end.
  longint line_cube_re;
  longint line_cube_im;
  longint line_phi_re;
  longint line_phi_im;
  logic   line_sat;
  logic   window_sat_model;
  logic   window_sat_now;

  assign line_cube_re = longint'(line_out.x.re) * longint'(line_out.x_pow);
  assign line_cube_im = longint'(line_out.x.im) * longint'(line_out.x_pow);
  assign line_phi_re = ((line_cube_re <<< window_tag.phi_shift) + 4096) >>> PHI_SHIFT;
  assign line_phi_im = ((line_cube_im <<< window_tag.phi_shift) + 4096) >>> PHI_SHIFT;
  assign line_sat = !line_out.clip && (line_phi_re > PHI_MAX || line_phi_re < PHI_MIN
                                       || line_phi_im > PHI_MAX || line_phi_im < PHI_MIN);
  assign window_sat_now = line_out.first ? line_sat : (window_sat_model || line_sat);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_sat_model <= 1'b0;
    end else if (line_out.pair) begin
      window_sat_model <= window_sat_now;
    end
  end

  property phi_sat_report_p;
    logic sat;
    (line_close,
    sat = window_sat_now
    ) |-> ##CLOSE_DELAY corr_close.valid && corr_close.phi_sat == sat;
  endproperty

  a_phi_sat_report :
  assert property (phi_sat_report_p);

  a_phi_sat_unscaled :
  assert property (line_out.pair && window_tag.phi_shift == '0 |-> !line_sat);

  // ---------------------------------------------------------------------------
  // Scale flag
  // ---------------------------------------------------------------------------
  // Peak |phi|^2 of the unclipped pairs against 2^(18 + 2 m), from the
  // saturated phi
  longint line_phi_re_sat;
  longint line_phi_im_sat;
  logic   line_loud;
  logic   window_loud_model;
  logic   window_loud_now;

  assign line_phi_re_sat = line_phi_re > PHI_MAX ? PHI_MAX : line_phi_re < PHI_MIN ? PHI_MIN : line_phi_re;
  assign line_phi_im_sat = line_phi_im > PHI_MAX ? PHI_MAX : line_phi_im < PHI_MIN ? PHI_MIN : line_phi_im;
  assign line_loud = !line_out.clip
      && (line_phi_re_sat * line_phi_re_sat + line_phi_im_sat * line_phi_im_sat
          >= (longint'(1) << (18 + 2 * int'(window_margin))));
  assign window_loud_now = line_out.first ? line_loud : (window_loud_model || line_loud);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_loud_model <= 1'b0;
    end else if (line_out.pair) begin
      window_loud_model <= window_loud_now;
    end
  end

  property phi_low_report_p;
    logic low;
    (line_close,
    low = !window_loud_now && window_tag.phi_shift != 4'd15
    ) |-> ##CLOSE_DELAY corr_close.valid && corr_close.phi_low == low;
  endproperty

  a_phi_low_report :
  assert property (phi_low_report_p);

  assert property (corr_close.valid |-> !(corr_close.phi_low && corr_close.phi_sat));

  // ---------------------------------------------------------------------------
  // Known outputs
  // ---------------------------------------------------------------------------
  assert property (!$isunknown(corr_close.valid));
  assert property (!$isunknown(corr_snap_valid));
  assert property (!$isunknown(corr_seq_busy));
  assert property (corr_snap_valid |-> !$isunknown(corr_snap));

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cover property (corr_close.valid && corr_close.overrun);
  cover property (corr_close.valid && solver_corr_release);
  cover property (fe_bus.pair && fe_bus.first && fe_bus.clip);
  cover property (corr_close.valid && corr_close.phi_sat);
  cover property (line_out.pair && line_out.first && window_tag.phi_shift != '0);
  cover property (corr_close.valid && corr_close.phi_low);
  cover property (line_close && window_margin != '0 && !window_loud_now);
  cover property (corr_close.valid && corr_close.tag.phi_shift == 4'd15 && !corr_close.phi_sat);

endmodule

bind nsd_corr nsd_corr_sva #(
    .LOG2N_LOW(LOG2N_LOW)
) u_corr_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .fe_bus             (fe_bus),
    .corr_close         (corr_close),
    .corr_snap_valid    (corr_snap_valid),
    .corr_snap          (corr_snap),
    .solver_corr_release(solver_corr_release),
    .corr_seq_busy      (corr_seq_busy),
    .cube_valid         (valid_s[1]),
    .cube_re            (cube_re_s2),
    .cube_im            (cube_im_s2),
    .cube_phi_shift     (tag_s[1].phi_shift),
    .phi_re             (phi_re_s3),
    .phi_im             (phi_im_s3)
);
