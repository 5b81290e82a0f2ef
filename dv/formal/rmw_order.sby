# k-induction, depth 12. rsd_rmw at QUEUE_DEPTH 4 with a free read-queue side.
[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I include --top rmw_order_harness -G QUEUE_DEPTH=4 -G COPY_BOUND=4 rsd_rmw.v rsd_rmw_formal_props.sv rmw_order_harness.sv
prep -top rmw_order_harness

[files]
include/rsd_defs.vh rtl/include/rsd_defs.vh
rtl/rsd_rmw.v
dv/bind/rsd_rmw_formal_props.sv
dv/formal/rmw_order_harness.sv
