# The gold copy is the unchanged RTL that the mutant runner writes to
# build/gold. Registers without reset start as x in gold and at any value in
# the mutated copy, so every power-up state of the mutant is covered.
[gold]
read_slang -D SYNTHESIS rtl/mth_pkg.sv build/gold/mth_trim.sv --top mth_trim -G M=4
prep -flatten -top mth_trim
memory_map

[gate]
read_slang -D SYNTHESIS rtl/mth_pkg.sv rtl/mth_trim.sv --top mth_trim -G M=4
prep -flatten -top mth_trim
memory_map

# Matched registers become cut points. The acquire-jump enable is kept inside
# the partitions together with the valid chain that loads it before any read.
[match mth_trim]
nodefault
gold-nomatch jump_en_r
gold-nomatch prop_valid_q_r
gold-nomatch round_valid_r
gold-nomatch threshold_valid_r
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
