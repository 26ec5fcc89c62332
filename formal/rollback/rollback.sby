# =============================================================================
# rollback.sby
# Watchdog rollback to the last-good codes
# =============================================================================

[tasks]
prove_1 e1
prove_4 e4

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
e1: read_slang -G NUM_ELEMENTS=1 --top nsd_rollback_harness nsd_pkg.sv nsd_ctrl_pkg.sv nsd_coef_update_free.sv nsd_ctrl_dac.sv nsd_ctrl_move.sv nsd_ctrl_job.sv nsd_ctrl_watchdog.sv nsd_ctrl_intake.sv nsd_ctrl_status.sv nsd_ctrl_bank.sv nsd_coef_ctrl.sv nsd_rollback_harness.sv
e4: read_slang -G NUM_ELEMENTS=4 --top nsd_rollback_harness nsd_pkg.sv nsd_ctrl_pkg.sv nsd_coef_update_free.sv nsd_ctrl_dac.sv nsd_ctrl_move.sv nsd_ctrl_job.sv nsd_ctrl_watchdog.sv nsd_ctrl_intake.sv nsd_ctrl_status.sv nsd_ctrl_bank.sv nsd_coef_ctrl.sv nsd_rollback_harness.sv
# Undriven values become free values in every cycle, which leaves the update
# arithmetic of the stand-in unconstrained.
setundef -anyseq
prep -top nsd_rollback_harness

[files]
../../rtl/nsd_pkg.sv
../../rtl/nsd_ctrl_pkg.sv
../steps/nsd_coef_update_free.sv
../../rtl/nsd_ctrl_dac.sv
../../rtl/nsd_ctrl_move.sv
../../rtl/nsd_ctrl_job.sv
../../rtl/nsd_ctrl_watchdog.sv
../../rtl/nsd_ctrl_intake.sv
../../rtl/nsd_ctrl_status.sv
../../rtl/nsd_ctrl_bank.sv
../../rtl/nsd_coef_ctrl.sv
nsd_rollback_harness.sv
