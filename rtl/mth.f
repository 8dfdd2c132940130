mth_pkg.sv
mth_deriv_coef_pkg.sv
mth_solve_tab_pkg.sv
mth_clk_gate.sv
mth_ingress.sv
mth_correct_coef.sv
mth_correct_level.sv
mth_correct_skew_lane.sv
mth_correct_skew.sv
mth_correct.sv
mth_deriv_lane.sv
mth_deriv.sv
mth_xcorr.sv
mth_solve.sv
mth_gainoff.sv
mth_guard_det_scale.sv
mth_guard_det_mac.sv
mth_guard_det_quiet.sv
mth_guard_det.sv
mth_trim.sv
mth_guard_bank.sv
mth_guard_stop.sv
mth_guard.sv
mth_pwrseq_settle.sv
mth_pwrseq.sv
mth_regs_status.sv
mth_regs_config.sv
mth_regs.sv
mth_top.sv
