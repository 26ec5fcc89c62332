# =============================================================================
# bank.sby
# Bank writes only while the switch has settled on the element
# =============================================================================

[tasks]
results
centre

[options]
results: mode prove
results: depth 8
# A centre that loads while another element is observed is first reached
# after 16 cycles, so a bounded run to depth 24 repeats the property beside
# the induction.
centre: mode bmc
centre: depth 24

[engines]
smtbmc yices

[script]
results: read_slang -G NUM_ELEMENTS=4 --top nsd_bank_harness -F nsd_ctrl_formal.f nsd_coef_update_timed.sv nsd_bank_harness.sv
centre: read_slang -G NUM_ELEMENTS=4 --top nsd_bank_harness -F nsd_ctrl_formal.f nsd_coef_update_timed.sv nsd_bank_harness.sv
# Undriven values become free values in every cycle, which leaves the update
# arithmetic and the results unconstrained.
setundef -anyseq
prep -top nsd_bank_harness

[files]
rtl ../../rtl
../common/nsd_ctrl_formal.f
../common/nsd_ctrl_formal.sv
nsd_coef_update_timed.sv
nsd_bank_harness.sv
