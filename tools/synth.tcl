# =============================================================================
# synth.tcl
# Synthesis of one build at the slow corner
# =============================================================================
# Usage: gatesyn tools/synth.tcl TOP FILELIST OUTDIR

lassign $argv top filelist outdir
set pdk_ref  $env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell

# -----------------------------------------------------------------------------
# Library and process
# -----------------------------------------------------------------------------
read_liberty $pdk_ref/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_lef -tech $pdk_ref/lef/sg13g2_tech.lef
read_lef -library $pdk_ref/lef/sg13g2_stdcell.lef

# -----------------------------------------------------------------------------
# Sources from the file list, relative to its folder
# -----------------------------------------------------------------------------
set list_dir [file dirname $filelist]
set sources {}
set handle [open $filelist r]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  lappend sources [file join $list_dir $line]
}
close $handle

read_rtl -top $top -ignore_assertions {*}$sources
read_sdc syn/nsd.sdc

# -----------------------------------------------------------------------------
# Build and report
# -----------------------------------------------------------------------------
synthesize
report_results > $outdir/results.txt
report_cell_usage > $outdir/cells.txt
report_checks > $outdir/paths.txt
write_netlist $outdir/$top.v
