# =============================================================================
# signoff.tcl
# Slack by corner, unrouted nets and worst paths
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
