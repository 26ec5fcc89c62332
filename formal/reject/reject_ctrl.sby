# =============================================================================
# reject_ctrl.sby
# Controller use of window results that were not solved
# =============================================================================

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -G NUM_ELEMENTS=4 --top nsd_reject_ctrl_harness nsd_pkg.sv nsd_ctrl_pkg.sv nsd_coef_update_timed.sv nsd_ctrl_dac.sv nsd_ctrl_move.sv nsd_ctrl_job.sv nsd_ctrl_watchdog.sv nsd_ctrl_intake.sv nsd_ctrl_status.sv nsd_ctrl_bank.sv nsd_coef_ctrl.sv nsd_reject_ctrl_harness.sv
# Undriven values become free values in every cycle, which leaves the update
# arithmetic and the results unconstrained.
setundef -anyseq
prep -top nsd_reject_ctrl_harness

[files]
../../rtl/nsd_pkg.sv
../../rtl/nsd_ctrl_pkg.sv
../bank/nsd_coef_update_timed.sv
../../rtl/nsd_ctrl_dac.sv
../../rtl/nsd_ctrl_move.sv
../../rtl/nsd_ctrl_job.sv
../../rtl/nsd_ctrl_watchdog.sv
../../rtl/nsd_ctrl_intake.sv
../../rtl/nsd_ctrl_status.sv
../../rtl/nsd_ctrl_bank.sv
../../rtl/nsd_coef_ctrl.sv
nsd_reject_ctrl_harness.sv
