# =============================================================================
# steps.sby
# Code steps, bounds and residuals of the controller
# =============================================================================

[tasks]
prove_1 e1
prove_4 e4

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
e1: read_slang -G NUM_ELEMENTS=1 --top nsd_steps_harness nsd_pkg.sv nsd_ctrl_pkg.sv nsd_coef_update_free.sv nsd_ctrl_dac.sv nsd_ctrl_move.sv nsd_ctrl_job.sv nsd_ctrl_watchdog.sv nsd_ctrl_intake.sv nsd_ctrl_status.sv nsd_ctrl_bank.sv nsd_coef_ctrl.sv nsd_steps_harness.sv
e4: read_slang -G NUM_ELEMENTS=4 --top nsd_steps_harness nsd_pkg.sv nsd_ctrl_pkg.sv nsd_coef_update_free.sv nsd_ctrl_dac.sv nsd_ctrl_move.sv nsd_ctrl_job.sv nsd_ctrl_watchdog.sv nsd_ctrl_intake.sv nsd_ctrl_status.sv nsd_ctrl_bank.sv nsd_coef_ctrl.sv nsd_steps_harness.sv
# The front end drives undriven values with x, and optimization would fold
# them to constants. Turn them into free values first, which frees the
# outputs of the update stand-in.
setundef -anyseq
prep -top nsd_steps_harness

[files]
../../rtl/nsd_pkg.sv
../../rtl/nsd_ctrl_pkg.sv
nsd_coef_update_free.sv
../../rtl/nsd_ctrl_dac.sv
../../rtl/nsd_ctrl_move.sv
../../rtl/nsd_ctrl_job.sv
../../rtl/nsd_ctrl_watchdog.sv
../../rtl/nsd_ctrl_intake.sv
../../rtl/nsd_ctrl_status.sv
../../rtl/nsd_ctrl_bank.sv
../../rtl/nsd_coef_ctrl.sv
nsd_steps_harness.sv
