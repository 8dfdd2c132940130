[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS mth_pkg.sv mth_solve_tab_pkg.sv mth_guard_bank.sv mth_guard_stop.sv mth_guard.sv mth_formal_guard.sv --top mth_formal_guard
prep -top mth_formal_guard

[files]
../../rtl/mth_pkg.sv
../../rtl/mth_solve_tab_pkg.sv
../../rtl/mth_guard_bank.sv
../../rtl/mth_guard_stop.sv
../../rtl/mth_guard.sv
mth_formal_guard.sv
