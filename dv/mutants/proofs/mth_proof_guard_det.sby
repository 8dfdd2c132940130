[options]
mode prove

[engines]
abc scorr; pdr

[script]
read_slang -D SYNTHESIS mth_pkg.sv mth_guard_det_scale.sv mth_guard_det_mac.sv mth_guard_det_quiet.sv mth_guard_det.sv mth_guard_det_gold.sv mth_proof_guard_det.sv --top mth_proof_guard_det
prep -top mth_proof_guard_det
# Out-of-range selects read as x, and the AIGER model takes no x, so they
# read as zero in both copies.
techmap t:$shiftx t:$bmux t:$demux
opt -fast
setundef -zero
# The registers without reset power up at zero in both copies. Starting the
# copies in one state lets scorr pair their registers.
setundef -zero -init

[files]
rtl/mth_pkg.sv
rtl/mth_guard_det_scale.sv
rtl/mth_guard_det_mac.sv
rtl/mth_guard_det_quiet.sv
rtl/mth_guard_det.sv
mth_guard_det_gold.sv build/gold/mth_guard_det.sv
dv/mutants/proofs/mth_proof_guard_det.sv
