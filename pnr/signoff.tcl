# =============================================================================
# signoff.tcl
# Slack, SPI input bounds, routing and worst paths
# =============================================================================

set signoff_file $::env(REPORTS_DIR)/6_signoff.rpt
set paths_file   $::env(REPORTS_DIR)/6_signoff_paths.rpt
set handle [open $signoff_file w]

# -----------------------------------------------------------------------------
# Slack at each corner
# -----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  puts $handle [format "slack %-5s setup %10.4f tns %10.4f" $corner \
    [worst_slack -max -corner $corner] [total_negative_slack -max -corner $corner]]
  puts $handle [format "slack %-5s hold  %10.4f tns %10.4f" $corner \
    [worst_slack -min -corner $corner] [total_negative_slack -min -corner $corner]]
}

# -----------------------------------------------------------------------------
# SPI inputs to their synchronizers
# -----------------------------------------------------------------------------
# Each pin has one path, to its first synchronizer flop, under the delay bound
# of the SDC. A pin without such a path is written as none, and one whose path
# is timed against clk instead as clocked.
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    foreach port {spi_sclk spi_cs_n spi_mosi} {
      set prefix [format "spi %-5s %s %-8s" $corner $delay $port]
      set clocked [find_timing_paths -from [get_ports $port] -path_delay $delay \
        -corner $corner -path_group clk -group_path_count 1]
      set bounded [find_timing_paths -from [get_ports $port] -path_delay $delay \
        -corner $corner -group_path_count 1]
      if {[llength $clocked] > 0} {
        puts $handle "$prefix clocked"
      } elseif {[llength $bounded] == 0} {
        puts $handle "$prefix none"
      } else {
        set path_end [lindex $bounded 0]
        set arrival [get_property [lindex [get_property $path_end points] end] arrival]
        puts $handle [format "%s arrival %10.4f slack %10.4f end %s" $prefix $arrival \
          [get_property $path_end slack] [get_full_name [get_property $path_end endpoint]]]
      }
    }
  }
}

# -----------------------------------------------------------------------------
# Slew, load and fan-out limits
# -----------------------------------------------------------------------------
puts $handle [format "limits slew %d capacitance %d fanout %d" \
  [sta::max_slew_violation_count] [sta::max_capacitance_violation_count] \
  [sta::max_fanout_violation_count]]

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------
# A signal net with two or more pins and no wire is unrouted.
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts $handle "nets $signal_nets unrouted $unrouted_nets"
puts $handle "end"
close $handle

# -----------------------------------------------------------------------------
# Worst paths
# -----------------------------------------------------------------------------
set handle [open $paths_file w]
close $handle
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -group_path_count 5 \
      -fields {fanout} -format full >> $paths_file
  }
}
