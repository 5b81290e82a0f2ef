# Cover, depth 8. The sched_pre harness reaches the PRE of the watched read while a younger urgent read
# hits the bank with a column pending and none issuable, in every clock of the wait.
[options]
mode cover
depth 8

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D COVER -I include --top sched_issue_harness -G NUM_BANKS=4 -G QUEUE_DEPTH=4 -G ROW_W=1 -G ROW=2 -G ISSUE_BOUND=3 rsd_sched_many.v rsd_sched_count.v rsd_sched_select.v rsd_sched_oldest.v rsd_sched_state.v rsd_sched_pick.v rsd_sched_row.v rsd_sched_group.v rsd_sched_col.v rsd_sched.v rsd_sched_order_props.sv sched_issue_harness.sv
prep -top sched_issue_harness

[files]
include/rsd_defs.vh rtl/include/rsd_defs.vh
rtl/rsd_sched_many.v
rtl/rsd_sched_count.v
rtl/rsd_sched_select.v
rtl/rsd_sched_oldest.v
rtl/rsd_sched_state.v
rtl/rsd_sched_pick.v
rtl/rsd_sched_row.v
rtl/rsd_sched_group.v
rtl/rsd_sched_col.v
rtl/rsd_sched.v
dv/bind/rsd_sched_order_props.sv
dv/formal/sched_issue_harness.sv
