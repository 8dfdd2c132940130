# Power of the synthesized block with register activity from an RTL simulation.

foreach name {MTH_POWER_LIBS MTH_POWER_NETLIST MTH_POWER_SDC MTH_POWER_ACTIVITY
              MTH_POWER_SUMMARY} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "error: $name is not set"
    exit 1
  }
}

# Unit groups of the requirement, by instance under mth_top
set groups {
  estimator {u_xcorr u_gainoff u_guard_det}
  solver {u_solve}
  guard {u_guard}
  trim {u_trim}
}

# DESIGN
foreach lib $::env(MTH_POWER_LIBS) {
  read_liberty $lib
}
read_verilog $::env(MTH_POWER_NETLIST)
link_design mth_top
read_sdc $::env(MTH_POWER_SDC)

# ACTIVITY TABLE
# One line per simulated bit: netlist-style path, toggles per clock cycle and
# duty. The header line gives the number of recorded cycles.
set activity [dict create]
set cycles 0
set table [open $::env(MTH_POWER_ACTIVITY)]
while {[gets $table line] >= 0} {
  if {[regexp {^# cycles ([0-9]+)} $line -> count]} {
    set cycles $count
    continue
  }
  if {[llength $line] != 3} {
    puts "error: activity line not understood: $line"
    exit 1
  }
  dict set activity [lindex $line 0] [lrange $line 1 2]
}
close $table
if {$cycles == 0 || [dict size $activity] == 0} {
  puts "error: $::env(MTH_POWER_ACTIVITY) holds no activity"
  exit 1
}

set period [get_property [get_clocks core_clock] period]

proc annotate_pin {pin toggles duty} {
  set_power_activity -pins $pin -activity $toggles -duty [expr {min(1.0, max(0.0, $duty))}]
}

# INPUT PORTS
# The clock keeps its SDC waveform.
set ports_total 0
set ports_hit 0
foreach port [all_inputs -no_clocks] {
  foreach bit [get_full_name $port] {
    incr ports_total
    if {[dict exists $activity $bit]} {
      lassign [dict get $activity $bit] toggles duty
      set_power_activity -input_ports $port -activity $toggles \
        -duty [expr {min(1.0, max(0.0, $duty))}]
      incr ports_hit
    }
  }
}

# REGISTERS
# Synthesis names a flop after its register bit with a cell type suffix
# (state_r[3]$_SDFF_PN0_), and a flattened submodule adds its instance path
# with dots. Stripping both gives the path of the simulated bit.
set flops_total 0
set flops_hit 0
set missed {}
foreach cell [get_cells -hierarchical *] {
  set ref [get_property $cell ref_name]
  if {![regexp {^(DFF|DHL|DLL|SDF|ASYNC_DFF)} $ref]} {
    continue
  }
  incr flops_total
  set name [get_full_name $cell]
  set top_instance [lindex [split $name /.] 0]
  if {![info exists first_flop($top_instance)]} {
    set first_flop($top_instance) $cell
  }
  lappend flops_of($top_instance) $cell
  regsub {\$_[A-Z0-9_]+_$} $name {} key
  set key [string map {\\ {} . /} $key]
  if {![dict exists $activity $key]} {
    if {[llength $missed] < 20} {
      lappend missed $name
    }
    continue
  }
  lassign [dict get $activity $key] toggles duty
  foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
    if {[get_property $pin lib_pin_name] in {QN}} {
      annotate_pin $pin $toggles [expr {1.0 - $duty}]
    } else {
      annotate_pin $pin $toggles $duty
    }
  }
  incr flops_hit
}

# A netlist whose flops mostly miss the table was not built from this RTL.
if {$flops_hit < 0.95 * $flops_total} {
  puts "error: only $flops_hit of $flops_total flops match a simulated register bit"
  exit 1
}

# NAMED NETS
# A net that keeps an RTL name takes that signal's activity at its driver,
# which restarts the propagation from simulated values there.
set nets_total 0
set nets_hit 0
foreach net [get_nets -hierarchical *] {
  incr nets_total
  set key [string map {\\ {} . /} [get_full_name $net]]
  if {![dict exists $activity $key]} {
    continue
  }
  lassign [dict get $activity $key] toggles duty
  foreach pin [get_pins -quiet -of_objects $net -filter "direction == output"] {
    if {[get_property $pin is_hierarchical]} {
      continue
    }
    if {[regexp {^(DFF|DHL|DLL|SDF|ASYNC_DFF|ICG)} [get_property [get_cells -of_objects $pin] ref_name]]} {
      continue
    }
    annotate_pin $pin $toggles $duty
    incr nets_hit
  }
}

# REPORTS
report_power
report_activity_annotation

set scene [sta::cmd_scene]
lassign [sta::design_power $scene] total_internal total_switching total_leakage total
set summary [open $::env(MTH_POWER_SUMMARY) w]
puts $summary "cycles $cycles"
puts $summary "period_ps $period"
puts $summary "input_bits $ports_hit of $ports_total"
puts $summary "flops $flops_hit of $flops_total"
puts $summary "named_net_drivers $nets_hit of $nets_total nets"
puts $summary [format "total_w %.4e internal %.4e switching %.4e leakage %.4e" \
  $total $total_internal $total_switching $total_leakage]

# Clock gates, and the clock pin of one flop per group, show whether the
# gated clocks carry their simulated duty.
foreach cell [get_cells -hierarchical -filter "ref_name =~ ICG*" *] {
  set power [lindex [sta::instance_power $cell $scene] 3]
  foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
    puts $summary [format "gate %s %.4e activity %s" [get_full_name $pin] $power \
      [get_property $pin activity]]
  }
}
foreach {group instances} $groups {
  set first [lindex $instances 0]
  if {[info exists first_flop($first)]} {
    set pin [get_pins -of_objects $first_flop($first) -filter "lib_pin_name == CLK"]
    puts $summary "clock_pin $group [get_full_name $pin] [get_property $pin activity]"
  }
}

