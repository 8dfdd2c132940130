source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] report_util.tcl]

load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
# Both files come from every completed route, so a missing one fails the run.
set spef $::env(RESULTS_DIR)/6_final.spef
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
foreach needed [list $spef $drc_file] {
  if { ![file exists $needed] } {
    puts "error: $needed is missing"
    exit 1
  }
}
read_spef $spef

set out [open $::env(MTH_SUMMARY) w]
puts $out "Layout of $::env(DESIGN_NAME), build $::env(MTH_BUILD), ASAP7, 320 MHz"
puts $out ""
mth_report_cells $out
set failures {}

# ROUTING
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
set fh [open $drc_file r]
set drc [regexp -all -line {^violation type} [read $fh]]
close $fh
puts $out "Unrouted nets: $unrouted"
puts $out "Router DRC violations: $drc"
if { $unrouted > 0 } { lappend failures "unrouted nets" }
if { $drc > 0 } { lappend failures "router DRC" }
puts $out ""

# FLOPS
# The minimum input delay in syn/constraints.sdc is the clock-to-Q of
# DFFHQx4, so any other register cell fails the layout.
set other_flops 0
foreach inst [$block getInsts] {
  set master [[$inst getMaster] getName]
  if { [string match {DFF*} $master] || [string match {DHL*} $master] ||
       [string match {DLL*} $master] || [string match {SDF*} $master] ||
       [string match {ASYNC*} $master] || [string match {ICG*} $master] } {
    if { $master != "DFFHQx4_ASAP7_75t_R" } {
      incr other_flops
    }
  }
}
puts $out "Registers other than DFFHQx4: $other_flops"
if { $other_flops > 0 } { lappend failures "registers other than DFFHQx4" }
puts $out ""

# CONSTRAINTS
# A register without a clock or an endpoint without a check is never timed,
# so the slacks below would not cover it. Every such pin fails the layout.
set checks {
  unclocked {unclocked register} "Unclocked register pins"
  unconstrained {unconstrained endpoint} "Unconstrained endpoints"
  no_input_delay {set_input_delay} "Inputs without input delay"
  no_output_delay {set_output_delay} "Outputs without output delay"
  loops {loop} "Combinational loops"
}
array set found {}
foreach {name pattern label} $checks {
  set found($name) 0
}
set errors [sta::check_timing_cmd 1 1 0 1 1 1 0]
foreach error $errors {
  set message [lindex $error 0]
  set count 1
  regexp {There (?:is|are) (\d+) } $message -> count
  set known 0
  foreach {name pattern label} $checks {
    if { [string match -nocase "*$pattern*" $message] } {
      incr found($name) $count
      set known 1
      break
    }
  }
  if { !$known } {
    puts $out "Timing check not understood: $message"
    lappend failures "timing check"
  }
}
foreach {name pattern label} $checks {
  puts $out "$label: $found($name)"
  if { $found($name) > 0 } { lappend failures [string tolower $label] }
}
puts $out ""

# TIMING
foreach corner {WC BC} {
  foreach {kind delay} {setup max hold min} {
    # One path a group comes back in group order, so the worst is taken
    # over all of them (core_clock and ctl_clock on mth_pwrseq).
    set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1]
    if { [llength $paths] == 0 } {
      puts $out "Worst $kind slack at $corner: no path"
      continue
    }
    set slack [get_property [lindex $paths 0] slack]
    foreach path [lrange $paths 1 end] {
      set slack [expr {min($slack, [get_property $path slack])}]
    }
    puts $out [format "Worst %s slack at %s: %.1f ps" $kind $corner $slack]
    if { $slack < 0 } { lappend failures "$kind at $corner" }
  }
}
puts $out ""
mth_report_setup $out WC 10 0

if { [llength $failures] == 0 } {
  puts $out "Result: pass"
} else {
  puts $out "Result: fail ([join $failures {, }])"
}
close $out

report_checks -path_delay max -corner WC -group_path_count 5 \
  -fields {fanout cap slew} -digits 1 > $::env(REPORTS_DIR)/pnr_worst_setup.rpt
report_checks -path_delay min -corner BC -group_path_count 5 \
  -fields {fanout cap slew} -digits 1 > $::env(REPORTS_DIR)/pnr_worst_hold.rpt

if { [llength $failures] > 0 } {
  exit 1
}
