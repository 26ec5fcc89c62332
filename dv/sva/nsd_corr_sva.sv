// =============================================================================
// nsd_corr_sva.sv
// Bound assertions of the correlation engine
// =============================================================================

module nsd_corr_sva
  import nsd_pkg::*;
(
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

  localparam int CLOSE_DELAY = 6;
  localparam int CUBE_W = ADC_W + POW_W + 1;
  localparam int PHI_SHIFT = 13;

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
  // Close report
  // ---------------------------------------------------------------------------
  property close_report_p;
    win_tag_t tag;
    (bus_close,
    tag = fe_bus.tag
    ) |-> ##CLOSE_DELAY corr_close.valid && corr_close.tag == tag;
  endproperty

  assert property (close_report_p);

  assert property (corr_close.valid |-> $past(bus_close, CLOSE_DELAY));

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

  assert property (corr_snap_valid |-> corr_seq_busy);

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

  // ---------------------------------------------------------------------------
  // Saturation flag
  // ---------------------------------------------------------------------------
  // Recomputed from fe_bus, so the flag of every close is checked end to end.
  longint bus_cube_re;
  longint bus_cube_im;
  longint bus_phi_re;
  longint bus_phi_im;
  logic   bus_sat;
  logic   window_sat_model;
  logic   window_sat_now;

  assign bus_cube_re = longint'(fe_bus.x.re) * longint'(fe_bus.x_pow);
  assign bus_cube_im = longint'(fe_bus.x.im) * longint'(fe_bus.x_pow);
  assign bus_phi_re = ((bus_cube_re <<< fe_bus.tag.phi_shift) + 4096) >>> PHI_SHIFT;
  assign bus_phi_im = ((bus_cube_im <<< fe_bus.tag.phi_shift) + 4096) >>> PHI_SHIFT;
  assign bus_sat = !fe_bus.clip && (bus_phi_re > PHI_MAX || bus_phi_re < PHI_MIN
                                    || bus_phi_im > PHI_MAX || bus_phi_im < PHI_MIN);
  assign window_sat_now = fe_bus.first ? bus_sat : (window_sat_model || bus_sat);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_sat_model <= 1'b0;
    end else if (fe_bus.pair) begin
      window_sat_model <= window_sat_now;
    end
  end

  property phi_sat_report_p;
    logic sat;
    (bus_close,
    sat = window_sat_now
    ) |-> ##CLOSE_DELAY corr_close.valid && corr_close.phi_sat == sat;
  endproperty

  assert property (phi_sat_report_p);

  assert property (fe_bus.pair && fe_bus.tag.phi_shift == '0 |-> !bus_sat);

  // ---------------------------------------------------------------------------
  // Scale flag
  // ---------------------------------------------------------------------------
  // Peak |phi|^2 of the unclipped pairs against 2^(18 + 2 m), from the
  // saturated phi
  longint bus_phi_re_sat;
  longint bus_phi_im_sat;
  logic   bus_loud;
  logic   window_loud_model;
  logic   window_loud_now;

  assign bus_phi_re_sat = bus_phi_re > PHI_MAX ? PHI_MAX : bus_phi_re < PHI_MIN ? PHI_MIN : bus_phi_re;
  assign bus_phi_im_sat = bus_phi_im > PHI_MAX ? PHI_MAX : bus_phi_im < PHI_MIN ? PHI_MIN : bus_phi_im;
  assign bus_loud = !fe_bus.clip
      && (bus_phi_re_sat * bus_phi_re_sat + bus_phi_im_sat * bus_phi_im_sat
          >= (longint'(1) << (18 + 2 * int'(fe_bus.phi_margin))));
  assign window_loud_now = fe_bus.first ? bus_loud : (window_loud_model || bus_loud);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_loud_model <= 1'b0;
    end else if (fe_bus.pair) begin
      window_loud_model <= window_loud_now;
    end
  end

  property phi_low_report_p;
    logic low;
    (bus_close,
    low = !window_loud_now && fe_bus.tag.phi_shift != 4'd15
    ) |-> ##CLOSE_DELAY corr_close.valid && corr_close.phi_low == low;
  endproperty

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
  cover property (fe_bus.pair && fe_bus.tag.phi_shift != '0);
  cover property (corr_close.valid && corr_close.phi_low);
  cover property (bus_close && fe_bus.phi_margin != '0 && !window_loud_now);
  cover property (corr_close.valid && corr_close.tag.phi_shift == 4'd15 && !corr_close.phi_sat);

endmodule

bind nsd_corr nsd_corr_sva u_corr_sva (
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
