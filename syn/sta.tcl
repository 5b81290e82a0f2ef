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

puts "SECTION cells"
puts "cells [llength [get_cells *]]"
puts "macros [llength [get_cells -filter {ref_name =~ fakeregfile*} *]]"
puts "SECTION checks"
check_setup -verbose -no_input_delay -no_output_delay -multiple_clock -no_clock -loops -generated_clocks
puts "SECTION worst slack"
report_worst_slack -max -digits 1
report_tns -digits 1
puts "SECTION worst paths"
report_checks -path_delay max -group_path_count 5 -fields {fanout} -digits 1
puts "SECTION end"
