set libs $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib [concat \
    [glob $libs/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_*.lib.gz] \
    [glob $libs/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib] \
    [glob $libs/fakeregfile_*.lib]] {
  read_liberty $lib
}
read_verilog $::env(NETLIST)

# A cell without a liberty view would drop out of every path through it, so
# linking stops instead of making a black box.
link_design -no_black_boxes $::env(TOP)
read_sdc $::env(SDC)

# Reset nets are buffered only at placement, so recovery and removal checks
# wait for make pnr.
set sta_recovery_removal_checks_enabled 0

# CELLS AND AREA PER UNIT
# Leaf cells are counted under the top-level instance that holds them. Cells of
# the top module itself, and every cell of a flat netlist, go under "-".
set unit_cells [dict create]
set unit_area [dict create]
set unit_macros [dict create]
set cell_area [dict create]
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set name [get_full_name $cell]
  set slash [string first / $name]
  set unit [expr {$slash < 0 ? "-" : [string range $name 0 [expr {$slash - 1}]]}]
  set ref [get_property $cell ref_name]
  if {![dict exists $cell_area $ref]} {
    dict set cell_area $ref [get_property [get_property $cell liberty_cell] area]
  }
  if {![dict exists $unit_cells $unit]} {
    dict set unit_cells $unit 0
    dict set unit_area $unit 0.0
    dict set unit_macros $unit 0
  }
  dict incr unit_cells $unit
  dict set unit_area $unit [expr {[dict get $unit_area $unit] + [dict get $cell_area $ref]}]
  dict incr unit_macros $unit [string match fakeregfile* $ref]
}

puts "SECTION cells"
set total_cells 0
set total_area 0.0
set total_macros 0
dict for {unit count} $unit_cells {
  incr total_cells $count
  set total_area [expr {$total_area + [dict get $unit_area $unit]}]
  incr total_macros [dict get $unit_macros $unit]
}
puts "cells $total_cells"
puts "macros $total_macros"
puts [format "area %.3f" $total_area]
puts "SECTION units"
foreach unit [lsort [dict keys $unit_cells]] {
  set module [expr {$unit eq "-" ? $::env(TOP) : [get_property [get_cells $unit] ref_name]}]
  puts [format "unit %s %s %d %d %.3f" $unit $module [dict get $unit_cells $unit] \
    [dict get $unit_macros $unit] [dict get $unit_area $unit]]
}
puts "SECTION checks"
check_setup -verbose -no_input_delay -no_output_delay -multiple_clock -no_clock -loops -generated_clocks
puts "SECTION worst slack"
report_worst_slack -max -digits 1
report_tns -digits 1
puts "SECTION worst paths"
report_checks -path_delay max -group_path_count 10 -fields {fanout} -digits 1

# Port budgets can hide the worst paths inside the run, so these are listed apart.
puts "SECTION worst register paths"
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count 10 -fields {fanout} -digits 1
puts "SECTION end"
