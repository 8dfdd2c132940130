[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS mth_pkg.sv mth_solve_tab_pkg.sv mth_ingress.sv mth_guard_bank.sv mth_guard_stop.sv mth_guard.sv mth_trim.sv mth_formal_handoff.sv --top mth_formal_handoff
prep -top mth_formal_handoff

[files]
../../rtl/mth_pkg.sv
../../rtl/mth_solve_tab_pkg.sv
../../rtl/mth_ingress.sv
../../rtl/mth_guard_bank.sv
../../rtl/mth_guard_stop.sv
../../rtl/mth_guard.sv
../../rtl/mth_trim.sv
mth_formal_handoff.sv
