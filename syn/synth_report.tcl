source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] report_util.tcl]

load_design 1_synth.odb 1_synth.sdc

# Read the constraints again with the pre-placement rule, which drops the
# unbuffered reset and test-mode nets.
set ::env(MTH_PRE_PLACE) 1
read_sdc $::env(SDC_FILE)

set out [open $::env(MTH_SUMMARY) w]
puts $out "Synthesis of $::env(DESIGN_NAME), build $::env(MTH_BUILD), ASAP7"
puts $out "Setup at the WC corner, 320 MHz, before placement (ideal clock, no wires)."
puts $out "Paths from i_rst_n and i_test_mode are not timed before placement."
puts $out ""
mth_report_cells $out
mth_report_setup $out WC 10
close $out

# Full paths of the worst endpoints
report_checks -path_delay max -corner WC -group_path_count 5 \
  -fields {fanout cap slew} -digits 1 > $::env(REPORTS_DIR)/synth_worst_setup.rpt
