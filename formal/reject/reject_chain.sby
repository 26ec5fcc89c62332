# =============================================================================
# reject_chain.sby
# Rejected windows never produce a solver result
# =============================================================================
# The chain is split at the snapshot hand-off. The upstream task checks the
# hand-off contract on the qualifier and the engine, with the solver's release
# free, to depth 40 from reset. The downstream task assumes that contract,
# with the qualifier and the engine free, and proves by induction that every
# window solve and result comes from a snapshot whose own verdict was an
# accept. The cover task runs the whole chain from reset.
#
# At N = 16 the close report comes too early for an aborted window's verdict
# to pass a closed one. The pass tasks take 32-pair windows with a delay line
# of 4, where it can, to check the contract there to depth 48 and to reach
# such a pass and the verdict that follows it.

[tasks]
upstream
upstream_pass
downstream
cover
cover_pass

[options]
upstream: mode bmc
upstream: depth 40
upstream_pass: mode bmc
upstream_pass: depth 48
downstream: mode prove
downstream: depth 4
cover: mode cover
cover: depth 32
cover: vcd off
cover_pass: mode cover
cover_pass: depth 48
cover_pass: vcd off

[engines]
upstream: abc bmc3
upstream_pass: abc bmc3
downstream: smtbmc yices
cover: smtbmc bitwuzla
cover_pass: smtbmc bitwuzla

