[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS mth_pkg.sv mth_guard_bank.sv mth_formal_bank.sv --top mth_formal_bank
prep -top mth_formal_bank

[files]
../../rtl/mth_pkg.sv
../../rtl/mth_guard_bank.sv
mth_formal_bank.sv
