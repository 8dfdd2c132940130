# Unit of an instance: the first level of its hierarchical name. Modules too
# small to keep their hierarchy are flattened with "." in the name, and what
# cannot be placed in a unit counts as the top level.
proc mth_unit_of { name } {
  set parts [split $name "/"]
  if { [llength $parts] > 1 } {
    set scopes [split [lindex $parts 0] "."]
  } else {
    set scopes [lrange [split $name "."] 0 end-1]
  }
  foreach scope $scopes {
    if { [string match "u_*" $scope] } {
      return $scope
    }
  }
  return $::env(DESIGN_NAME)
}

# Unit of a timing endpoint, which is an instance pin or a port.
proc mth_unit_of_pin { name } {
  set slash [string last "/" $name]
  if { $slash < 0 } {
    return $::env(DESIGN_NAME)
  }
  return [mth_unit_of [string range $name 0 [expr { $slash - 1 }]]]
}

# CELL COUNT PER UNIT
proc mth_report_cells { out } {
  set block [ord::get_db_block]
  set total 0
  array set count {}
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if { [$master isFiller] || [$master getType] == "CORE_WELLTAP" } {
      continue
    }
    set unit [mth_unit_of [$inst getName]]
    if { ![info exists count($unit)] } {
      set count($unit) 0
    }
    incr count($unit)
    incr total
  }
  puts $out [format "%-24s %8s" "Unit" "Cells"]
  foreach unit [lsort [array names count]] {
    puts $out [format "%-24s %8d" $unit $count($unit)]
  }
  puts $out [format "%-24s %8d" "total" $total]
  puts $out ""
}

# WORST SETUP PATHS
# The worst endpoints overall, then the worst slack of each unit.
proc mth_report_setup { out corner count { with_worst 1 } } {
  set paths [find_timing_paths -path_delay max -corner $corner \
    -group_path_count 100000 -endpoint_path_count 1 -sort_by_slack]
  if { [llength $paths] == 0 } {
    puts $out "No constrained setup path at $corner."
    return
  }

  set worst [get_property [lindex $paths 0] slack]
  set tns 0.0
  set failing 0
  array set unit_worst {}
  foreach path $paths {
    set slack [get_property $path slack]
    if { $slack < 0 } {
      set tns [expr { $tns + $slack }]
      incr failing
    }
    set unit [mth_unit_of_pin [get_full_name [get_property $path endpoint]]]
    if { ![info exists unit_worst($unit)] } {
      set unit_worst($unit) $slack
    }
  }
  if { $with_worst } {
    puts $out [format "Worst setup slack at %s: %.1f ps" $corner $worst]
  }
  puts $out [format "Total negative slack at %s: %.1f ps over %d endpoints" \
    $corner $tns $failing]
  puts $out ""

  puts $out [format "%-24s %12s" "Unit" "Worst slack"]
  foreach unit [lsort [array names unit_worst]] {
    puts $out [format "%-24s %12.1f" $unit $unit_worst($unit)]
  }
  puts $out ""

  puts $out [format "%10s  %-50s  %s" "Slack" "Startpoint" "Endpoint"]
  foreach path [lrange $paths 0 [expr { $count - 1 }]] {
    puts $out [format "%10.1f  %-50s  %s" [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
  }
  puts $out ""
}
