# k-induction, depth 4. rsd_rq_age at QUEUE_DEPTH 4 with two allocation lanes (AXI and RMW reads),
# free allocation with free start ages, release, activity and hold, and limits that are free constants.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I include --top rq_age_harness -G QUEUE_DEPTH=4 -G LANES=2 rsd_rq_age.v rq_age_harness.sv
prep -top rq_age_harness

[files]
include/rsd_defs.vh rtl/include/rsd_defs.vh
rtl/rsd_rq_age.v
dv/formal/rq_age_harness.sv
