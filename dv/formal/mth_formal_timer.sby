[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS mth_pkg.sv mth_ingress.sv mth_formal_timer.sv --top mth_formal_timer
prep -top mth_formal_timer

[files]
../../rtl/mth_pkg.sv
../../rtl/mth_ingress.sv
mth_formal_timer.sv
