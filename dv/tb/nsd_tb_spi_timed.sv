// =============================================================================
// nsd_tb_spi_timed.sv
// SPI master with programmable edge timing
// =============================================================================

`timescale 1ns / 1ps

module nsd_tb_spi_timed (
    output logic spi_sclk,
    output logic spi_cs_n,
    output logic spi_mosi,
    input  logic spi_miso,
    input  logic spi_miso_oe
);

  localparam int WORD_W = 16;
  localparam int ADDR_W = 14;

  // ---------------------------------------------------------------------------
  // Edge jitter from the shared C generator, so that every simulator runs
  // the same edges
  // ---------------------------------------------------------------------------
  localparam int JITTER_STREAM = 2;

  import "DPI-C" function void nsd_random_stream_seed(
    input int stream,
    input int seed
  );
  import "DPI-C" function int unsigned nsd_random_stream_range(
    input int stream,
    input int unsigned high,
    input int unsigned low
  );

  int jitter_seed;

  // ---------------------------------------------------------------------------
  // Timing at the block pins, in ns
  // ---------------------------------------------------------------------------
  real         high_time;
  real         low_time;
  real         jitter;
  real         setup_time;
  real         hold_time;
  real         lead_time;
  real         lag_time;
  real         gap_time;
  real         miso_min;
  real         miso_max;

  // ---------------------------------------------------------------------------
  // Pin checks
  // ---------------------------------------------------------------------------
  int unsigned miso_early;
  int unsigned miso_late;
  int unsigned miso_busy;
  int unsigned oe_faults;
  int unsigned frames;
  realtime     last_rise;
  bit          data_phase;

  initial begin
    spi_sclk   = 1'b0;
    spi_cs_n   = 1'b1;
    spi_mosi   = 1'b0;
    miso_early = 0;
    miso_late  = 0;
    miso_busy  = 0;
    oe_faults  = 0;
    frames     = 0;
    data_phase = 1'b0;
    last_rise  = 0;
    nominal();
    if (!$value$plusargs("seed=%d", jitter_seed)) jitter_seed = 1;
    nsd_random_stream_seed(JITTER_STREAM, jitter_seed);
  end

  // Fastest legal timing of the interface specification
  function automatic void nominal();
    high_time  = 25.0;
    low_time   = 25.0;
    jitter     = 0.0;
    setup_time = 15.0;
    hold_time  = 5.0;
    lead_time  = 25.0;
    lag_time   = 25.0;
    gap_time   = 50.0;
    miso_min   = 25.0;
    miso_max   = 37.5;
  endfunction

  // A MISO change must fall inside its window after the last rising edge
  always @(spi_miso) begin
    if (data_phase && spi_cs_n === 1'b0) begin
      if ($realtime - last_rise < miso_min) miso_early++;
      if ($realtime - last_rise > miso_max + 0.01) miso_late++;
    end
  end

  function automatic int unsigned faults();
    return miso_early + miso_late + miso_busy + oe_faults;
  endfunction

  // ---------------------------------------------------------------------------
  // One bit. MOSI carries the bit only from setup_time before the rising edge
  // to hold_time after it, and its complement otherwise, so a slave that
  // samples outside that window reads a wrong bit.
  // ---------------------------------------------------------------------------
  task automatic shift_bit(input logic out_bit, input real low_phase, output logic in_bit);
    spi_mosi = ~out_bit;
    #(low_phase - setup_time);
    spi_mosi = out_bit;
    #(setup_time);
    spi_sclk  = 1'b1;
    last_rise = $realtime;
    in_bit    = spi_miso;
    #(hold_time);
    spi_mosi = ~out_bit;
    #(high_time - hold_time);
    spi_sclk = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Frame of header and data words. A nonzero cut_bits ends the frame after
  // that many bits of the last word.
  // ---------------------------------------------------------------------------
  task automatic frame(input bit read, input logic [ADDR_W-1:0] address,
                       input logic [WORD_W-1:0] write_words[$], input int count,
                       input int cut_bits, output logic [WORD_W-1:0] read_words[$]);
    logic [WORD_W-1:0] out_word;
    logic [WORD_W-1:0] in_word;
    logic              in_bit;
    int                bits;
    real               low_phase;

    read_words.delete();
    spi_cs_n = 1'b0;
    for (int word = -1; word < count; word++) begin
      if (word < 0) out_word = {read, address, 1'b0};
      else if (read) out_word = '0;
      else out_word = write_words[word];
      bits = (word == count - 1 && cut_bits != 0) ? cut_bits : WORD_W;
      for (int bit_index = WORD_W - 1; bit_index >= WORD_W - bits; bit_index--) begin
        low_phase = (word < 0 && bit_index == WORD_W - 1) ? lead_time : low_time;
        low_phase += jitter * real'(nsd_random_stream_range(JITTER_STREAM, 1000, 0)) / 1000.0;
        shift_bit(out_word[bit_index], low_phase, in_bit);
        in_word[bit_index] = in_bit;

        // MISO is low in the header and in write frames
        if (!read || word < 0) begin
          if (in_bit !== 1'b0) miso_busy++;
        end else if (spi_miso_oe !== 1'b1) begin
          oe_faults++;
        end
        if (read && word < 0 && bit_index == 0) data_phase = 1'b1;
      end
      if (read && word >= 0 && bits == WORD_W) read_words.push_back(in_word);
    end

    if (lag_time > high_time) #(lag_time - high_time);
    spi_cs_n   = 1'b1;
    spi_mosi   = 1'b0;
    data_phase = 1'b0;
    #(gap_time);
    if (spi_miso_oe !== 1'b0) oe_faults++;
    frames++;
  endtask

  task automatic write(input logic [ADDR_W-1:0] address, input logic [WORD_W-1:0] words[$]);
    logic [WORD_W-1:0] unused[$];
    frame(1'b0, address, words, words.size(), 0, unused);
  endtask

  task automatic read(input logic [ADDR_W-1:0] address, input int count,
                      output logic [WORD_W-1:0] words[$]);
    logic [WORD_W-1:0] none[$];
    frame(1'b1, address, none, count, 0, words);
  endtask

endmodule
