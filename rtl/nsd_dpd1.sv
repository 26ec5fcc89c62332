// =============================================================================
// nsd_dpd1.sv
// Nisida-DPD-1 top level, one element
// =============================================================================

module nsd_dpd1
  import nsd_pkg::*;
#(
  parameter int LOG2N_LOW = LOG2N_MIN
) (
  input  logic              clk,
  input  logic              rst_n,

  input  logic              adc_valid,
  input  sample_t           ref_i,
  input  sample_t           ref_q,
  input  sample_t           obs_i,
  input  sample_t           obs_q,
  input  logic              tx_en,
  input  logic              load_strobe,

  output logic [CODE_W-1:0] dac_i,
  output logic [CODE_W-1:0] dac_q,
  output logic              dac_load,
  output logic [SKEW_W-1:0] obs_skew,

  input  logic              spi_sclk,
  input  logic              spi_cs_n,
  input  logic              spi_mosi,
  output logic              spi_miso,
  output logic              spi_miso_oe,

  output logic              irq
);

  nsd_core #(
    .NUM_ELEMENTS (1),
    .LOG2N_LOW    (LOG2N_LOW)
  ) u_core (
    .clk         (clk),
    .rst_n       (rst_n),
    .adc_valid   (adc_valid),
    .ref_i       (ref_i),
    .ref_q       (ref_q),
    .obs_i       (obs_i),
    .obs_q       (obs_q),
    .tx_en       (tx_en),
    .load_strobe (load_strobe),
    .dac_i       (dac_i),
    .dac_q       (dac_q),
    .dac_load    (dac_load),
    .obs_sel     (),
    .obs_skew    (obs_skew),
    .spi_sclk    (spi_sclk),
    .spi_cs_n    (spi_cs_n),
    .spi_mosi    (spi_mosi),
    .spi_miso    (spi_miso),
    .spi_miso_oe (spi_miso_oe),
    .irq         (irq)
  );

endmodule
