# The gold copy is the unchanged RTL that the mutant runner writes to
# build/gold. Registers without reset start as x in gold and at any value in
# the mutated copy, so every power-up state of the mutant is covered.
[gold]
read_slang -D SYNTHESIS rtl/mth_pkg.sv rtl/mth_guard_det_scale.sv rtl/mth_guard_det_mac.sv rtl/mth_guard_det_quiet.sv build/gold/mth_guard_det.sv --top mth_guard_det -G M=4
prep -flatten -top mth_guard_det
memory_map

[gate]
read_slang -D SYNTHESIS rtl/mth_pkg.sv rtl/mth_guard_det_scale.sv rtl/mth_guard_det_mac.sv rtl/mth_guard_det_quiet.sv rtl/mth_guard_det.sv --top mth_guard_det -G M=4
prep -flatten -top mth_guard_det
memory_map

# The count operand register is kept inside the partitions of the frame
# balance, together with the valid and pass registers of the walk stage,
# which decide when it is read.
[match mth_guard_det]
nodefault
gold-nomatch sel_cnt_r
gold-nomatch sel_valid_r
gold-nomatch sel_pass_r
gold-match i_*
gold-match o_*
gold-match *_r

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
timeout 150
