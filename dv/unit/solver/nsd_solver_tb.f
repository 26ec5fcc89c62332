-F ../../../rtl/nsd_dpd1.f
../../model/nsd_model_loop.c
nsd_solver_stim.c
../../sva/nsd_solver_sva.sv
nsd_solver_tb.sv
