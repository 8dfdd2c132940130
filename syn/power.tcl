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

# CLOCKS
# OpenSTA takes the activity of clock network pins from the clock and not
# from the VCD. A clock behind a gate gets the mean period of its replayed
# pulses instead, high for half the SDC period as the real clock is. A clock
# other than core_clock that never pulses in the window is removed, so that
# its pins take their activity from the VCD, where they stay low.
set window $::env(MTH_POWER_WINDOW)
array set pulses $::env(MTH_POWER_PULSES)
set clocks {}
foreach clock [all_clocks] {
  set name [get_name $clock]
  set sources [get_property $clock sources]
  if {[llength $sources] != 1} {
    puts "error: clock $name has [llength $sources] sources, not one port"
    exit 1
  }
  set port [get_full_name [lindex $sources 0]]
  if {![info exists pulses($port)]} {
    puts "error: clock $name on $port was not replayed as a clock of $::env(MTH_POWER_UNIT)"
    exit 1
  }
  set pin [lindex [all_registers -clock $name -clock_pins] 0]
  lappend clocks [list $name $port [get_property $clock period] $pin]
}

set idle {}
foreach entry $clocks {
  lassign $entry name port period
  set count $pulses($port)
  if {$count == 0 && $name eq "core_clock"} {
    puts "error: core_clock of $::env(MTH_POWER_UNIT) never pulses in the window"
    exit 1
  }
  if {$count == 0} {
    delete_clock [get_clocks $name]
    lappend idle $port
    set periods($port) idle
  } elseif {$count < $window} {
    set high [expr {$period / 2.0}]
    set periods($port) [expr {$period * $window / double($count)}]
    create_clock -name $name -period $periods($port) -waveform [list 0 $high] [get_ports $port]
  } else {
    set periods($port) $period
  }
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
puts $result "idle_clocks [expr {[llength $idle] ? [join $idle ,] : "none"}]"

# Each clock shows whether its register clock pins carry the replayed clock.
foreach entry $clocks {
  lassign $entry name port period pin
  set activity none
  if {$pin ne ""} {
    set activity [join [get_property $pin activity] ,]
  }
  puts $result "clock_period_ps_$port $periods($port)"
  puts $result "clock_pin_activity_$port $activity"
}
close $result
