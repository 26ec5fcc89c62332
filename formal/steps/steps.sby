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
e1: read_slang -G NUM_ELEMENTS=1 --top nsd_steps_harness -F nsd_ctrl_formal.f nsd_coef_update_free.sv nsd_steps_harness.sv
e4: read_slang -G NUM_ELEMENTS=4 --top nsd_steps_harness -F nsd_ctrl_formal.f nsd_coef_update_free.sv nsd_steps_harness.sv
# The front end drives undriven values with x, and optimization would fold
# them to constants. Turn them into free values first, which frees the
# outputs of the update stand-in.
setundef -anyseq
prep -top nsd_steps_harness

[files]
rtl ../../rtl
../common/nsd_ctrl_formal.f
../common/nsd_ctrl_formal.sv
nsd_coef_update_free.sv
nsd_steps_harness.sv