[script]
# The arithmetic units are read as black boxes and their outputs become free
# values in every cycle. The histogram and the segment tests only add reasons
# to reject, the solver's arithmetic only picks the status and the time a
# result takes, and its poor-fit reference only picks between a solved window
# and a poor fit, so the free values cover every real outcome. Each half of
# the chain also reads the other half's units as black boxes.
upstream: read_slang --blackboxed-module nsd_qual_hist --blackboxed-module nsd_qual_segment --blackboxed-module nsd_mul24 --blackboxed-module nsd_solver_divide --blackboxed-module nsd_solver_norm --blackboxed-module nsd_solver_group --blackboxed-module nsd_solver_fit --blackboxed-module nsd_solver_operands --blackboxed-module nsd_solver_accumulate --blackboxed-module nsd_solver_reference --blackboxed-module nsd_solver -G LOG2N_LOW=4 -G DOWNSTREAM=0 --top nsd_reject_chain_harness nsd_pkg.sv nsd_solver_pkg.sv nsd_qual_log2_table.sv nsd_qual_log2.sv nsd_qual_segment.sv nsd_qual_hist.sv nsd_qual_block.sv nsd_qualifier.sv nsd_corr.sv nsd_mul24.sv nsd_div_radix4.sv nsd_solver_divide.sv nsd_solver_fit.sv nsd_solver_group.sv nsd_solver_norm.sv nsd_solver_program.sv nsd_solver_join.sv nsd_solver_operands.sv nsd_solver_accumulate.sv nsd_solver_reference.sv nsd_solver_control.sv nsd_solver.sv nsd_reject_chain_harness.sv
upstream_pass: read_slang --blackboxed-module nsd_qual_hist --blackboxed-module nsd_qual_segment --blackboxed-module nsd_mul24 --blackboxed-module nsd_solver_divide --blackboxed-module nsd_solver_norm --blackboxed-module nsd_solver_group --blackboxed-module nsd_solver_fit --blackboxed-module nsd_solver_operands --blackboxed-module nsd_solver_accumulate --blackboxed-module nsd_solver_reference --blackboxed-module nsd_solver -G LOG2N_LOW=5 -G DOWNSTREAM=0 --top nsd_reject_chain_harness nsd_pkg.sv nsd_solver_pkg.sv nsd_qual_log2_table.sv nsd_qual_log2.sv nsd_qual_segment.sv nsd_qual_hist.sv nsd_qual_block.sv nsd_qualifier.sv nsd_corr.sv nsd_mul24.sv nsd_div_radix4.sv nsd_solver_divide.sv nsd_solver_fit.sv nsd_solver_group.sv nsd_solver_norm.sv nsd_solver_program.sv nsd_solver_join.sv nsd_solver_operands.sv nsd_solver_accumulate.sv nsd_solver_reference.sv nsd_solver_control.sv nsd_solver.sv nsd_reject_chain_harness.sv
cover_pass: read_slang --blackboxed-module nsd_qual_hist --blackboxed-module nsd_qual_segment --blackboxed-module nsd_mul24 --blackboxed-module nsd_solver_divide --blackboxed-module nsd_solver_norm --blackboxed-module nsd_solver_group --blackboxed-module nsd_solver_fit --blackboxed-module nsd_solver_operands --blackboxed-module nsd_solver_accumulate --blackboxed-module nsd_solver_reference --blackboxed-module nsd_solver -G LOG2N_LOW=5 -G DOWNSTREAM=0 -G COVER_OVERTAKE=1 --top nsd_reject_chain_harness nsd_pkg.sv nsd_solver_pkg.sv nsd_qual_log2_table.sv nsd_qual_log2.sv nsd_qual_segment.sv nsd_qual_hist.sv nsd_qual_block.sv nsd_qualifier.sv nsd_corr.sv nsd_mul24.sv nsd_div_radix4.sv nsd_solver_divide.sv nsd_solver_fit.sv nsd_solver_group.sv nsd_solver_norm.sv nsd_solver_program.sv nsd_solver_join.sv nsd_solver_operands.sv nsd_solver_accumulate.sv nsd_solver_reference.sv nsd_solver_control.sv nsd_solver.sv nsd_reject_chain_harness.sv
downstream: read_slang --blackboxed-module nsd_qual_hist --blackboxed-module nsd_qual_segment --blackboxed-module nsd_mul24 --blackboxed-module nsd_solver_divide --blackboxed-module nsd_solver_norm --blackboxed-module nsd_solver_group --blackboxed-module nsd_solver_fit --blackboxed-module nsd_solver_operands --blackboxed-module nsd_solver_accumulate --blackboxed-module nsd_solver_reference --blackboxed-module nsd_qualifier --blackboxed-module nsd_corr -G LOG2N_LOW=4 -G DOWNSTREAM=1 --top nsd_reject_chain_harness nsd_pkg.sv nsd_solver_pkg.sv nsd_qual_log2_table.sv nsd_qual_log2.sv nsd_qual_segment.sv nsd_qual_hist.sv nsd_qual_block.sv nsd_qualifier.sv nsd_corr.sv nsd_mul24.sv nsd_div_radix4.sv nsd_solver_divide.sv nsd_solver_fit.sv nsd_solver_group.sv nsd_solver_norm.sv nsd_solver_program.sv nsd_solver_join.sv nsd_solver_operands.sv nsd_solver_accumulate.sv nsd_solver_reference.sv nsd_solver_control.sv nsd_solver.sv nsd_reject_chain_harness.sv
cover: read_slang --blackboxed-module nsd_qual_hist --blackboxed-module nsd_qual_segment --blackboxed-module nsd_mul24 --blackboxed-module nsd_solver_divide --blackboxed-module nsd_solver_norm --blackboxed-module nsd_solver_group --blackboxed-module nsd_solver_fit --blackboxed-module nsd_solver_operands --blackboxed-module nsd_solver_accumulate --blackboxed-module nsd_solver_reference -G LOG2N_LOW=4 -G DOWNSTREAM=0 --top nsd_reject_chain_harness nsd_pkg.sv nsd_solver_pkg.sv nsd_qual_log2_table.sv nsd_qual_log2.sv nsd_qual_segment.sv nsd_qual_hist.sv nsd_qual_block.sv nsd_qualifier.sv nsd_corr.sv nsd_mul24.sv nsd_div_radix4.sv nsd_solver_divide.sv nsd_solver_fit.sv nsd_solver_group.sv nsd_solver_norm.sv nsd_solver_program.sv nsd_solver_join.sv nsd_solver_operands.sv nsd_solver_accumulate.sv nsd_solver_reference.sv nsd_solver_control.sv nsd_solver.sv nsd_reject_chain_harness.sv
cutpoint -blackbox
# The window sums, the products and logarithms behind them, and the
# qualifier's limit results only feed data and the accept flag.
~downstream: cutpoint w:u_corr.sums w:u_corr.*_term_s5 w:u_corr.cube_* w:u_qualifier.sums w:u_qualifier.fail_* w:u_qualifier.u_block.log2_x w:u_qualifier.u_block.log2_y
setundef -anyseq
prep -top nsd_reject_chain_harness

[files]
../../rtl/nsd_pkg.sv
../../rtl/nsd_solver_pkg.sv
../../rtl/nsd_qual_log2_table.sv
../../rtl/nsd_qual_log2.sv
../../rtl/nsd_qual_segment.sv
../../rtl/nsd_qual_hist.sv
../../rtl/nsd_qual_block.sv
../../rtl/nsd_qualifier.sv
../../rtl/nsd_corr.sv
../../rtl/nsd_mul24.sv
../../rtl/nsd_div_radix4.sv
../../rtl/nsd_solver_divide.sv
../../rtl/nsd_solver_fit.sv
../../rtl/nsd_solver_group.sv
../../rtl/nsd_solver_norm.sv
../../rtl/nsd_solver_program.sv
../../rtl/nsd_solver_join.sv
../../rtl/nsd_solver_operands.sv
../../rtl/nsd_solver_accumulate.sv
../../rtl/nsd_solver_reference.sv
../../rtl/nsd_solver_control.sv
../../rtl/nsd_solver.sv
nsd_reject_chain_harness.sv
