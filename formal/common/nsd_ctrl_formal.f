rtl/nsd_pkg.sv
rtl/nsd_ctrl_pkg.sv
rtl/nsd_ctrl_dac.sv
rtl/nsd_ctrl_move.sv
rtl/nsd_ctrl_job.sv
rtl/nsd_ctrl_watchdog.sv
rtl/nsd_ctrl_intake.sv
rtl/nsd_ctrl_status.sv
rtl/nsd_ctrl_bank.sv
rtl/nsd_coef_ctrl.sv
nsd_ctrl_formal.sv
