[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS mth_pkg.sv mth_guard_bank.sv mth_guard_bank_gold.sv mth_guard.sv mth_proof_guard_bank.sv --top mth_proof_guard_bank
prep -top mth_proof_guard_bank

[files]
rtl/mth_pkg.sv
rtl/mth_guard_bank.sv
mth_guard_bank_gold.sv build/gold/mth_guard_bank.sv
rtl/mth_guard.sv
dv/mutants/proofs/mth_proof_guard_bank.sv
