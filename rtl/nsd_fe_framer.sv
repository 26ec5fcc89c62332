// =============================================================================
// nsd_fe_framer.sv
// Service guards, settle blanking, window framing and tail guard
// =============================================================================

module nsd_fe_framer
  import nsd_pkg::*;
#(
    parameter int LOG2N_LOW = LOG2N_MIN
) (
    input logic               clk,
    input logic               rst_n,
    input logic [        7:0] guard_on,
    input logic [        7:0] guard_off,
    input logic [        9:0] settle_cycles,
    input logic [LOG2N_W-1:0] win_log2,

    input logic              valid_s1,
    input logic              tx_en_s1,
    input logic              win_en_s1,
    input logic [ELEM_W-1:0] elem_s1,
    input logic              settle_s1,

    output logic        blanked_s1,
    output logic        service_s1,
    output logic        pair_s1,
    output logic        first_s1,
    output logic        last_s1,
    output logic        abort_s1,
    output cause_e      abort_cause_s1,
    output win_tag_t    tag_s1,
    output tail_event_t tail_s1,

    output logic             window_open,
    output logic             tail_pending,
    output logic [SEQ_W-1:0] next_seq
);

  localparam int GUARD_W = 8;
  localparam int SETTLE_W = 10;

  localparam logic [LOG2N_W-1:0] LOG2N_FLOOR = LOG2N_W'(LOG2N_LOW);
  localparam logic [LOG2N_W-1:0] LOG2N_CEIL = LOG2N_W'(LOG2N_MAX);

  logic     [ GUARD_W-1:0] on_count;
  logic                    on_count_en;
  logic                    tx_ok_s1;
  logic     [SETTLE_W-1:0] blank_left;
  logic                    blank_en;

  logic     [ COUNT_W-1:0] pair_count;
  logic     [ COUNT_W-1:0] last_count;
  win_tag_t                win_tag;
  logic     [ GUARD_W-1:0] guard_len;
  logic     [ LOG2N_W-1:0] open_log2n;
  win_tag_t                open_tag;

  logic                    open_s1;
  logic                    take_s1;
  logic                    close_s1;
  logic                    out_abort_s1;
  logic                    halt_s1;

  logic     [ GUARD_W-1:0] tail_left;
  win_tag_t                tail_tag;
  logic                    tail_halt_s1;
  logic                    tail_reject_s1;
  logic                    tail_done_s1;
  logic                    tail_start_s1;
  logic                    tail_now_s1;

  // ---------------------------------------------------------------------------
  // On guard
  // ---------------------------------------------------------------------------
  assign tx_ok_s1    = tx_en_s1 && (on_count >= guard_on);
  assign on_count_en = !tx_en_s1 || (on_count != '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      on_count <= '0;
    end else if (on_count_en) begin
      on_count <= tx_en_s1 ? on_count + 1'b1 : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Settle blank
  // ---------------------------------------------------------------------------
  assign blanked_s1 = settle_s1 ? (settle_cycles != '0) : (blank_left != '0);
  assign blank_en   = settle_s1 || (blank_left != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blank_left <= '0;
    end else if (blank_en) begin
      if (settle_s1) begin
        blank_left <= (settle_cycles != '0) ? settle_cycles - 1'b1 : '0;
      end else begin
        blank_left <= blank_left - 1'b1;
      end
    end
  end

  assign service_s1 = valid_s1 && tx_ok_s1 && !blanked_s1;

  // ---------------------------------------------------------------------------
  // Window decisions
  // ---------------------------------------------------------------------------
  always_comb begin
    open_log2n = win_log2;
    if (win_log2 < LOG2N_FLOOR) open_log2n = LOG2N_FLOOR;
    if (win_log2 > LOG2N_CEIL) open_log2n = LOG2N_CEIL;
  end

  assign open_tag.seq   = next_seq;
  assign open_tag.elem  = elem_s1;
  assign open_tag.log2n = open_log2n;
  assign open_tag.phi_shift = '0;

  assign open_s1        = !window_open && win_en_s1 && service_s1;
  assign take_s1        = window_open && win_en_s1 && service_s1;
  assign close_s1       = take_s1 && (pair_count == last_count);
  assign out_abort_s1   = window_open && !service_s1;
  assign halt_s1        = window_open && service_s1 && !win_en_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_open <= 1'b0;
      pair_count  <= '0;
      last_count  <= '0;
      win_tag     <= '0;
      guard_len   <= '0;
      next_seq    <= '0;
    end else if (open_s1) begin
      window_open <= 1'b1;
      pair_count  <= COUNT_W'(1'b1);
      last_count  <= ~({COUNT_W{1'b1}} << open_log2n);
      win_tag     <= open_tag;
      guard_len   <= guard_off;
      next_seq    <= next_seq + 1'b1;
    end else if (close_s1 || out_abort_s1 || halt_s1) begin
      window_open <= 1'b0;
      pair_count  <= '0;
    end else if (take_s1) begin
      pair_count <= pair_count + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Tail guard
  // ---------------------------------------------------------------------------
  // A close that finds an earlier guard running completes that guard in the
  // same slot, so the new guard gets at least one slot to keep the two events
  // apart.
  assign tail_halt_s1 = tail_pending && !win_en_s1;
  assign tail_reject_s1 = tail_pending && win_en_s1 && !service_s1;
  assign tail_done_s1   = tail_pending && win_en_s1 && service_s1
                          && ((tail_left == GUARD_W'(1'b1)) || close_s1);
  assign tail_now_s1 = close_s1 && !tail_pending && (guard_len == '0);
  assign tail_start_s1 = close_s1 && !tail_now_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_pending <= 1'b0;
      tail_left    <= '0;
      tail_tag     <= '0;
    end else if (tail_start_s1) begin
      tail_pending <= 1'b1;
      tail_left    <= (guard_len != '0) ? guard_len : GUARD_W'(1'b1);
      tail_tag     <= win_tag;
    end else if (tail_halt_s1 || tail_reject_s1 || tail_done_s1) begin
      tail_pending <= 1'b0;
      tail_left    <= '0;
    end else if (tail_pending && service_s1) begin
      tail_left <= tail_left - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot outputs
  // ---------------------------------------------------------------------------
  assign pair_s1  = open_s1 || take_s1;
  assign first_s1 = open_s1;
  assign last_s1  = close_s1;
  assign abort_s1 = out_abort_s1 || halt_s1;

  always_comb begin
    abort_cause_s1 = CAUSE_NONE;
    if (out_abort_s1) abort_cause_s1 = CAUSE_ABORT;
    else if (halt_s1) abort_cause_s1 = CAUSE_HALT;
  end

  always_comb begin
    tag_s1 = '0;
    if (open_s1) tag_s1 = open_tag;
    else if (take_s1 || abort_s1) tag_s1 = win_tag;
  end

  always_comb begin
    tail_s1 = '0;
    if (tail_halt_s1 || tail_reject_s1 || tail_done_s1) begin
      tail_s1.valid = 1'b1;
      tail_s1.ok    = tail_done_s1;
      tail_s1.halt  = tail_halt_s1;
      tail_s1.tag   = tail_tag;
    end else if (tail_now_s1) begin
      tail_s1.valid = 1'b1;
      tail_s1.ok    = 1'b1;
      tail_s1.tag   = win_tag;
    end
  end

endmodule
