// =============================================================================
// nsd_obs_frontend.sv
// Pair capture, DC removal, guards and window framing
// =============================================================================

module nsd_obs_frontend
  import nsd_pkg::*;
#(
    parameter int LOG2N_LOW = LOG2N_MIN
) (
    input logic clk,
    input logic rst_n,
    // Every unit takes the whole configuration and reads only its own fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic    adc_valid,
    input sample_t ref_i,
    input sample_t ref_q,
    input sample_t obs_i,
    input sample_t obs_q,
    input logic    tx_en,

    input logic              seq_fe_win_en,
    input logic [ELEM_W-1:0] seq_fe_elem,
    input logic              seq_fe_blank_start,
    input logic              seq_fe_look_en,
    input logic              ctrl_fe_load,

    output sample_bus_t fe_bus,
    output tail_event_t fe_tail,
    output fe_status_t  fe_status,
    output logic        fe_seq_busy,
    output logic        fe_regs_open
);

  localparam int DELAY_DEPTH = 64;
  localparam int PRODUCT_W = 2 * ADC_W;

  typedef struct packed {
    logic              tx_en;
    logic              win_en;
    logic              look_en;
    logic [ELEM_W-1:0] elem;
    logic              settle;
  } align_ctrl_t;

  // ---------------------------------------------------------------------------
  // Capture
  // ---------------------------------------------------------------------------
  sample_t                       raw_s0      [RAILS];
  logic                          valid_s0;
  align_ctrl_t                   ctrl_port;
  align_ctrl_t [DELAY_DEPTH-1:0] ctrl_line;
  align_ctrl_t                   ctrl_tap_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_s0 <= '{default: '0};
    end else if (adc_valid) begin
      raw_s0[RAIL_REF_I] <= ref_i;
      raw_s0[RAIL_REF_Q] <= ref_q;
      raw_s0[RAIL_OBS_I] <= obs_i;
      raw_s0[RAIL_OBS_Q] <= obs_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
    end else begin
      valid_s0 <= adc_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Control delay line
  // ---------------------------------------------------------------------------
  assign ctrl_port.tx_en   = tx_en;
  assign ctrl_port.win_en  = seq_fe_win_en;
  assign ctrl_port.look_en = seq_fe_look_en;
  assign ctrl_port.elem    = seq_fe_elem;
  assign ctrl_port.settle  = seq_fe_blank_start || ctrl_fe_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_line <= '0;
    end else begin
      ctrl_line[DELAY_DEPTH-1:1] <= ctrl_line[DELAY_DEPTH-2:0];
      ctrl_line[0]               <= ctrl_port;
    end
  end

  // A new tx_delay is taken only while no window enable sits in the line.
  // Otherwise a longer delay would reach back to a window enable from before
  // HOLD and open a window there.
  logic [5:0] delay_used;
  logic [5:0] delay_held_q;
  logic       line_win_clear;

  always_comb begin
    line_win_clear = 1'b1;
    for (int tap = 0; tap < DELAY_DEPTH; tap++) begin
      line_win_clear = line_win_clear && !ctrl_line[tap].win_en;
    end
  end

  assign delay_used = line_win_clear ? cfg.tx_delay : delay_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_held_q <= '0;
    end else if (line_win_clear) begin
      delay_held_q <= cfg.tx_delay;
    end
  end

  assign ctrl_tap_s0 = ctrl_line[delay_used];

  // ---------------------------------------------------------------------------
  // Aligned slot
  // ---------------------------------------------------------------------------
  sample_t     raw_s1   [RAILS];
  logic        valid_s1;
  align_ctrl_t ctrl_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_s1   <= '{default: '0};
      valid_s1 <= 1'b0;
      ctrl_s1  <= '0;
    end else begin
      raw_s1   <= raw_s0;
      valid_s1 <= valid_s0;
      ctrl_s1  <= ctrl_tap_s0;
    end
  end

  // ---------------------------------------------------------------------------
  // DC removal and rail test
  // ---------------------------------------------------------------------------
  logic    [RAILS-1:0] raw_hit_s1;
  logic    [RAILS-1:0] sat_s1;
  sample_t             corr_s1      [RAILS];
  sample_t             dc_est       [RAILS];
  logic                blanked_s1;
  logic                dc_update_s1;

  assign dc_update_s1 = valid_s1 && cfg.dc_en && !blanked_s1 && !(|raw_hit_s1);

  for (genvar rail = 0; rail < RAILS; rail++) begin : g_rail
    nsd_fe_dc_rail u_dc_rail (
        .clk        (clk),
        .rst_n      (rst_n),
        .dc_shift   (cfg.dc_shift),
        .rail_margin(cfg.rail_margin),
        .raw_s1     (raw_s1[rail]),
        .update_s1  (dc_update_s1),
        .raw_hit_s1 (raw_hit_s1[rail]),
        .sat_s1     (sat_s1[rail]),
        .corr_s1    (corr_s1[rail]),
        .dc_est     (dc_est[rail])
    );
  end

  // ---------------------------------------------------------------------------
  // Framer
  // ---------------------------------------------------------------------------
  logic                    in_service_s1;
  logic                    service_s1;
  logic                    pair_s1;
  logic                    first_s1;
  logic                    last_s1;
  logic                    abort_s1;
  cause_e                  abort_cause_s1;
  win_tag_t                tag_s1;
  tail_event_t             tail_s1;
  logic                    window_open;
  logic                    tail_pending;
  logic        [SEQ_W-1:0] next_seq;

  nsd_fe_framer #(
      .LOG2N_LOW(LOG2N_LOW)
  ) u_framer (
      .clk           (clk),
      .rst_n         (rst_n),
      .guard_on      (cfg.guard_on),
      .guard_off     (cfg.guard_off),
      .settle_cycles (cfg.settle_cycles),
      .win_log2      (cfg.win_log2),
      .valid_s1      (valid_s1),
      .tx_en_s1      (ctrl_s1.tx_en),
      .win_en_s1     (ctrl_s1.win_en),
      .elem_s1       (ctrl_s1.elem),
      .settle_s1     (ctrl_s1.settle),
      .blanked_s1    (blanked_s1),
      .service_s1    (in_service_s1),
      .pair_s1       (pair_s1),
      .first_s1      (first_s1),
      .last_s1       (last_s1),
      .abort_s1      (abort_s1),
      .abort_cause_s1(abort_cause_s1),
      .tag_s1        (tag_s1),
      .tail_s1       (tail_s1),
      .window_open   (window_open),
      .tail_pending  (tail_pending),
      .next_seq      (next_seq)
  );

  // Window pairs are always service slots, and a halt in a switch drain is one.
  assign service_s1 = in_service_s1 && (ctrl_s1.look_en || ctrl_s1.win_en);

  // ---------------------------------------------------------------------------
  // Corrected slot
  // ---------------------------------------------------------------------------
  // The sample path never stalls, so the stages below load every cycle.
  sample_bus_t bus_s2;
  tail_event_t tail_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_s2  <= '0;
      tail_s2 <= '0;
    end else begin
      bus_s2             <= '0;
      bus_s2.service     <= service_s1;
      bus_s2.pair        <= pair_s1;
      bus_s2.first       <= first_s1;
      bus_s2.last        <= last_s1;
      bus_s2.abort       <= abort_s1;
      bus_s2.abort_cause <= abort_cause_s1;
      bus_s2.tag         <= tag_s1;
      if (service_s1) begin
        bus_s2.clip     <= |(raw_hit_s1 | sat_s1);
        bus_s2.rail_hit <= raw_hit_s1 | sat_s1;
        bus_s2.x.re     <= corr_s1[RAIL_REF_I];
        bus_s2.x.im     <= corr_s1[RAIL_REF_Q];
        bus_s2.y.re     <= corr_s1[RAIL_OBS_I];
        bus_s2.y.im     <= corr_s1[RAIL_OBS_Q];
      end
      tail_s2 <= tail_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // Squares
  // ---------------------------------------------------------------------------
  sample_bus_t                 bus_s3;
  tail_event_t                 tail_s3;
  logic signed [PRODUCT_W-1:0] x_re_sq_s2;
  logic signed [PRODUCT_W-1:0] x_im_sq_s2;
  logic signed [PRODUCT_W-1:0] y_re_sq_s2;
  logic signed [PRODUCT_W-1:0] y_im_sq_s2;
  logic        [    POW_W-1:0] x_re_sq_s3;
  logic        [    POW_W-1:0] x_im_sq_s3;
  logic        [    POW_W-1:0] y_re_sq_s3;
  logic        [    POW_W-1:0] y_im_sq_s3;
  logic        [    POW_W-1:0] x_pow_s3;
  logic        [    POW_W-1:0] y_pow_s3;

  assign x_re_sq_s2 = bus_s2.x.re * bus_s2.x.re;
  assign x_im_sq_s2 = bus_s2.x.im * bus_s2.x.im;
  assign y_re_sq_s2 = bus_s2.y.re * bus_s2.y.re;
  assign y_im_sq_s2 = bus_s2.y.im * bus_s2.y.im;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_s3     <= '0;
      tail_s3    <= '0;
      x_re_sq_s3 <= '0;
      x_im_sq_s3 <= '0;
      y_re_sq_s3 <= '0;
      y_im_sq_s3 <= '0;
    end else begin
      bus_s3     <= bus_s2;
      tail_s3    <= tail_s2;
      x_re_sq_s3 <= $unsigned(x_re_sq_s2);
      x_im_sq_s3 <= $unsigned(x_im_sq_s2);
      y_re_sq_s3 <= $unsigned(y_re_sq_s2);
      y_im_sq_s3 <= $unsigned(y_im_sq_s2);
    end
  end

  // ---------------------------------------------------------------------------
  // Power sums and phi scale
  // ---------------------------------------------------------------------------
  logic [ PHI_SHIFT_W-1:0]                  bus_phi_shift_s3;
  logic [PHI_MARGIN_W-1:0]                  bus_phi_margin_s3;
  logic [ PHI_SHIFT_W-1:0]                  tail_phi_shift_s3;
  logic [MAX_ELEMENTS-1:0][PHI_SHIFT_W-1:0] elem_phi_shift;

  assign x_pow_s3 = x_re_sq_s3 + x_im_sq_s3;
  assign y_pow_s3 = y_re_sq_s3 + y_im_sq_s3;

  nsd_fe_phi_scale #(
      .LOG2N_LOW(LOG2N_LOW)
  ) u_phi_scale (
      .clk           (clk),
      .rst_n         (rst_n),
      .bus_s3        (bus_s3),
      .tail_s3       (tail_s3),
      .x_pow_s3      (x_pow_s3),
      .bus_phi_shift (bus_phi_shift_s3),
      .bus_phi_margin(bus_phi_margin_s3),
      .tail_phi_shift(tail_phi_shift_s3),
      .elem_phi_shift(elem_phi_shift)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_bus  <= '0;
      fe_tail <= '0;
    end else begin
      fe_bus                <= bus_s3;
      fe_bus.x_pow          <= x_pow_s3;
      fe_bus.y_pow          <= y_pow_s3;
      fe_bus.tag.phi_shift  <= bus_phi_shift_s3;
      fe_bus.phi_margin     <= bus_phi_margin_s3;
      fe_tail               <= tail_s3;
      fe_tail.tag.phi_shift <= tail_phi_shift_s3;
    end
  end

  assign fe_regs_open = fe_bus.first;

  // ---------------------------------------------------------------------------
  // Status and busy
  // ---------------------------------------------------------------------------
  logic win_en_queued;

  assign fe_status.dc_est_ref_i = dc_est[RAIL_REF_I];
  assign fe_status.dc_est_ref_q = dc_est[RAIL_REF_Q];
  assign fe_status.dc_est_obs_i = dc_est[RAIL_OBS_I];
  assign fe_status.dc_est_obs_q = dc_est[RAIL_OBS_Q];
  assign fe_status.window_open  = window_open;
  assign fe_status.tail_pending = tail_pending;
  assign fe_status.next_seq     = next_seq;
  assign fe_status.phi_shift    = elem_phi_shift;

  // Only the entries up to the tap can still reach the framer.
  always_comb begin
    win_en_queued = ctrl_s1.win_en;
    for (int entry = 0; entry < DELAY_DEPTH; entry++) begin
      if (entry <= int'(delay_used)) win_en_queued = win_en_queued || ctrl_line[entry].win_en;
    end
  end

  assign fe_seq_busy = win_en_queued || window_open || tail_pending
                       || bus_s2.pair || bus_s2.abort || tail_s2.valid
                       || bus_s3.pair || bus_s3.abort || tail_s3.valid
                       || fe_bus.pair || fe_bus.abort || fe_tail.valid;

endmodule
