set libs $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib [concat \
    [glob $libs/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_*.lib.gz] \
    [glob $libs/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib] \
    [glob $libs/fakeregfile_*.lib]] {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design rsd_hbmc
read_sdc $::env(SDC)

# Reset nets are buffered only at placement, so recovery and removal checks
# wait for make pnr.
set sta_recovery_removal_checks_enabled 0

puts "SECTION cells"
puts "cells [llength [get_cells *]]"
puts "macros [llength [get_cells -filter {ref_name =~ fakeregfile*} *]]"
puts "SECTION worst slack"
report_worst_slack -max -digits 1
report_tns -digits 1
puts "SECTION worst paths"
report_checks -path_delay max -group_path_count 5 -digits 1
puts "SECTION end"
