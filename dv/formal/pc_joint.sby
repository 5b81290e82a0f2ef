# k-induction, depth 4. rsd_rq with its data buffers, rsd_sched and rsd_bank at 4 banks and
# QUEUE_DEPTH 4, connected as in rsd_pc, with the small timing set. Every command on the port is legal,
# the mode and urgent order properties of rsd_sched hold with the queue state of rsd_rq, and the hit bits
# and age matrices of rsd_rq agree with rsd_bank. Refresh, initialization, the channel stop, updates and
# RMW are held off.
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I include --top pc_joint_harness -G NUM_BANKS=4 -G QUEUE_DEPTH=4 -G ROW_W=1 -G AGE_W=4 rsd_sched_many.v rsd_sched_count.v rsd_sched_select.v rsd_sched_oldest.v rsd_sched_state.v rsd_sched_pick.v rsd_sched_row.v rsd_sched_group.v rsd_sched_col.v rsd_sched.v rsd_rq_alloc.v rsd_rq_age.v rsd_rq_hit.v rsd_rq_wrent.v rsd_rq_rdent.v rsd_rq_hazard.v rsd_rq_fwd.v rsd_rq_ret.v rsd_ram_1r1w.v rsd_rq_buf.v rsd_rq.v rsd_bank_timer.v rsd_bank_entry.v rsd_bank.v rsd_bank_formal_props.sv rsd_sched_formal_props.sv rsd_sched_order_props.sv rsd_rq_bank_props.sv pc_joint_harness.sv
prep -top pc_joint_harness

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
rtl/rsd_rq_alloc.v
rtl/rsd_rq_age.v
rtl/rsd_rq_hit.v
rtl/rsd_rq_wrent.v
rtl/rsd_rq_rdent.v
rtl/rsd_rq_hazard.v
rtl/rsd_rq_fwd.v
rtl/rsd_rq_ret.v
rtl/rsd_ram_1r1w.v
rtl/rsd_rq_buf.v
rtl/rsd_rq.v
rtl/rsd_bank_timer.v
rtl/rsd_bank_entry.v
rtl/rsd_bank.v
dv/bind/rsd_bank_formal_props.sv
dv/bind/rsd_sched_formal_props.sv
dv/bind/rsd_sched_order_props.sv
dv/bind/rsd_rq_bank_props.sv
dv/formal/pc_joint_harness.sv
