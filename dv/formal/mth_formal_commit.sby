[options]
mode prove
depth 20

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS mth_pkg.sv mth_ingress.sv mth_correct_coef.sv mth_correct_level.sv mth_correct_skew_lane.sv mth_correct_skew.sv mth_correct.sv mth_formal_commit.sv --top mth_formal_commit
prep -top mth_formal_commit

[files]
../../rtl/mth_pkg.sv
../../rtl/mth_ingress.sv
../../rtl/mth_correct_coef.sv
../../rtl/mth_correct_level.sv
../../rtl/mth_correct_skew_lane.sv
../../rtl/mth_correct_skew.sv
../../rtl/mth_correct.sv
mth_formal_commit.sv
