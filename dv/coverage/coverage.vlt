`verilator_config

// Only the RTL and the cover points are measured, so the testbench carries no
// line counters and runs faster.
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/tests/*"
coverage_off -file "*dv/cmodel/*"
coverage_off -file "*dv/models/*"
coverage_off -file "*_checker.sv"
coverage_off -file "*tb_top.sv"
