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
read_slang -G NUM_ELEMENTS=4 --top nsd_reject_ctrl_harness -F nsd_ctrl_formal.f nsd_coef_update_timed.sv nsd_reject_ctrl_harness.sv
# Undriven values become free values in every cycle, which leaves the update
# arithmetic and the results unconstrained.
setundef -anyseq
prep -top nsd_reject_ctrl_harness

[files]
rtl ../../rtl
../common/nsd_ctrl_formal.f
../common/nsd_ctrl_formal.sv
../bank/nsd_coef_update_timed.sv
nsd_reject_ctrl_harness.sv
