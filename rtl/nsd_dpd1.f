nsd_pkg.sv
nsd_sync.sv
nsd_reset_sync.sv
nsd_mul24.sv
nsd_div_radix4.sv
nsd_obs_frontend.sv
nsd_qualifier.sv
nsd_corr.sv
nsd_solver.sv
nsd_coef_update.sv
nsd_coef_ctrl.sv
nsd_sequencer.sv
nsd_spi_slave.sv
nsd_regs.sv
nsd_core.sv
nsd_dpd1.sv
