-F ../../../rtl/nsd_dpd1.f
../../model/nsd_model_loop.c
../../sva/nsd_coef_ctrl_sva.sv
nsd_coef_ctrl_tb.sv
