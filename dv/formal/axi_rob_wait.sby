# k-induction, depth 3. rsd_axi_rob at QUEUE_DEPTH 4 and AXI_ID_W 1: a complete head with the drain
# enabled is picked within 11 clocks. Every other assertion of the harness is taken as an assumption,
# so the result holds in every state in which the list lemmas hold. axi_rob checks those lemmas to
# depth 8 only.
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I include --top axi_rob_harness -G QUEUE_DEPTH=4 -G AXI_ID_W=1 rsd_axi_rob.v rsd_axi_formal_props.sv axi_rob_harness.sv
prep -top axi_rob_harness
chformal -assert2assume axi_rob_harness/l_* axi_rob_harness/u_props.a_*
chformal -assume2assert axi_rob_harness/l_wait axi_rob_harness/u_props.a_wait

[files]
include/rsd_defs.vh rtl/include/rsd_defs.vh
rtl/rsd_axi_rob.v
dv/bind/rsd_axi_formal_props.sv
dv/formal/axi_rob_harness.sv
