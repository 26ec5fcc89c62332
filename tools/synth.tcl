# =============================================================================
# synth.tcl
# Synthesis of one build at the slow corner
# =============================================================================
# Usage: gatesyn tools/synth.tcl TOP FILELIST OUTDIR [THREADS]

lassign $argv top filelist outdir threads
if {$threads eq ""} {
  set threads 4
}
set pdk_ref  $env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell

# -----------------------------------------------------------------------------
# Library and process
# -----------------------------------------------------------------------------
read_liberty $pdk_ref/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_lef -tech $pdk_ref/lef/sg13g2_tech.lef
read_lef -library $pdk_ref/lef/sg13g2_stdcell.lef

# The layout flow keeps these cells out, so synthesis does too
set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}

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

# Every module is kept for the per-unit counts, with logic still optimised
# across the borders. A register keeps its polarity, so that the equivalence
# check can pair it with the RTL.
set_keep_hierarchy -all -across
set_design_rules -same_polarity
set_thread_count $threads

# Registers keep their RTL names, and constant or equal ones are not joined.
# Without this the equivalence check has to find partners for several
# hundred merged registers and ends without an answer.
set_register_policy keep
set_keep_registers

read_rtl -top $top -ignore_assertions {*}$sources
read_sdc syn/nsd.sdc

# -----------------------------------------------------------------------------
# Build and report
# -----------------------------------------------------------------------------
synthesize -stages $outdir/stages
report_results > $outdir/results.txt
report_estimate -path_count 20 > $outdir/estimate.txt
report_cell_usage > $outdir/cells.txt
report_checks > $outdir/paths.txt
write_netlist $outdir/$top.v
