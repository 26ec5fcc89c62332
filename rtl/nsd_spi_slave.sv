// =============================================================================
// nsd_spi_slave.sv
// Oversampled mode-0 SPI slave with auto-increment
// =============================================================================

module nsd_spi_slave
  import nsd_reg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic spi_sclk,
    input  logic spi_cs_n,
    input  logic spi_mosi,
    output logic spi_miso,
    output logic spi_miso_oe,

    output logic      spi_regs_rd_req,
    output logic      spi_regs_rd_load,
    output logic      spi_regs_rd_start,
    output logic      spi_regs_wr_req,
    output reg_addr_t spi_regs_addr,
    output reg_data_t spi_regs_wr_data,
    input  reg_data_t regs_spi_rd_data
);

  localparam int BIT_COUNT_W = 4;
  localparam logic [BIT_COUNT_W-1:0] FIRST_BIT = 4'd0;
  localparam logic [BIT_COUNT_W-1:0] LAST_BIT = 4'd15;
  localparam logic [BIT_COUNT_W-1:0] FETCH_BIT = 4'd14;
  localparam int READ_FLAG = REG_DATA_W - 2;

  // ---------------------------------------------------------------------------
  // Pin synchronizers and edge detect
  // ---------------------------------------------------------------------------
  logic [2:0] pins_sync;
  logic       sclk_sync;
  logic       cs_n_sync;
  logic       mosi_sync;
  logic       sclk_prev_q;
  logic       mosi_prev_q;

  // The chip-select flops reset to 0 (selected), so that only a real high on
  // the pin arms the slave and a frame running through reset is ignored.
  nsd_sync #(
      .WIDTH      (3),
      .RESET_VALUE(1'b0)
  ) u_pins_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in({spi_sclk, spi_cs_n, spi_mosi}),
      .sync_out(pins_sync)
  );

  assign {sclk_sync, cs_n_sync, mosi_sync} = pins_sync;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sclk_prev_q <= 1'b0;
      mosi_prev_q <= 1'b0;
    end else begin
      sclk_prev_q <= sclk_sync;
      mosi_prev_q <= mosi_sync;
    end
  end

  // ---------------------------------------------------------------------------
  // Frame state
  // ---------------------------------------------------------------------------
  logic                        armed_q;
  logic                        selected;
  logic                        sclk_rise;
  logic      [BIT_COUNT_W-1:0] bit_count_q;
  logic                        header_q;
  logic                        read_q;
  reg_addr_t                   word_addr_q;
  logic      [ REG_DATA_W-2:0] shift_in_q;
  reg_data_t                   shift_out_q;
  reg_data_t                   word_in;
  logic                        first_bit;
  logic                        fetch_bit;
  logic                        last_bit;

  assign selected  = armed_q && !cs_n_sync;
  assign sclk_rise = selected && sclk_sync && !sclk_prev_q;
  assign word_in   = {shift_in_q[REG_DATA_W-2:0], mosi_prev_q};
  assign first_bit = bit_count_q == FIRST_BIT;
  assign fetch_bit = bit_count_q == FETCH_BIT;
  assign last_bit  = bit_count_q == LAST_BIT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else if (cs_n_sync) begin
      armed_q <= 1'b1;
    end
  end

  // Bit counter and header
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bit_count_q <= '0;
      header_q    <= 1'b1;
    end else if (!selected) begin
      bit_count_q <= '0;
      header_q    <= 1'b1;
    end else if (sclk_rise) begin
      bit_count_q <= bit_count_q + 1'b1;
      if (last_bit) begin
        header_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_in_q <= '0;
    end else if (sclk_rise) begin
      shift_in_q <= word_in[REG_DATA_W-2:0];
    end
  end

  // Address and direction
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q      <= 1'b0;
      word_addr_q <= '0;
    end else if (sclk_rise && header_q && fetch_bit) begin
      read_q      <= word_in[READ_FLAG];
      word_addr_q <= word_in[REG_ADDR_W-1:0];
    end else if (sclk_rise && !header_q && last_bit) begin
      word_addr_q <= word_addr_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Register file requests
  // ---------------------------------------------------------------------------
  logic      rd_req_d;
  logic      rd_load_d;
  logic      rd_start_d;
  logic      wr_req_d;
  reg_addr_t fetch_addr;

  assign fetch_addr = header_q ? word_in[REG_ADDR_W-1:0] : word_addr_q + 1'b1;
  assign rd_req_d   = sclk_rise && fetch_bit && (header_q ? word_in[READ_FLAG] : read_q);
  assign rd_load_d  = sclk_rise && last_bit && read_q;
  assign rd_start_d = sclk_rise && first_bit && !header_q && read_q;
  assign wr_req_d   = sclk_rise && last_bit && !header_q && !read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spi_regs_rd_req   <= 1'b0;
      spi_regs_rd_load  <= 1'b0;
      spi_regs_rd_start <= 1'b0;
      spi_regs_wr_req   <= 1'b0;
    end else begin
      spi_regs_rd_req   <= rd_req_d;
      spi_regs_rd_load  <= rd_load_d;
      spi_regs_rd_start <= rd_start_d;
      spi_regs_wr_req   <= wr_req_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spi_regs_addr <= '0;
    end else if (rd_req_d) begin
      spi_regs_addr <= fetch_addr;
    end else if (wr_req_d) begin
      spi_regs_addr <= word_addr_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spi_regs_wr_data <= '0;
    end else if (wr_req_d) begin
      spi_regs_wr_data <= word_in;
    end
  end

  // ---------------------------------------------------------------------------
  // MISO
  // ---------------------------------------------------------------------------
  // The fetched word is taken straight from the register file at the last
  // bit of a slot, at least three cycles after its fetch.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_out_q <= '0;
    end else if (!selected) begin
      shift_out_q <= '0;
    end else if (rd_load_d) begin
      shift_out_q <= regs_spi_rd_data;
    end else if (sclk_rise && !header_q) begin
      shift_out_q <= {shift_out_q[REG_DATA_W-2:0], 1'b0};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spi_miso_oe <= 1'b0;
    end else begin
      spi_miso_oe <= selected;
    end
  end

  assign spi_miso = shift_out_q[REG_DATA_W-1];

endmodule
