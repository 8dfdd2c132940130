set flist $::env(MTH_FLIST)

# READ AND ELABORATE
yosys read_slang -D SYNTHESIS --ignore-assertions --keep-hierarchy -F $flist
yosys hierarchy -check -top mth_top
yosys proc

# LATCHES
# The clock-gate latch is the only one allowed. It holds the enable while the
# clock is high, so the gated clock cannot glitch.
set latches {t:$dlatch t:$adlatch %u t:$dlatchsr %u t:$sr %u t:$_DLATCH_* %u t:$_SR_* %u}
yosys select -list {*}$latches
yosys select -assert-none {*}$latches mth_clk_gate* %n %i

# LOOPS, UNDRIVEN AND MULTIPLY DRIVEN NETS
yosys flatten
yosys check -assert
yosys scc -select
yosys select -assert-none %
