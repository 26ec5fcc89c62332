-F ../../../rtl/nsd_dpd1.f
../../model/nsd_model_loop.c
nsd_coef_ctrl_tb.sv
