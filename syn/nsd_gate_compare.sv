// =============================================================================
// nsd_gate_compare.sv
// Synthesized netlist run beside the RTL top
// =============================================================================

`timescale 1ns / 1ps

module nsd_gate_compare #(
    parameter int ELEMENTS = 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    adc_valid,
    input logic [             9:0] ref_i,
    input logic [             9:0] ref_q,
    input logic [             9:0] obs_i,
    input logic [             9:0] obs_q,
    input logic                    tx_en,
    input logic                    load_strobe,
    input logic [ELEMENTS*8-1:0]   dac_i,
    input logic [ELEMENTS*8-1:0]   dac_q,
    input logic [  ELEMENTS-1:0]   dac_load,
    input logic [             1:0] obs_sel,
    input logic [             5:0] obs_skew,
    input logic                    spi_sclk,
    input logic                    spi_cs_n,
    input logic                    spi_mosi,
    input logic                    spi_miso,
    input logic                    spi_miso_oe,
    input logic                    irq
);

  localparam int REPORT_LIMIT = 10;
  localparam int RESET_SYNC_CYCLES = 2;

  logic [ELEMENTS*8-1:0] gate_dac_i;
  logic [ELEMENTS*8-1:0] gate_dac_q;
  logic [  ELEMENTS-1:0] gate_dac_load;
  logic [             1:0] gate_obs_sel;
  logic [             5:0] gate_obs_skew;
  logic                    gate_spi_miso;
  logic                    gate_spi_miso_oe;
  logic                    gate_irq;

  // ---------------------------------------------------------------------------
  // Netlist
  // ---------------------------------------------------------------------------
`ifdef NSD_GATES_DPD4
  gates_nsd_dpd4 u_gates (
      .clk        (clk),
      .rst_n      (rst_n),
      .adc_valid  (adc_valid),
      .ref_i      (ref_i),
      .ref_q      (ref_q),
      .obs_i      (obs_i),
      .obs_q      (obs_q),
      .tx_en      (tx_en),
      .load_strobe(load_strobe),
      .dac_i      (gate_dac_i),
      .dac_q      (gate_dac_q),
      .dac_load   (gate_dac_load),
      .obs_sel    (gate_obs_sel),
      .obs_skew   (gate_obs_skew),
      .spi_sclk   (spi_sclk),
      .spi_cs_n   (spi_cs_n),
      .spi_mosi   (spi_mosi),
      .spi_miso   (gate_spi_miso),
      .spi_miso_oe(gate_spi_miso_oe),
      .irq        (gate_irq)
  );
