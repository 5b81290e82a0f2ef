# Bounded, depth 8. rsd_axi_rob at QUEUE_DEPTH 4 and AXI_ID_W 1 with a free queue and drain side.
# Checks the properties and the list lemmas of the harness. k-induction with these lemmas did not finish
# in five minutes, so this job stays bounded.
[options]
mode bmc
depth 8

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I include --top axi_rob_harness -G QUEUE_DEPTH=4 -G AXI_ID_W=1 rsd_axi_rob.v rsd_axi_formal_props.sv axi_rob_harness.sv
prep -top axi_rob_harness

[files]
include/rsd_defs.vh rtl/include/rsd_defs.vh
rtl/rsd_axi_rob.v
dv/bind/rsd_axi_formal_props.sv
dv/formal/axi_rob_harness.sv
