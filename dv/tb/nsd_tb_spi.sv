// =============================================================================
// nsd_tb_spi.sv
// SPI master model, mode 0
// =============================================================================

`timescale 1ns / 1ps

module nsd_tb_spi #(
    parameter real HALF_PERIOD = 25.0,
    parameter real PHASE       = 3.1
) (
    output logic spi_sclk,
    output logic spi_cs_n,
    output logic spi_mosi,
    input  logic spi_miso,
    input  logic spi_miso_oe
);

  // ---------------------------------------------------------------------------
  // Frame format
  // ---------------------------------------------------------------------------
  localparam int WORD_W = 16;
  localparam int ADDR_W = 14;

  // ---------------------------------------------------------------------------
  // Frame phases from the shared C generator, so that every simulator runs
  // the same frames against clk
  // ---------------------------------------------------------------------------
  localparam int PHASE_STREAM = 1;

  import "DPI-C" function void nsd_random_stream_seed(
    input int stream,
    input int seed
  );
  import "DPI-C" function int unsigned nsd_random_stream_range(
    input int stream,
    input int unsigned high,
    input int unsigned low
  );

  // ---------------------------------------------------------------------------
  // Request queue, served one frame at a time by one process. Callers only
  // queue and wait, so a test that issues many accesses stays small.
  // ---------------------------------------------------------------------------
  bit                       queue_read   [$];
  logic        [ADDR_W-1:0] queue_address[$];
  int                       queue_words  [$];
  int                       queue_cut    [$];
  logic        [WORD_W-1:0] write_pool   [$];
  logic        [WORD_W-1:0] read_pool    [$];
  int                       read_start   [int];

  int unsigned              issued;
  int unsigned              completed;
  int unsigned              frames;
  int unsigned              miso_faults;
  bit                       fixed_phase;
  int                       phase_seed;

  initial begin
    spi_sclk    = 1'b0;
    spi_cs_n    = 1'b1;
    spi_mosi    = 1'b0;
    issued      = 0;
    completed   = 0;
    frames      = 0;
    miso_faults = 0;
    fixed_phase = 1'b0;
    if (!$value$plusargs("seed=%d", phase_seed)) phase_seed = 1;
    nsd_random_stream_seed(PHASE_STREAM, phase_seed);
  end

  task automatic submit(input bit read, input logic [ADDR_W-1:0] address, input int words,
                        input int cut_bits, output int unsigned ticket);
    queue_read.push_back(read);
    queue_address.push_back(address);
    queue_words.push_back(words);
    queue_cut.push_back(cut_bits);
    issued++;
    ticket = issued;
    wait (completed >= ticket);
  endtask

  // ---------------------------------------------------------------------------
  // Bursts with auto-increment
  // ---------------------------------------------------------------------------
  task automatic write(input logic [ADDR_W-1:0] address, input logic [WORD_W-1:0] words[$]);
    int unsigned ticket;
    foreach (words[index]) write_pool.push_back(words[index]);
    submit(1'b0, address, words.size(), 0, ticket);
  endtask

  task automatic read(input logic [ADDR_W-1:0] address, input int count,
                      output logic [WORD_W-1:0] words[$]);
    int unsigned ticket;
    words.delete();
    submit(1'b1, address, count, 0, ticket);
    for (int index = 0; index < count; index++) begin
      words.push_back(read_pool[read_start[ticket]+index]);
    end
  endtask

  // A frame cut short after some data bits, which the slave must discard
  task automatic write_partial(input logic [ADDR_W-1:0] address, input logic [WORD_W-1:0] word,
                               input int data_bits);
    int unsigned ticket;
    write_pool.push_back(word);
    submit(1'b0, address, 1, data_bits, ticket);
  endtask

  // ---------------------------------------------------------------------------
  // Bit engine: MOSI set while SCLK is low, MISO sampled at the rising edge
  // ---------------------------------------------------------------------------
  task automatic shift_bit(input logic out_bit, output logic in_bit, input bit check_oe);
    spi_mosi = out_bit;
    #(HALF_PERIOD);
    spi_sclk = 1'b1;
    in_bit   = spi_miso;
    if (check_oe && spi_miso_oe !== 1'b1) miso_faults++;
    #(HALF_PERIOD);
    spi_sclk = 1'b0;
  endtask

  initial begin
    bit                read;
    logic [ADDR_W-1:0] address;
    int                words;
    int                cut;
    int                bits;
    logic [WORD_W-1:0] out_word;
    logic [WORD_W-1:0] in_word;
    logic              in_bit;

    forever begin
      wait (queue_read.size() != 0);
      read    = queue_read.pop_front();
      address = queue_address.pop_front();
      words   = queue_words.pop_front();
      cut     = queue_cut.pop_front();
      if (read) read_start[completed+1] = read_pool.size();

      // Random phase against clk, header, then the data words
      if (fixed_phase) #(PHASE);
      else #(PHASE + real'(nsd_random_stream_range(PHASE_STREAM, 124, 0)) / 10.0);
      spi_cs_n = 1'b0;
      #(HALF_PERIOD);
      for (int word = -1; word < words; word++) begin
        if (word < 0) out_word = {read, address, 1'b0};
        else if (read) out_word = '0;
        else out_word = write_pool.pop_front();
        bits = (word >= 0 && cut != 0) ? cut : WORD_W;
        for (int bit_index = WORD_W - 1; bit_index >= WORD_W - bits; bit_index--) begin
          shift_bit(out_word[bit_index], in_bit, read && word >= 0);
          in_word[bit_index] = in_bit;
        end
        if (read && word >= 0) read_pool.push_back(in_word);
      end

      #(HALF_PERIOD);
      spi_cs_n = 1'b1;
      spi_mosi = 1'b0;
      #(4 * HALF_PERIOD);
      frames++;
      completed++;
    end
  end

endmodule