`else
  gates_nsd_dpd1 u_gates (
      .clk        (clk),
      .rst_n      (rst_n),
      .adc_valid  (adc_valid),
      .ref_i      (ref_i),
      .ref_q      (ref_q),
      .obs_i      (obs_i),
      .obs_q      (obs_q),
      .tx_en      (tx_en),
      .load_strobe(load_strobe),
      .dac_i      (gate_dac_i),
      .dac_q      (gate_dac_q),
      .dac_load   (gate_dac_load),
      .obs_skew   (gate_obs_skew),
      .spi_sclk   (spi_sclk),
      .spi_cs_n   (spi_cs_n),
      .spi_mosi   (spi_mosi),
      .spi_miso   (gate_spi_miso),
      .spi_miso_oe(gate_spi_miso_oe),
      .irq        (gate_irq)
  );
  assign gate_obs_sel = 2'b00;
`endif

  // ---------------------------------------------------------------------------
  // Reset progress
  // ---------------------------------------------------------------------------
  // The netlist starts from unknown values. Comparison starts once rst_n has
  // been low, and outputs must be known from the third cycle after release.
  bit     reset_seen;
  int     cycles_released;
  longint compared;
  longint mismatches;
  longint unknowns;
  longint spi_skews;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen      <= 1'b1;
      cycles_released <= 0;
    end else if (cycles_released <= RESET_SYNC_CYCLES) begin
      cycles_released <= cycles_released + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Output checks
  // ---------------------------------------------------------------------------
  wire [ELEMENTS*17+9:0] rtl_outputs = {dac_i, dac_q, dac_load, obs_sel, obs_skew, irq};
  wire [ELEMENTS*17+9:0] gate_outputs = {
    gate_dac_i, gate_dac_q, gate_dac_load, gate_obs_sel, gate_obs_skew, gate_irq
  };
  wire [1:0] rtl_spi = {spi_miso_oe, spi_miso_oe & spi_miso};
  wire [1:0] gate_spi = {gate_spi_miso_oe, gate_spi_miso_oe & gate_spi_miso};

  // The SPI pins are asynchronous, and a pin that the testbench changes in the
  // same time step as a clock edge can be sampled in different cycles by the
  // RTL and the netlist. MISO and its enable are therefore compared one cycle
  // late, and may match the RTL one cycle either side.
  logic [1:0] rtl_spi_prev;
  logic [1:0] rtl_spi_prev2;
  logic [1:0] gate_spi_prev;

  always @(negedge clk) begin
    if (reset_seen) begin
      compared++;
      if (gate_outputs !== rtl_outputs) begin
        mismatches++;
        if (mismatches <= REPORT_LIMIT) begin
          $error("at %0t netlist output 0x%0h, RTL 0x%0h", $time, gate_outputs, rtl_outputs);
        end
      end
      if (compared > 2 && gate_spi_prev !== rtl_spi_prev) begin
        if (gate_spi_prev === rtl_spi || gate_spi_prev === rtl_spi_prev2) begin
          spi_skews++;
        end else begin
          mismatches++;
          if (mismatches <= REPORT_LIMIT) begin
            $error("at %0t netlist MISO and enable %b, RTL %b", $time, gate_spi_prev, rtl_spi_prev);
          end
        end
      end
      if (rst_n && cycles_released > RESET_SYNC_CYCLES
          && $isunknown({gate_outputs, gate_spi_miso_oe})) begin
        unknowns++;
        if (unknowns <= REPORT_LIMIT) begin
          $error("at %0t unknown netlist output 0x%0h, enable %b after reset", $time, gate_outputs,
                 gate_spi_miso_oe);
        end
      end
      rtl_spi_prev2 <= rtl_spi_prev;
      rtl_spi_prev  <= rtl_spi;
      gate_spi_prev <= gate_spi;
    end
  end

  final begin
    $display("netlist compare: %0d cycles, %0d mismatches, %0d SPI cycles a cycle apart, %0d %s",
             compared, mismatches, spi_skews, unknowns, "with unknown outputs after reset");
    if (!reset_seen || compared == 0) begin
      $error("netlist never compared");
    end
  end

endmodule

`ifdef NSD_GATES_DPD4
bind nsd_dpd4 nsd_gate_compare #(
    .ELEMENTS(4)
) u_gate_compare (
    .clk        (clk),
    .rst_n      (rst_n),
    .adc_valid  (adc_valid),
    .ref_i      (ref_i),
    .ref_q      (ref_q),
    .obs_i      (obs_i),
    .obs_q      (obs_q),
    .tx_en      (tx_en),
    .load_strobe(load_strobe),
    .dac_i      (dac_i),
    .dac_q      (dac_q),
    .dac_load   (dac_load),
    .obs_sel    (obs_sel),
    .obs_skew   (obs_skew),
    .spi_sclk   (spi_sclk),
    .spi_cs_n   (spi_cs_n),
    .spi_mosi   (spi_mosi),
    .spi_miso   (spi_miso),
    .spi_miso_oe(spi_miso_oe),
    .irq        (irq)
);
`else
bind nsd_dpd1 nsd_gate_compare #(
    .ELEMENTS(1)
) u_gate_compare (
    .clk        (clk),
    .rst_n      (rst_n),
    .adc_valid  (adc_valid),
    .ref_i      (ref_i),
    .ref_q      (ref_q),
    .obs_i      (obs_i),
    .obs_q      (obs_q),
    .tx_en      (tx_en),
    .load_strobe(load_strobe),
    .dac_i      (dac_i),
    .dac_q      (dac_q),
    .dac_load   (dac_load),
    .obs_sel    (2'b00),
    .obs_skew   (obs_skew),
    .spi_sclk   (spi_sclk),
    .spi_cs_n   (spi_cs_n),
    .spi_mosi   (spi_mosi),
    .spi_miso   (spi_miso),
    .spi_miso_oe(spi_miso_oe),
    .irq        (irq)
);
`endif
