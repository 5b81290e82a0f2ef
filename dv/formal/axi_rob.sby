# k-induction, depth 1. rsd_axi_rob at QUEUE_DEPTH 4 and AXI_ID_W 1 with a free queue and drain side.
# The properties and the list lemmas of the property module are combinational assertions, so one step
# closes the induction. Yices did not finish that step in seven minutes, and Bitwuzla takes one to two.
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I include --top axi_rob_harness -G QUEUE_DEPTH=4 -G AXI_ID_W=1 rsd_axi_rob_select.v rsd_axi_rob.v rsd_axi_formal_props.sv axi_rob_harness.sv
prep -top axi_rob_harness

[files]
include/rsd_defs.vh rtl/include/rsd_defs.vh
rtl/rsd_axi_rob_select.v
rtl/rsd_axi_rob.v
dv/bind/rsd_axi_formal_props.sv
dv/formal/axi_rob_harness.sv
