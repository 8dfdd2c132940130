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

# Matched registers become cut points. The direction of the last track move
# is kept inside the partitions together with its valid bit, because it is
# read only while a last move is remembered.
[match mth_trim]
nodefault
gold-nomatch last_valid_r
gold-nomatch last_valid_pending_r
gold-nomatch last_down_r
gold-nomatch last_down_pending_r
gold-match i_*
gold-match o_*
gold-match *_r

# Induction first, then pdr for the partitions that hold a remembered move.
[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
timeout 150
