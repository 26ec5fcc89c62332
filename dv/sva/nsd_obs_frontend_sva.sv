// =============================================================================
// nsd_obs_frontend_sva.sv
// Bound assertions on the front end outputs
// =============================================================================

module nsd_obs_frontend_sva
  import nsd_pkg::*;
#(
    parameter int LOG2N_LOW = LOG2N_MIN
) (
    input logic clk,
    input logic rst_n,
    input logic [5:0] tx_delay,

    input logic              adc_valid,
    input logic              tx_en,
    input logic              seq_fe_win_en,
    input logic              seq_fe_look_en,
    input logic [ELEM_W-1:0] seq_fe_elem,

    input sample_bus_t fe_bus,
    input tail_event_t fe_tail,
    input logic        fe_window_open,
    input logic        fe_tail_pending,
    input logic        fe_seq_busy,
    input logic        fe_regs_open,

    input logic [MAX_ELEMENTS-1:0][PHI_SHIFT_W-1:0] fe_phi_shift
);

  localparam int LATENCY = 5;
  localparam int DELAY_W = $bits(tx_delay);
  localparam int HISTORY = 64 + LATENCY + 1;
  localparam int BUSY_DRAIN = LATENCY + 1;

  localparam logic [LOG2N_W-1:0] LOG2N_FLOOR = LOG2N_W'(LOG2N_LOW);
  localparam logic [LOG2N_W-1:0] LOG2N_CEIL = LOG2N_W'(LOG2N_MAX);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Port history
  // ---------------------------------------------------------------------------
  // Entry i holds the port value of i + 1 cycles ago. The pair now on fe_bus
  // took its control LATENCY - 1 cycles ago, with the delay in use then, so
  // that delay is kept as well. It can change while the last pairs of a burst
  // are still in the pipeline.
  logic [HISTORY-1:0]              valid_history;
  logic [HISTORY-1:0]              tx_history;
  logic [HISTORY-1:0]              win_history;
  logic [HISTORY-1:0]              look_history;
  logic [HISTORY-1:0][ ELEM_W-1:0] elem_history;
  logic [LATENCY-2:0][DELAY_W-1:0] delay_history;
  int                              slot_delay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_history <= '0;
      tx_history    <= '0;
      win_history   <= '0;
      look_history  <= '0;
      elem_history  <= '0;
      delay_history <= '0;
    end else begin
      valid_history <= {valid_history[HISTORY-2:0], adc_valid};
      tx_history    <= {tx_history[HISTORY-2:0], tx_en};
      win_history   <= {win_history[HISTORY-2:0], seq_fe_win_en};
      look_history  <= {look_history[HISTORY-2:0], seq_fe_look_en};
      elem_history[HISTORY-1:1] <= elem_history[HISTORY-2:0];
      elem_history[0] <= seq_fe_elem;
      delay_history <= {delay_history[LATENCY-3:0], tx_delay};
    end
  end

  assign slot_delay = int'(delay_history[LATENCY-2]) + LATENCY - 1;

  // ---------------------------------------------------------------------------
  // Window model at the output
  // ---------------------------------------------------------------------------
  logic                   model_open;
  win_tag_t               model_tag;
  logic     [COUNT_W-1:0] model_count;
  logic     [  SEQ_W-1:0] model_next_seq;
  logic                   model_tail_wait;
  win_tag_t               model_tail_tag;
  logic     [COUNT_W-1:0] window_pairs;

  assign window_pairs = COUNT_W'(1'b1) << fe_bus.tag.log2n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_open      <= 1'b0;
      model_tag       <= '0;
      model_count     <= '0;
      model_next_seq  <= '0;
      model_tail_wait <= 1'b0;
      model_tail_tag  <= '0;
    end else begin
      if (fe_bus.pair && fe_bus.first) begin
        model_open     <= !fe_bus.last;
        model_tag      <= fe_bus.tag;
        model_count    <= COUNT_W'(1'b1);
        model_next_seq <= fe_bus.tag.seq + 1'b1;
      end else if (fe_bus.pair) begin
        model_count <= model_count + 1'b1;
        if (fe_bus.last) model_open <= 1'b0;
      end else if (fe_bus.abort) begin
        model_open <= 1'b0;
      end

      if (fe_bus.last && !(fe_tail.valid && fe_tail.tag == fe_bus.tag)) begin
        model_tail_wait <= 1'b1;
        model_tail_tag  <= fe_bus.tag;
      end else if (fe_tail.valid) begin
        model_tail_wait <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entry format
  // ---------------------------------------------------------------------------
  logic signed [POW_W:0] x_pow_model;
  logic signed [POW_W:0] y_pow_model;

  assign x_pow_model = fe_bus.x.re * fe_bus.x.re + fe_bus.x.im * fe_bus.x.im;
  assign y_pow_model = fe_bus.y.re * fe_bus.y.re + fe_bus.y.im * fe_bus.y.im;

  a_pair_or_abort :
  assert property (!(fe_bus.pair && fe_bus.abort));

  a_first_is_pair :
  assert property (fe_bus.first |-> fe_bus.pair && !fe_bus.last);

  a_last_is_pair :
  assert property (fe_bus.last |-> fe_bus.pair);

  a_idle_is_zero :
  assert property (!fe_bus.pair && !fe_bus.abort && !fe_bus.service |-> fe_bus == '0);

  a_abort_fields :
  assert property (fe_bus.abort && !fe_bus.service |-> fe_bus.clip == 1'b0 && fe_bus.rail_hit == '0
                   && fe_bus.x == '0 && fe_bus.y == '0 && fe_bus.x_pow == '0 && fe_bus.y_pow == '0);

  a_pair_is_service :
  assert property (fe_bus.pair |-> fe_bus.service);

  a_service_entry_fields :
  assert property (fe_bus.service && !fe_bus.pair && !fe_bus.abort |-> !fe_bus.first && !fe_bus.last
                   && fe_bus.abort_cause == CAUSE_NONE && fe_bus.tag == '0);

  a_sample_fields_need_service :
  assert property (!fe_bus.service |-> fe_bus.clip == 1'b0 && fe_bus.rail_hit == '0
                   && fe_bus.x == '0 && fe_bus.y == '0);

  a_service_abort_is_halt :
  assert property (fe_bus.abort && fe_bus.service |-> fe_bus.abort_cause == CAUSE_HALT);

  a_abort_cause :
  assert property (fe_bus.abort |-> fe_bus.abort_cause inside {CAUSE_ABORT, CAUSE_HALT});

  a_no_cause :
  assert property (!fe_bus.abort |-> fe_bus.abort_cause == CAUSE_NONE);

  a_clip_is_or :
  assert property (fe_bus.clip == |fe_bus.rail_hit);

  a_x_power :
  assert property (fe_bus.service |-> x_pow_model == $signed({1'b0, fe_bus.x_pow}));

  a_y_power :
  assert property (fe_bus.service |-> y_pow_model == $signed({1'b0, fe_bus.y_pow}));

  a_log2n_range :
  assert property (fe_bus.pair |-> fe_bus.tag.log2n >= LOG2N_FLOOR
                   && fe_bus.tag.log2n <= LOG2N_CEIL);

  a_regs_open :
  assert property (fe_regs_open == fe_bus.first);

  // ---------------------------------------------------------------------------
  // Window order
  // ---------------------------------------------------------------------------
  a_open_when_closed :
  assert property (fe_bus.first |-> !model_open);

  a_open_seq :
  assert property (fe_bus.first |-> fe_bus.tag.seq == model_next_seq);

  // The scale changes inside a window, so it is left out here
  function automatic bit same_window(input win_tag_t tag, input win_tag_t open_tag);
    return tag.seq == open_tag.seq && tag.elem == open_tag.elem && tag.log2n == open_tag.log2n;
  endfunction

  a_pair_in_window :
  assert property (fe_bus.pair && !fe_bus.first |-> model_open && same_window(fe_bus.tag, model_tag));

  a_abort_in_window :
  assert property (fe_bus.abort |-> model_open && same_window(fe_bus.tag, model_tag));

  a_window_every_slot :
  assert property (model_open |-> fe_bus.pair || fe_bus.abort);

  a_last_at_n :
  assert property (fe_bus.pair && !fe_bus.first
                   |-> fe_bus.last == (model_count + 1'b1 == window_pairs));

  // ---------------------------------------------------------------------------
  // Phi scale
  // ---------------------------------------------------------------------------
  // The scale block is the first 2^s pairs of every window. Its p and m ride
  // on the window's entries from index 2^s on, and the entries before carry 0.
  localparam int BLOCK_LOG2  = (LOG2N_LOW - 3 < 6) ? LOG2N_LOW - 3 : 6;
  localparam int BLOCK_PAIRS = 1 << BLOCK_LOG2;

  function automatic int expected_peak_ratio(input int window_log2);
    real ratio;
    ratio = $ln(real'(longint'(1) << window_log2)) + 0.5772156649;
    return int'($ceil(16.0 * $ln(ratio) / $ln(2.0) - 1.0e-9));
  endfunction

  // Unclamped scale q of a block sum
  function automatic int block_scale(input int sum, input int block_log2, input int window_log2);
    int exponent;
    int level;
    int peak;
    int scale;
    exponent = 0;
    for (int bit_index = 0; bit_index < 31; bit_index++) begin
      if (sum >= (1 << bit_index)) exponent = bit_index;
    end
    if (sum == 0) level = 0;
    else if (exponent >= 4) level = 16 * exponent + (sum >> (exponent - 4)) - 16;
    else level = 16 * exponent + (sum << (4 - exponent)) - 16;
    peak  = level - 16 * block_log2 + expected_peak_ratio(window_log2);
    scale = 832 - 3 * peak;
    scale = (scale >= 0) ? scale / 32 : -((31 - scale) / 32);
    return scale;
  endfunction

  int  entry_index;
  bit  window_entry;
  bit  block_entry;
  bit  scaled_entry;
  bit  block_end;
  int  block_sum;
  int  block_sum_now;
  int  block_steps;
  int  scale_now;
  int  margin_now;
  int  window_scale;
  int  window_margin;
  int  scale_store [MAX_ELEMENTS];

  assign window_entry  = fe_bus.pair || fe_bus.abort;
  assign entry_index   = fe_bus.first ? 0 : int'(model_count);
  assign block_entry   = window_entry && entry_index < BLOCK_PAIRS;
  assign scaled_entry  = window_entry && entry_index >= BLOCK_PAIRS;
  assign block_end     = fe_bus.pair && entry_index == BLOCK_PAIRS - 1;
  assign block_sum_now = (fe_bus.first ? 0 : block_sum) + int'(fe_bus.x_pow);
  assign block_steps   = block_scale(block_sum_now, BLOCK_LOG2, int'(fe_bus.tag.log2n));
  assign scale_now     = block_steps < 0 ? 0 : block_steps > 15 ? 15 : block_steps;
  assign margin_now    = block_steps < -2 ? 2 : block_steps < 0 ? -block_steps : 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_sum     <= 0;
      window_scale  <= 0;
      window_margin <= 0;
      scale_store   <= '{default: 0};
    end else begin
      if (fe_bus.pair && entry_index < BLOCK_PAIRS) block_sum <= block_sum_now;
      if (block_end) begin
        window_scale                      <= scale_now;
        window_margin                     <= margin_now;
        scale_store[int'(fe_bus.tag.elem)] <= scale_now;
      end
    end
  end

  a_phi_block_zero :
  assert property (block_entry |-> fe_bus.tag.phi_shift == '0 && fe_bus.phi_margin == '0);

  a_phi_shift_scaled :
  assert property (scaled_entry |-> int'(fe_bus.tag.phi_shift) == window_scale);

  a_phi_margin_scaled :
  assert property (scaled_entry |-> int'(fe_bus.phi_margin) == window_margin);

  a_phi_margin_outside :
  assert property (!window_entry |-> fe_bus.phi_margin == '0);

  a_phi_margin_clamped :
  assert property (fe_bus.phi_margin != '0 |-> fe_bus.tag.phi_shift == '0 && fe_bus.phi_margin <= 2'd2);

  for (genvar elem = 0; elem < MAX_ELEMENTS; elem++) begin : g_phi_store
    a_phi_store :
    assert property (int'(fe_phi_shift[elem]) == scale_store[elem]);
  end

  // Windows that open on the slot after a close, for the cover points
  bit scale_entry;
  bit close_seen;
  bit rejoin;
  int closed_scale;

  assign scale_entry = window_entry && entry_index == BLOCK_PAIRS;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_seen   <= 1'b0;
      rejoin       <= 1'b0;
      closed_scale <= 0;
    end else begin
      close_seen <= fe_bus.last;
      if (fe_bus.last) closed_scale <= int'(fe_bus.tag.phi_shift);
      if (fe_bus.first) rejoin <= close_seen;
    end
  end


  // ---------------------------------------------------------------------------
  // Tail events
  // ---------------------------------------------------------------------------
  a_tail_idle_zero :
  assert property (!fe_tail.valid |-> fe_tail == '0);

  a_tail_flags :
  assert property (fe_tail.valid |-> !(fe_tail.ok && fe_tail.halt));

  a_tail_owner :
  assert property (fe_tail.valid |-> (model_tail_wait && fe_tail.tag == model_tail_tag)
                   || (fe_bus.last && fe_tail.tag == fe_bus.tag && !model_tail_wait));

  a_tail_before_next_close :
  assert property (fe_bus.last && model_tail_wait |-> fe_tail.valid && fe_tail.ok
                   && fe_tail.tag == model_tail_tag);

  // ---------------------------------------------------------------------------
  // Alignment with the ports
  // ---------------------------------------------------------------------------
  a_pair_valid :
  assert property (fe_bus.pair |-> valid_history[LATENCY-1]);

  a_pair_tx :
  assert property (fe_bus.pair |-> tx_history[slot_delay]);

  a_pair_enabled :
  assert property (fe_bus.pair |-> win_history[slot_delay]);

  a_service_valid :
  assert property (fe_bus.service |-> valid_history[LATENCY-1] && tx_history[slot_delay]);

  a_service_enabled :
  assert property (fe_bus.service |-> look_history[slot_delay] || win_history[slot_delay]);

  a_open_elem :
  assert property (fe_bus.first |-> fe_bus.tag.elem == elem_history[slot_delay]);

  a_halt_cause :
  assert property (fe_bus.abort && fe_bus.abort_cause == CAUSE_HALT |-> !win_history[slot_delay]);

  a_tail_halt_cause :
  assert property (fe_tail.valid && fe_tail.halt |-> !win_history[slot_delay]);

  // ---------------------------------------------------------------------------
  // Busy
  // ---------------------------------------------------------------------------
  // The drain takes the delay in use when the enable fell, because a new
  // delay is taken up only once the enable has left the line.
  logic [        7:0] win_low_cycles;
  logic [DELAY_W-1:0] drain_delay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_low_cycles <= '0;
      drain_delay    <= '0;
    end else if (seq_fe_win_en) begin
      win_low_cycles <= '0;
      drain_delay    <= tx_delay;
    end else if (win_low_cycles != '1) begin
      win_low_cycles <= win_low_cycles + 1'b1;
    end
  end

  a_busy_events :
  assert property (fe_bus.pair || fe_bus.abort || fe_tail.valid || model_open || model_tail_wait
                   |-> fe_seq_busy);

  a_busy_status :
  assert property (fe_window_open || fe_tail_pending |-> fe_seq_busy);

  a_busy_drains :
  assert property (!seq_fe_win_en && int'(win_low_cycles) >= int'(drain_delay) + BUSY_DRAIN
                   |-> !fe_seq_busy);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // The check waits for the first clock edge of the run. A reset that is low
  // from time zero has no falling edge, so the flops clear only at that edge.
  // The flag is a testbench variable with a start value and is never reset.
  logic edge_seen = 1'b0;

  always @(posedge clk) begin
    edge_seen <= 1'b1;
  end

  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n && edge_seen
                   |-> fe_bus == '0 && fe_tail == '0 && !fe_seq_busy && !fe_regs_open);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_close :
  cover property (fe_bus.last);
  c_abort :
  cover property (fe_bus.abort && fe_bus.abort_cause == CAUSE_ABORT);
  c_halt :
  cover property (fe_bus.abort && fe_bus.abort_cause == CAUSE_HALT);
  c_tail_ok :
  cover property (fe_tail.valid && fe_tail.ok);
  c_tail_reject :
  cover property (fe_tail.valid && !fe_tail.ok && !fe_tail.halt);
  c_tail_halt :
  cover property (fe_tail.valid && fe_tail.halt);
  c_tail_at_close :
  cover property (fe_tail.valid && fe_bus.last);
  c_back_to_back :
  cover property (fe_bus.last ##1 fe_bus.first);
  c_clipped_pair :
  cover property (fe_bus.pair && fe_bus.clip);
  c_service_outside :
  cover property (fe_bus.service && !fe_bus.pair);
  c_service_halt :
  cover property (fe_bus.service && fe_bus.abort);
  c_phi_shift :
  cover property (scale_entry && fe_bus.tag.phi_shift != '0);
  c_phi_shift_high :
  cover property (scale_entry && fe_bus.tag.phi_shift > 4'd7);
  c_phi_margin :
  cover property (scale_entry && fe_bus.phi_margin == 2'd1);
  c_phi_margin_top :
  cover property (scale_entry && fe_bus.phi_margin == 2'd2);
  c_phi_block_abort :
  cover property (fe_bus.abort && entry_index < BLOCK_PAIRS);
  c_phi_scale_abort :
  cover property (fe_bus.abort && entry_index == BLOCK_PAIRS);
  c_phi_back_to_back :
  cover property (scale_entry && rejoin && window_scale != closed_scale);

endmodule

bind nsd_obs_frontend nsd_obs_frontend_sva #(
    .LOG2N_LOW(LOG2N_LOW)
) u_obs_frontend_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .tx_delay       (delay_used),
    .adc_valid      (adc_valid),
    .tx_en          (tx_en),
    .seq_fe_win_en  (seq_fe_win_en),
    .seq_fe_look_en (seq_fe_look_en),
    .seq_fe_elem    (seq_fe_elem),
    .fe_bus         (fe_bus),
    .fe_tail        (fe_tail),
    .fe_window_open (fe_status.window_open),
    .fe_tail_pending(fe_status.tail_pending),
    .fe_seq_busy    (fe_seq_busy),
    .fe_regs_open   (fe_regs_open),
    .fe_phi_shift   (fe_status.phi_shift)
);