# A unit that synthesis flattened into mth_top has no instance of its own,
# so its cells are summed by their name prefix (u_trim.).
proc unit_power {name scene} {
  set inst [get_cells -quiet $name]
  if {[llength $inst] == 1 && [get_property $inst is_hierarchical]} {
    return [sta::instance_power $inst $scene]
  }
  set sum {0.0 0.0 0.0 0.0}
  set count 0
  foreach cell [get_cells -quiet "$name.*"] {
    set sum [lmap a $sum b [sta::instance_power $cell $scene] {expr {$a + $b}}]
    incr count
  }
  if {$count == 0} {
    puts "error: no instance $name in the netlist"
    exit 1
  }
  return $sum
}

set share_sum 0.0
foreach {group instances} $groups {
  set group_power 0.0
  foreach name $instances {
    lassign [unit_power $name $scene] internal switching leakage power
    set register_power 0.0
    if {[info exists flops_of($name)]} {
      foreach flop $flops_of($name) {
        set register_power [expr {$register_power + [lindex [sta::instance_power $flop $scene] 3]}]
      }
    }
    puts $summary [format "instance %s %.4e internal %.4e switching %.4e leakage %.4e flops %.4e" \
      $name $power $internal $switching $leakage $register_power]
    set group_power [expr {$group_power + $power}]
  }
  set share [expr {$group_power / $total}]
  set share_sum [expr {$share_sum + $share}]
  puts $summary [format "group %s %.4e share %.4f" $group $group_power $share]
}
puts $summary [format "groups_share %.4f" $share_sum]

# REGISTER SHARE
# Flop power rests on simulated activity alone (data, clock-gate duty), so
# the groups' share of it does not depend on the propagation.
set flops_power 0.0
set groups_flops_power 0.0
set group_units [concat {*}[dict values $groups]]
foreach top [array names flops_of] {
  set top_power 0.0
  foreach flop $flops_of($top) {
    set top_power [expr {$top_power + [lindex [sta::instance_power $flop $scene] 3]}]
  }
  set flops_power [expr {$flops_power + $top_power}]
  if {$top in $group_units} {
    set groups_flops_power [expr {$groups_flops_power + $top_power}]
  }
}
puts $summary [format "flops_w %.4e groups %.4e share %.4f" $flops_power $groups_flops_power \
  [expr {$groups_flops_power / $flops_power}]]

# PROPAGATION CHECK
# A zero-delay simulation toggles a net at most once per cycle. Cell outputs
# above that rate, by top-level instance, show where the propagated activity
# is not credible.
set limit [expr {1.0 / ($period * 1e-12)}]
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set top [lindex [split [get_full_name $cell] /.] 0]
  if {![info exists outputs($top)]} {
    set outputs($top) 0
    set fast($top) 0
  }
  foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
    incr outputs($top)
    if {[lindex [get_property $pin activity] 0] > $limit} {
      incr fast($top)
    }
  }
}
foreach top [lsort [array names outputs]] {
  if {$fast($top) > 0} {
    puts $summary "above_one_toggle $top $fast($top) of $outputs($top) outputs"
  }
}
close $summary

puts "power: flops annotated $flops_hit of $flops_total, input bits $ports_hit of $ports_total"
foreach name $missed {
  puts "power: no simulated bit for $name"
}
report_power -instances [get_cells -filter "is_hierarchical == 1" *]
