# =============================================================================
# nsd.sdc
# Timing constraints of both Nisida-DPD builds
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clk_period       12.5
set clk_uncertainty  0.25

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty $clk_uncertainty [get_clocks clk]

# -----------------------------------------------------------------------------
# Sample and control inputs, launched by the ADC and baseband on clk
# -----------------------------------------------------------------------------
set sync_inputs [get_ports {adc_valid ref_i* ref_q* obs_i* obs_q* tx_en load_strobe}]
set_input_delay -clock clk -max 5.0 $sync_inputs
set_input_delay -clock clk -min 1.0 $sync_inputs

# -----------------------------------------------------------------------------
# Outputs to the DACs, coupler switch, ADC skew and interrupt
# -----------------------------------------------------------------------------
set sync_outputs [get_ports {dac_i* dac_q* dac_load* obs_skew* irq}]
set_output_delay -clock clk -max 4.0 $sync_outputs
set_output_delay -clock clk -min -0.5 $sync_outputs

# obs_sel exists in the four-element build only
set sel_outputs [get_ports -quiet {obs_sel*}]
if {[llength $sel_outputs] > 0} {
  set_output_delay -clock clk -max 4.0 $sel_outputs
  set_output_delay -clock clk -min -0.5 $sel_outputs
}

# -----------------------------------------------------------------------------
# SPI
# -----------------------------------------------------------------------------
# SCLK, CS_n and MOSI are asynchronous to clk and enter through two-flop
# synchronizers. Their input delay is the input pad of the interface budget,
# and the path on to the first synchronizer flop is bounded by the pad and
# synchronizer items together, in place of a clocked check. The bound leaves
# clock latency out, and the timer adds the flop's setup time to it but no
# clock uncertainty.
set spi_pad_max       1.5
set spi_pad_min       0.0
set spi_sync_max      2.0
set spi_sync_min      0.0

set spi_inputs    [get_ports {spi_sclk spi_cs_n spi_mosi}]
set spi_sync_pins [get_pins u_core/u_regs/u_spi_slave/u_pins_sync/meta_q*/D]
set_input_delay -clock clk -max $spi_pad_max $spi_inputs
set_input_delay -clock clk -min $spi_pad_min $spi_inputs
set_max_delay $spi_sync_max -ignore_clock_latency -from $spi_inputs -to $spi_sync_pins
set_min_delay $spi_sync_min -ignore_clock_latency -from $spi_inputs -to $spi_sync_pins

# MISO leaves a flop on clk. The interface budget gives the output path 3.0 ns
# of the 12.5 ns after the update, and the rest to pad, board and master setup.
set spi_outputs [get_ports {spi_miso spi_miso_oe}]
set_output_delay -clock clk -max [expr {$clk_period - 3.0}] $spi_outputs
set_output_delay -clock clk -min 0.0 $spi_outputs

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------
# rst_n asserts asynchronously and is released through the reset synchronizer.
set_input_delay -clock clk -max 2.0 [get_ports rst_n]
set_input_delay -clock clk -min 0.0 [get_ports rst_n]
set_false_path -from [get_ports rst_n]

set_load 0.02 [all_outputs]
