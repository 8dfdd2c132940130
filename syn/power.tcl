foreach name {MTH_POWER_LIBS MTH_POWER_NETLIST MTH_POWER_UNIT MTH_POWER_SDC MTH_POWER_VCD
              MTH_POWER_SCOPE MTH_POWER_RESULT MTH_POWER_WINDOW MTH_POWER_PULSES} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "error: $name is not set"
    exit 1
  }
}

# DESIGN
foreach lib $::env(MTH_POWER_LIBS) {
  read_liberty $lib
}
read_verilog $::env(MTH_POWER_NETLIST)
link_design $::env(MTH_POWER_UNIT)
read_sdc $::env(MTH_POWER_SDC)

# OpenSTA takes the activity of clock network pins from the clock and not
# from the VCD. A unit behind a clock gate gets the mean period of its
# replayed clock pulses instead, high for half the SDC period as the real
# clock is.
set window $::env(MTH_POWER_WINDOW)
set pulses $::env(MTH_POWER_PULSES)
set clock [get_clocks core_clock]
set period [get_property $clock period]
if {$pulses == 0} {
  puts "error: the clock of $::env(MTH_POWER_UNIT) never pulses in the window"
  exit 1
}
if {$pulses < $window} {
  set high [expr {$period / 2.0}]
  set period [expr {$period * $window / double($pulses)}]
  create_clock -name core_clock -period $period -waveform [list 0 $high] [get_ports i_clk]
}

# The routed netlist has its clock tree, so the clock is propagated as in
# the final reports of the flow.
set_propagated_clock [all_clocks]

set spef [file join [file dirname $::env(MTH_POWER_NETLIST)] 6_final.spef]
if {[file exists $spef]} {
  read_spef $spef
  set spef_read yes
} else {
  puts "power: no SPEF next to the netlist, wire loads come from the placement-free estimate"
  set spef_read no
}

# ACTIVITY
read_vcd -scope $::env(MTH_POWER_SCOPE) $::env(MTH_POWER_VCD)
sta::redirect_string_begin
report_activity_annotation
set annotation [sta::redirect_string_end]
puts $annotation
if {![regexp {vcd\s+(\d+)} $annotation -> vcd_pins]} {
  puts "error: no pin took its activity from $::env(MTH_POWER_VCD)"
  exit 1
}
if {![regexp {unannotated\s+(\d+)} $annotation -> unannotated_pins]} {
  puts "error: report_activity_annotation gave no unannotated count"
  exit 1
}

# REPORTS
report_power

# A gated unit shows whether its clock pins carry the replayed clock.
set clock_pin [lindex [get_pins -hierarchical -quiet -filter "lib_pin_name == CLK" *] 0]
set clock_activity none
if {$clock_pin ne ""} {
  set clock_activity [join [get_property $clock_pin activity] ,]
}

set scene [sta::cmd_scene]
lassign [sta::design_power $scene] internal switching leakage total
set result [open $::env(MTH_POWER_RESULT) w]
puts $result "total_w $total"
puts $result "internal_w $internal"
puts $result "switching_w $switching"
puts $result "leakage_w $leakage"
puts $result "spef $spef_read"
puts $result "vcd_pins $vcd_pins"
puts $result "unannotated_pins $unannotated_pins"
puts $result "clock_period_ps $period"
puts $result "clock_pin_activity $clock_activity"
close $result
