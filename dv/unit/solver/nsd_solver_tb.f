-F ../../../rtl/nsd_dpd1.f
../../model/nsd_model_loop.c
nsd_solver_tb.sv
