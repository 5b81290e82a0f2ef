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
