source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# The reset nets are buffered by now, so recovery and removal are timed with
# the data pins.
set sta_recovery_removal_checks_enabled 1

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "SECTION routing"
puts "nets [llength [[ord::get_db_block] getNets]]"
puts "unrouted $unrouted"

# CONSTRAINTS
# Every port must carry its minimum and maximum delay, and every endpoint a
# clock, so a path that no check times cannot pass unseen.
puts "SECTION checks"
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints -multiple_clock \
  -no_clock -loops -generated_clocks

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  puts "SECTION setup $corner"
  report_checks -corner $corner -path_delay max -format slack_only -digits 1
  puts "SECTION hold $corner"
  report_checks -corner $corner -path_delay min -format slack_only -digits 1
}
puts "SECTION worst paths"
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 5 -fields {fanout} -digits 1
  report_checks -path_delay min -corner $corner -group_path_count 5 -fields {fanout} -digits 1
}
puts "SECTION end"
