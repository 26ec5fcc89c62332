nsd_pkg.sv
nsd_solver_pkg.sv
nsd_reg_pkg.sv
nsd_sync.sv
nsd_reset_sync.sv
nsd_mul24.sv
nsd_div_radix4.sv
nsd_fe_dc_rail.sv
nsd_fe_framer.sv
nsd_fe_phi_scale.sv
nsd_obs_frontend.sv
nsd_qual_log2_table.sv
nsd_qual_log2.sv
nsd_qual_segment.sv
nsd_qual_block.sv
nsd_qual_hist.sv
nsd_qualifier.sv
nsd_corr.sv
nsd_solver_norm.sv
nsd_solver_join.sv
nsd_solver_program.sv
nsd_solver_divide.sv
nsd_solver_group.sv
nsd_solver_fit.sv
nsd_solver_operands.sv
nsd_solver_accumulate.sv
nsd_solver_reference.sv
nsd_solver_control.sv
nsd_solver.sv
nsd_ctrl_pkg.sv
nsd_coef_update.sv
nsd_ctrl_dac.sv
nsd_ctrl_move.sv
nsd_ctrl_job.sv
nsd_ctrl_watchdog.sv
nsd_ctrl_intake.sv
nsd_ctrl_status.sv
nsd_ctrl_bank.sv
nsd_coef_ctrl.sv
nsd_skew_search.sv
nsd_sequencer.sv
nsd_spi_slave.sv
nsd_regs_cfg.sv
nsd_regs_cfg_loop.sv
nsd_regs_status.sv
nsd_regs_events.sv
nsd_regs.sv
nsd_core.sv
nsd_dpd1.sv
