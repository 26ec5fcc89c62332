# Reachability of a drain with one solve and one job
[options]
mode cover
depth 48

[engines]
smtbmc yices

[script]
read_slang nsd_pkg.sv nsd_reg_pkg.sv nsd_sequencer.sv nsd_hold_harness.sv --top nsd_hold_harness
prep -top nsd_hold_harness

[files]
../../rtl/nsd_pkg.sv
../../rtl/nsd_reg_pkg.sv
../../rtl/nsd_sequencer.sv
nsd_hold_harness.sv
