// =============================================================================
// nsd_corr.sv
// Correlation engine, nine accumulators and window snapshot
// =============================================================================

module nsd_corr
  import nsd_pkg::*;
#(
    parameter int LOG2N_LOW = LOG2N_MIN
) (
    input logic clk,
    input logic rst_n,

    // Rail hits, aborts and the bus powers are not used, and the tag and
    // margin are read only once per window.
    /* verilator lint_off UNUSEDSIGNAL */
    input sample_bus_t fe_bus,
    /* verilator lint_on UNUSEDSIGNAL */

    output corr_close_t corr_close,
    output logic        corr_snap_valid,
    output snapshot_t   corr_snap,
    input  logic        solver_corr_release,
    output logic        corr_seq_busy
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int CUBE_W = ADC_W + POW_W + 1;
  localparam int PHI_SHIFT = 13;
  localparam int PHI_SHIFT_MAX = (1 << PHI_SHIFT_W) - 1;
  localparam int SCALED_W = CUBE_W + PHI_SHIFT_MAX;
  localparam int PHI_FULL_W = SCALED_W - PHI_SHIFT;
  localparam int XY_W = 2 * ADC_W;
  localparam int C1_W = XY_W + 1;
  localparam int XPHI_W = ADC_W + PHI_W;
  localparam int B_W = XPHI_W + 1;
  localparam int C_W = 2 * PHI_W;
  localparam int STAGES = 5;
  localparam int LINE_DEPTH = 1 << phi_block_log2(LOG2N_LOW);

  typedef struct packed {
    logic pair;
    logic first;
    logic last;
    logic clip;
  } line_flags_t;

  typedef struct packed {
    cplx_sample_t x;
    cplx_sample_t y;
  } line_data_t;

  typedef struct packed {
    logic [ACC_W-1:0]        a;
    logic signed [ACC_W-1:0] b_re;
    logic signed [ACC_W-1:0] b_im;
    logic [ACC_W-1:0]        c;
    logic signed [ACC_W-1:0] c1_re;
    logic signed [ACC_W-1:0] c1_im;
    logic signed [ACC_W-1:0] c2_re;
    logic signed [ACC_W-1:0] c2_im;
    logic [ACC_W-1:0]        py;
  } sums_t;

  localparam logic signed [ACC_W-1:0] ACC_ZERO = '0;

  localparam logic signed [SCALED_W-1:0] PHI_HALF = SCALED_W'(1) <<< (PHI_SHIFT - 1);
  localparam logic signed [PHI_FULL_W-1:0] PHI_HIGH = PHI_FULL_W'((1 << (PHI_W - 1)) - 1);
  localparam logic signed [PHI_FULL_W-1:0] PHI_LOW = -PHI_FULL_W'(1 << (PHI_W - 1));
  localparam logic [PHI_SHIFT_W-1:0] PHI_SHIFT_TOP = '1;

  // A peak |phi| below 2^(9 + m) lies more than the headroom plus one step
  // below the front end's prediction of 2^(12 + m) to 2^(13 + m).
  localparam logic [2*PHI_W-1:0] PHI_LOUD = 1 << 18;
  localparam logic [2*PHI_W-1:0] PHI_LOUD_MARGIN_1 = 1 << 20;
  localparam logic [2*PHI_W-1:0] PHI_LOUD_MARGIN_2 = 1 << 22;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  line_flags_t                   line_flags       [LINE_DEPTH];
  line_data_t                    line_data        [LINE_DEPTH];
  line_flags_t                   line_flags_out;
  line_data_t                    line_data_out;
  logic signed  [      XY_W-1:0] x_re_sq_line;
  logic signed  [      XY_W-1:0] x_im_sq_line;
  logic signed  [      XY_W-1:0] y_re_sq_line;
  logic signed  [      XY_W-1:0] y_im_sq_line;
  logic         [     POW_W-1:0] x_pow_line;
  logic         [     POW_W-1:0] y_pow_line;

  logic                          valid_s          [STAGES];
  logic                          first_s          [STAGES];
  logic                          last_s           [STAGES];
  logic                          clip_s           [STAGES];
  win_tag_t                      tag_s            [STAGES];
  phi_margin_t                   margin_s         [STAGES];

  cplx_sample_t                  x_s1;
  cplx_sample_t                  y_s1;
  logic         [     POW_W-1:0] x_pow_s1;
  logic         [     POW_W-1:0] y_pow_s1;

  cplx_sample_t                  x_s2;
  cplx_sample_t                  y_s2;
  logic         [     POW_W-1:0] x_pow_s2;
  logic         [     POW_W-1:0] y_pow_s2;
  logic signed  [    CUBE_W-1:0] cube_re_s2;
  logic signed  [    CUBE_W-1:0] cube_im_s2;
  logic signed  [      XY_W-1:0] xy_rr_s2;
  logic signed  [      XY_W-1:0] xy_ii_s2;
  logic signed  [      XY_W-1:0] xy_ri_s2;
  logic signed  [      XY_W-1:0] xy_ir_s2;

  cplx_sample_t                  x_s3;
  cplx_sample_t                  y_s3;
  logic         [     POW_W-1:0] x_pow_s3;
  logic         [     POW_W-1:0] y_pow_s3;
  logic signed  [  SCALED_W-1:0] cube_re_scaled;
  logic signed  [  SCALED_W-1:0] cube_im_scaled;
  logic signed  [PHI_FULL_W-1:0] phi_re_full;
  logic signed  [PHI_FULL_W-1:0] phi_im_full;
  logic                          phi_re_sat;
  logic                          phi_im_sat;
  logic signed  [     PHI_W-1:0] phi_re_sat_value;
  logic signed  [     PHI_W-1:0] phi_im_sat_value;
  logic signed  [     PHI_W-1:0] phi_re_s3;
  logic signed  [     PHI_W-1:0] phi_im_s3;
  logic                          sat_s3;
  logic                          sat_s4;
  logic                          sat_s5;
  logic                          window_sat;
  logic                          window_sat_next;
  logic         [       C_W-1:0] phi_power_s4;
  logic         [       C_W-1:0] loud_limit_s4;
  logic                          loud_s5;
  logic                          window_loud;
  logic                          window_loud_next;
  logic signed  [      C1_W-1:0] c1_re_s3;
  logic signed  [      C1_W-1:0] c1_im_s3;

  logic         [     POW_W-1:0] x_pow_s4;
  logic         [     POW_W-1:0] y_pow_s4;
  logic signed  [      C1_W-1:0] c1_re_s4;
  logic signed  [      C1_W-1:0] c1_im_s4;
  logic signed  [    XPHI_W-1:0] xphi_rr_s4;
  logic signed  [    XPHI_W-1:0] xphi_ii_s4;
  logic signed  [    XPHI_W-1:0] xphi_ri_s4;
  logic signed  [    XPHI_W-1:0] xphi_ir_s4;
  logic signed  [       C_W-1:0] phi_sq_re_s4;
  logic signed  [       C_W-1:0] phi_sq_im_s4;
  logic signed  [    XPHI_W-1:0] phiy_rr_s4;
  logic signed  [    XPHI_W-1:0] phiy_ii_s4;
  logic signed  [    XPHI_W-1:0] phiy_ri_s4;
  logic signed  [    XPHI_W-1:0] phiy_ir_s4;

  logic         [     POW_W-1:0] a_term_s5;
  logic         [     POW_W-1:0] py_term_s5;
  logic signed  [      C1_W-1:0] c1_re_term_s5;
  logic signed  [      C1_W-1:0] c1_im_term_s5;
  logic signed  [       B_W-1:0] b_re_term_s5;
  logic signed  [       B_W-1:0] b_im_term_s5;
  logic         [       C_W-1:0] c_term_s5;
  logic signed  [       B_W-1:0] c2_re_term_s5;
  logic signed  [       B_W-1:0] c2_im_term_s5;

  sums_t                         sums;
  sums_t                         sums_next;
  logic                          close_s5;
  logic                          overrun_s5;
  logic                          close_busy;

  // ---------------------------------------------------------------------------
  // Delay line
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < LINE_DEPTH; entry++) begin
        line_flags[entry] <= '0;
      end
    end else begin
      line_flags[0] <= '{pair: fe_bus.pair, first: fe_bus.first, last: fe_bus.last, clip: fe_bus.clip};
      for (int entry = 1; entry < LINE_DEPTH; entry++) begin
        line_flags[entry] <= line_flags[entry-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    line_data[0] <= '{x: fe_bus.x, y: fe_bus.y};
    for (int entry = 1; entry < LINE_DEPTH; entry++) begin
      line_data[entry] <= line_data[entry-1];
    end
  end

  assign line_flags_out = line_flags[LINE_DEPTH-1];
  assign line_data_out  = line_data[LINE_DEPTH-1];

  // Powers of the delayed pair
  assign x_re_sq_line = line_data_out.x.re * line_data_out.x.re;
  assign x_im_sq_line = line_data_out.x.im * line_data_out.x.im;
  assign y_re_sq_line = line_data_out.y.re * line_data_out.y.re;
  assign y_im_sq_line = line_data_out.y.im * line_data_out.y.im;
  assign x_pow_line   = $unsigned(x_re_sq_line) + $unsigned(x_im_sq_line);
  assign y_pow_line   = $unsigned(y_re_sq_line) + $unsigned(y_im_sq_line);

  // ---------------------------------------------------------------------------
  // Pair flags
  // ---------------------------------------------------------------------------
  // A clipped pair travels with zero terms, so it still loads the sums when it
  // is the first pair of a window.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        valid_s[stage]  <= 1'b0;
        first_s[stage]  <= 1'b0;
        last_s[stage]   <= 1'b0;
        clip_s[stage]   <= 1'b0;
        tag_s[stage]    <= '0;
        margin_s[stage] <= '0;
      end
    end else begin
      valid_s[0] <= line_flags_out.pair;
      if (line_flags_out.pair) begin
        first_s[0] <= line_flags_out.first;
        last_s[0]  <= line_flags_out.last;
        clip_s[0]  <= line_flags_out.clip;
      end
      // The window's p and m reach the bus only from the slot after its scale
      // block, which is on the bus when the line presents the first pair. The
      // tag and margin are taken from the bus then and kept for the window.
      if (line_flags_out.pair && line_flags_out.first) begin
        tag_s[0]    <= fe_bus.tag;
        margin_s[0] <= fe_bus.phi_margin;
      end
      for (int stage = 1; stage < STAGES; stage++) begin
        valid_s[stage] <= valid_s[stage-1];
        if (valid_s[stage-1]) begin
          first_s[stage]  <= first_s[stage-1];
          last_s[stage]   <= last_s[stage-1];
          clip_s[stage]   <= clip_s[stage-1];
          tag_s[stage]    <= tag_s[stage-1];
          margin_s[stage] <= margin_s[stage-1];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: input register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (line_flags_out.pair) begin
      x_s1     <= line_data_out.x;
      y_s1     <= line_data_out.y;
      x_pow_s1 <= x_pow_line;
      y_pow_s1 <= y_pow_line;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: x |x|^2 and the c1 products
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (valid_s[0]) begin
      x_s2       <= x_s1;
      y_s2       <= y_s1;
      x_pow_s2   <= x_pow_s1;
      y_pow_s2   <= y_pow_s1;
      cube_re_s2 <= CUBE_W'(x_s1.re) * CUBE_W'($signed({1'b0, x_pow_s1}));
      cube_im_s2 <= CUBE_W'(x_s1.im) * CUBE_W'($signed({1'b0, x_pow_s1}));
      xy_rr_s2   <= x_s1.re * y_s1.re;
      xy_ii_s2   <= x_s1.im * y_s1.im;
      xy_ri_s2   <= x_s1.re * y_s1.im;
      xy_ir_s2   <= x_s1.im * y_s1.re;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: phi and the c1 term
  // ---------------------------------------------------------------------------
  assign cube_re_scaled = SCALED_W'(cube_re_s2) <<< tag_s[1].phi_shift;
  assign cube_im_scaled = SCALED_W'(cube_im_s2) <<< tag_s[1].phi_shift;
  assign phi_re_full = PHI_FULL_W'((cube_re_scaled + PHI_HALF) >>> PHI_SHIFT);
  assign phi_im_full = PHI_FULL_W'((cube_im_scaled + PHI_HALF) >>> PHI_SHIFT);
  assign phi_re_sat = (phi_re_full > PHI_HIGH) || (phi_re_full < PHI_LOW);
  assign phi_im_sat = (phi_im_full > PHI_HIGH) || (phi_im_full < PHI_LOW);
  assign phi_re_sat_value = phi_re_full[PHI_FULL_W-1] ? PHI_W'(PHI_LOW) : PHI_W'(PHI_HIGH);
  assign phi_im_sat_value = phi_im_full[PHI_FULL_W-1] ? PHI_W'(PHI_LOW) : PHI_W'(PHI_HIGH);

  always_ff @(posedge clk) begin
    if (valid_s[1]) begin
      x_s3      <= x_s2;
      y_s3      <= y_s2;
      x_pow_s3  <= x_pow_s2;
      y_pow_s3  <= y_pow_s2;
      phi_re_s3 <= phi_re_sat ? phi_re_sat_value : PHI_W'(phi_re_full);
      phi_im_s3 <= phi_im_sat ? phi_im_sat_value : PHI_W'(phi_im_full);
      sat_s3    <= phi_re_sat || phi_im_sat;
      c1_re_s3  <= C1_W'(xy_rr_s2) + C1_W'(xy_ii_s2);
      c1_im_s3  <= C1_W'(xy_ri_s2) - C1_W'(xy_ir_s2);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: products with phi
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (valid_s[2]) begin
      sat_s4       <= sat_s3;
      x_pow_s4     <= x_pow_s3;
      y_pow_s4     <= y_pow_s3;
      c1_re_s4     <= c1_re_s3;
      c1_im_s4     <= c1_im_s3;
      xphi_rr_s4   <= XPHI_W'(x_s3.re) * XPHI_W'(phi_re_s3);
      xphi_ii_s4   <= XPHI_W'(x_s3.im) * XPHI_W'(phi_im_s3);
      xphi_ri_s4   <= XPHI_W'(x_s3.re) * XPHI_W'(phi_im_s3);
      xphi_ir_s4   <= XPHI_W'(x_s3.im) * XPHI_W'(phi_re_s3);
      phi_sq_re_s4 <= phi_re_s3 * phi_re_s3;
      phi_sq_im_s4 <= phi_im_s3 * phi_im_s3;
      phiy_rr_s4   <= XPHI_W'(phi_re_s3) * XPHI_W'(y_s3.re);
      phiy_ii_s4   <= XPHI_W'(phi_im_s3) * XPHI_W'(y_s3.im);
      phiy_ri_s4   <= XPHI_W'(phi_re_s3) * XPHI_W'(y_s3.im);
      phiy_ir_s4   <= XPHI_W'(phi_im_s3) * XPHI_W'(y_s3.re);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: per-pair terms
  // ---------------------------------------------------------------------------
  assign phi_power_s4 = $unsigned(phi_sq_re_s4 + phi_sq_im_s4);

  always_comb begin
    case (margin_s[3])
      2'd0:    loud_limit_s4 = PHI_LOUD;
      2'd1:    loud_limit_s4 = PHI_LOUD_MARGIN_1;
      default: loud_limit_s4 = PHI_LOUD_MARGIN_2;
    endcase
  end

  always_ff @(posedge clk) begin
    if (valid_s[3]) begin
      sat_s5  <= sat_s4 && !clip_s[3];
      loud_s5 <= !clip_s[3] && (phi_power_s4 >= loud_limit_s4);
      if (clip_s[3]) begin
        a_term_s5     <= '0;
        py_term_s5    <= '0;
        c1_re_term_s5 <= '0;
        c1_im_term_s5 <= '0;
        b_re_term_s5  <= '0;
        b_im_term_s5  <= '0;
        c_term_s5     <= '0;
        c2_re_term_s5 <= '0;
        c2_im_term_s5 <= '0;
      end else begin
        a_term_s5     <= x_pow_s4;
        py_term_s5    <= y_pow_s4;
        c1_re_term_s5 <= c1_re_s4;
        c1_im_term_s5 <= c1_im_s4;
        b_re_term_s5  <= B_W'(xphi_rr_s4) + B_W'(xphi_ii_s4);
        b_im_term_s5  <= B_W'(xphi_ri_s4) - B_W'(xphi_ir_s4);
        c_term_s5     <= phi_power_s4;
        c2_re_term_s5 <= B_W'(phiy_rr_s4) + B_W'(phiy_ii_s4);
        c2_im_term_s5 <= B_W'(phiy_ri_s4) - B_W'(phiy_ir_s4);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: accumulators
  // ---------------------------------------------------------------------------
  always_comb begin
    sums_next.a     = (first_s[4] ? '0 : sums.a) + ACC_W'(a_term_s5);
    sums_next.b_re  = (first_s[4] ? ACC_ZERO : sums.b_re) + ACC_W'(b_re_term_s5);
    sums_next.b_im  = (first_s[4] ? ACC_ZERO : sums.b_im) + ACC_W'(b_im_term_s5);
    sums_next.c     = (first_s[4] ? '0 : sums.c) + ACC_W'(c_term_s5);
    sums_next.c1_re = (first_s[4] ? ACC_ZERO : sums.c1_re) + ACC_W'(c1_re_term_s5);
    sums_next.c1_im = (first_s[4] ? ACC_ZERO : sums.c1_im) + ACC_W'(c1_im_term_s5);
    sums_next.c2_re = (first_s[4] ? ACC_ZERO : sums.c2_re) + ACC_W'(c2_re_term_s5);
    sums_next.c2_im = (first_s[4] ? ACC_ZERO : sums.c2_im) + ACC_W'(c2_im_term_s5);
    sums_next.py    = (first_s[4] ? '0 : sums.py) + ACC_W'(py_term_s5);
  end

  // Saturation is counted on unclipped pairs only.
  assign window_sat_next  = (!first_s[4] && window_sat) || sat_s5;
  assign window_loud_next = (!first_s[4] && window_loud) || loud_s5;

  always_ff @(posedge clk) begin
    if (valid_s[4]) begin
      sums        <= sums_next;
      window_sat  <= window_sat_next;
      window_loud <= window_loud_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Snapshot and close report
  // ---------------------------------------------------------------------------
  // A release in the close cycle frees the old snapshot in time for the new
  // one, so only a snapshot still held without release makes an overrun.
  assign close_s5   = valid_s[4] && last_s[4];
  assign overrun_s5 = corr_snap_valid && !solver_corr_release;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_close      <= '0;
      corr_snap_valid <= 1'b0;
      corr_snap       <= '0;
    end else begin
      corr_close.valid <= close_s5;
      if (close_s5) begin
        corr_close.overrun <= overrun_s5;
        corr_close.phi_sat <= window_sat_next;
        corr_close.phi_low <= !window_loud_next && (tag_s[4].phi_shift != PHI_SHIFT_TOP);
        corr_close.tag     <= tag_s[4];
      end

      if (close_s5 && !overrun_s5) begin
        corr_snap_valid <= 1'b1;
        corr_snap.tag   <= tag_s[4];
        corr_snap.a     <= sums_next.a;
        corr_snap.b_re  <= sums_next.b_re;
        corr_snap.b_im  <= sums_next.b_im;
        corr_snap.c     <= sums_next.c;
        corr_snap.c1_re <= sums_next.c1_re;
        corr_snap.c1_im <= sums_next.c1_im;
        corr_snap.c2_re <= sums_next.c2_re;
        corr_snap.c2_im <= sums_next.c2_im;
        corr_snap.py    <= sums_next.py;
      end else if (solver_corr_release) begin
        corr_snap_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Busy
  // ---------------------------------------------------------------------------
  always_comb begin
    close_busy = 1'b0;
    for (int entry = 0; entry < LINE_DEPTH; entry++) begin
      close_busy = close_busy || (line_flags[entry].pair && line_flags[entry].last);
    end
    for (int stage = 0; stage < STAGES; stage++) begin
      close_busy = close_busy || (valid_s[stage] && last_s[stage]);
    end
  end

  assign corr_seq_busy = corr_snap_valid || close_busy;

endmodule
