[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS mth_pkg.sv mth_ingress.sv mth_pwrseq_settle.sv mth_pwrseq.sv mth_formal_entry.sv --top mth_formal_entry
prep -top mth_formal_entry

[files]
../../rtl/mth_pkg.sv
../../rtl/mth_ingress.sv
../../rtl/mth_pwrseq_settle.sv
../../rtl/mth_pwrseq.sv
mth_formal_entry.sv
