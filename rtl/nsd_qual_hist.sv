// =============================================================================
// nsd_qual_hist.sv
// Double-buffered 64-bin histogram of |x|^2
// =============================================================================

module nsd_qual_hist
  import nsd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  hist_pair,
    input logic                  hist_first,
    input logic                  hist_last,
    input logic                  hist_count,
    input logic [HIST_BIN_W-1:0] hist_bin,
    input logic                  hist_hold,

    input  logic [HIST_BIN_W-1:0] read_addr,
    output logic [   COUNT_W-1:0] read_data
);

  logic [HIST_BINS-1:0][COUNT_W-1:0] active_count;
  logic [HIST_BINS-1:0][COUNT_W-1:0] active_next;
  logic [HIST_BINS-1:0][COUNT_W-1:0] closed_count;
  logic [HIST_BINS-1:0]              bin_hit;
  logic                              closed_load;

  // ---------------------------------------------------------------------------
  // Active copy
  // ---------------------------------------------------------------------------
  // The first pair of a window loads every bin, so no clear cycle is needed
  // between back-to-back windows.
  always_comb begin
    for (int bin = 0; bin < HIST_BINS; bin++) begin
      bin_hit[bin]     = hist_count && (hist_bin == HIST_BIN_W'(unsigned'(bin)));
      active_next[bin] = (hist_first ? '0 : active_count[bin]) + COUNT_W'(bin_hit[bin]);
    end
  end

  always_ff @(posedge clk) begin
    for (int bin = 0; bin < HIST_BINS; bin++) begin
      if (hist_pair && (hist_first || bin_hit[bin])) begin
        active_count[bin] <= active_next[bin];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Readable copy
  // ---------------------------------------------------------------------------
  assign closed_load = hist_pair && hist_last && !hist_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_count <= '0;
    end else if (closed_load) begin
      closed_count <= active_next;
    end
  end

  assign read_data = closed_count[read_addr];

endmodule
