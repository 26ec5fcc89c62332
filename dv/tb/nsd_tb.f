-F ../../rtl/nsd_dpd1.f
../../rtl/nsd_dpd4.sv
+incdir+.
+define+NSD_TB_LOOP_TESTS
+define+NSD_TB_REGS_TESTS
../model/nsd_regs_check.c
nsd_tb_spi_timed.sv
+define+NSD_TB_DEFENCE_TESTS
+define+NSD_TB_ELEMENT_TESTS
+define+NSD_TB_TARGET_TESTS
+define+NSD_TB_ELEM_TARGET_TESTS
../sva/nsd_obs_frontend_sva.sv
../sva/nsd_qualifier_sva.sv
../sva/nsd_corr_sva.sv
../sva/nsd_coef_ctrl_sva.sv
../sva/nsd_sequencer_sva.sv
../sva/nsd_regs_sva.sv
../sva/nsd_solver_sva.sv
../sva/nsd_skew_search_sva.sv
../sva/nsd_formal_props_sva.sv
../sva/nsd_plan_cov.sv
../model/nsd_plant.c
../model/nsd_model_obs.c
../model/nsd_model_loop.c
../model/nsd_random.c
../model/nsd_model_cycle.c
nsd_tb_pkg.sv
nsd_tb_spi.sv
nsd_obs_checker.sv
nsd_loop_checker.sv
nsd_defence_checker.sv
nsd_twin_checker.sv
nsd_elem_checker.sv
nsd_tb.sv
