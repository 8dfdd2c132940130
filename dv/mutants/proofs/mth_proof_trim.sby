[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS mth_pkg.sv mth_trim.sv mth_trim_gold.sv mth_proof_trim.sv --top mth_proof_trim
prep -top mth_proof_trim

[files]
rtl/mth_pkg.sv
rtl/mth_trim.sv
mth_trim_gold.sv build/gold/mth_trim.sv
dv/mutants/proofs/mth_proof_trim.sv
