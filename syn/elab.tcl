# The hazard and age matrices of the queues unroll past slang's default limit of 4,000 at depth 32.
set read_args [list -f $::env(RTL_LIST) --top $::env(ELAB_TOP) --unroll-limit=100000 {*}$::env(ELAB_PARAMS)]

# Units that are checked on their own are read as black boxes.
foreach module $::env(ELAB_BLACKBOXES) {
  lappend read_args --blackboxed-module $module
}

# Macro libraries are read as black boxes for the ASAP7 RAM mapping.
if {$::env(MACRO_LIBS) ne ""} {
  foreach lib $::env(MACRO_LIBS) {
    yosys read_liberty -lib $lib
  }
  lappend read_args -D RSD_ASAP7_RAM
}

yosys read_slang {*}$read_args
yosys hierarchy -check -top $::env(ELAB_TOP)
yosys proc

# NO LATCHES
set latches [yosys tee -q -s result.string select -list t:\$dlatch t:\$adlatch %u t:\$dlatchsr %u %co:+\[Q\] w:* %i]
if {[string trim $latches] ne ""} {
  puts "ERROR: latches drive these nets:\n$latches"
  exit 1
}

# LOOPS, UNDRIVEN AND MULTIPLY DRIVEN NETS
# Every always block that runs a for loop over a module-level integer leaves a constant final value on
# that integer, so blocks sharing one loop variable look like several drivers of it. Nothing reads
# those integers, so unused wires are removed first, and a net that is read keeps every driver it has.
yosys opt_clean -purge
yosys check -assert
