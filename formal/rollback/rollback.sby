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
e1: read_slang -G NUM_ELEMENTS=1 --top nsd_rollback_harness -F nsd_ctrl_formal.f nsd_coef_update_free.sv nsd_rollback_harness.sv
e4: read_slang -G NUM_ELEMENTS=4 --top nsd_rollback_harness -F nsd_ctrl_formal.f nsd_coef_update_free.sv nsd_rollback_harness.sv
# Undriven values become free values in every cycle, which leaves the update
# arithmetic of the stand-in unconstrained.
setundef -anyseq
prep -top nsd_rollback_harness

[files]
rtl ../../rtl
../common/nsd_ctrl_formal.f
../common/nsd_ctrl_formal.sv
../steps/nsd_coef_update_free.sv
nsd_rollback_harness.sv
