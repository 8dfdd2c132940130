[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS mth_pkg.sv mth_solve_tab_pkg.sv mth_ingress.sv mth_correct_coef.sv mth_correct_level.sv mth_correct_skew_lane.sv mth_correct_skew.sv mth_correct.sv mth_xcorr.sv mth_solve.sv mth_gainoff.sv mth_guard_det_scale.sv mth_guard_det_mac.sv mth_guard_det_quiet.sv mth_guard_det.sv mth_pwrseq_settle.sv mth_pwrseq.sv mth_formal_order.sv --top mth_formal_order
prep -top mth_formal_order

[files]
../../rtl/mth_pkg.sv
../../rtl/mth_solve_tab_pkg.sv
../../rtl/mth_ingress.sv
../../rtl/mth_correct_coef.sv
../../rtl/mth_correct_level.sv
../../rtl/mth_correct_skew_lane.sv
../../rtl/mth_correct_skew.sv
../../rtl/mth_correct.sv
../../rtl/mth_xcorr.sv
../../rtl/mth_solve.sv
../../rtl/mth_gainoff.sv
../../rtl/mth_guard_det_scale.sv
../../rtl/mth_guard_det_mac.sv
../../rtl/mth_guard_det_quiet.sv
../../rtl/mth_guard_det.sv
../../rtl/mth_pwrseq_settle.sv
../../rtl/mth_pwrseq.sv
mth_formal_order.sv
