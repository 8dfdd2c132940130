# CLOCK
# 320 MHz, in ps as in the ASAP7 libraries.
set clk_period 3125
create_clock -name core_clock -period $clk_period [get_ports i_clk]

# mth_pwrseq takes the gated control clock as a port of its own. It is a branch
# of i_clk, so it gets the same period and edges, and paths between the two
# clocks are timed as synchronous.
set ctl_port [get_ports -quiet i_ctl_clk]
if {[llength $ctl_port] > 0} {
  create_clock -name ctl_clock -period $clk_period $ctl_port
}

# The uncertainty applies to hold as well, so short register-to-register
# paths such as the lane delay lines get hold buffers.
set_clock_uncertainty 50 [all_clocks]

# INPUTS AND OUTPUTS
# Every other port is timed against core_clock. The budgets assume registered
# logic on the far side, which leaves 60 % of the cycle to the block at an
# input and 70 % at an output.
#
# The earliest input change is bounded for any source. Some ports are driven
# by registers of mth_top that belong to no laid-out unit, so the source is
# taken with no tree of its own, and the bound is the fast-corner clock-to-Q
# of DFFHQx4, the only flop the flow maps (46.2 ps), rounded down. The
# top-level tree must balance the branches behind the clock gates of mth_top
# against those on i_clk at the unit clock pins, with the residual skew inside
# the uncertainty. A unit behind a gate (MTH_GATED_CLOCK from syn/config.mk)
# keeps a further 25 ps for the gate's share of that skew. Outputs have no
# minimum delay, because every path into a unit starts at a register or at a
# block port and so meets the bound already.
set in_max 1250
set in_min 45
if {[info exists ::env(MTH_GATED_CLOCK)] && $::env(MTH_GATED_CLOCK)} {
  set in_min 20
}
set out_max 940
set out_min 0

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay -max $in_max -clock core_clock $data_inputs
set_input_delay -min $in_min -clock core_clock $data_inputs
set_output_delay -max $out_max -clock core_clock $data_outputs
set_output_delay -min $out_min -clock core_clock $data_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 $data_outputs

# RESET AND TEST MODE
# i_rst_n and i_test_mode are ordinary inputs, so they carry the budgets above.
# Their nets reach every register and stay unbuffered until placement repairs
# them. Reports taken before placement set MTH_PRE_PLACE, which leaves their
# paths out and times the data pins only.
if {[info exists ::env(MTH_PRE_PLACE)]} {
  set slow_ports [get_ports -quiet {i_rst_n i_test_mode}]
  if {[llength $slow_ports] > 0} {
    set_false_path -from $slow_ports
  }
}
