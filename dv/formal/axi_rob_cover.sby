# Cover, depth 10. The axi_rob harness reaches a link behind a tail picked in the same clock, a pick
# that passes the head on, an error pick, every error slot in use, two lists of three, a list of six
# and a complete head that waits three clocks.
[options]
mode cover
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D COVER -I include --top axi_rob_harness -G QUEUE_DEPTH=4 -G AXI_ID_W=1 rsd_axi_rob_select.v rsd_axi_rob.v rsd_axi_formal_props.sv axi_rob_harness.sv
prep -top axi_rob_harness

[files]
include/rsd_defs.vh rtl/include/rsd_defs.vh
rtl/rsd_axi_rob_select.v
rtl/rsd_axi_rob.v
dv/bind/rsd_axi_formal_props.sv
dv/formal/axi_rob_harness.sv
