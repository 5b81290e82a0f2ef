+incdir+rtl/include
rtl/rsd_ram_1r1w.v
rtl/rsd_rst_sync.v
rtl/rsd_axi_fifo.v
rtl/rsd_axi_map.v
rtl/rsd_axi_burst.v
rtl/rsd_axi_rsplit.v
rtl/rsd_axi_wsplit.v
rtl/rsd_axi_rob_select.v
rtl/rsd_axi_rob.v
rtl/rsd_axi_rdrain.v
rtl/rsd_axi_bresp.v
rtl/rsd_axi_decerr.v
rtl/rsd_axi_limit.v
rtl/rsd_axi.v
rtl/rsd_rq_alloc.v
rtl/rsd_rq_age.v
rtl/rsd_rq_hit.v
rtl/rsd_rq_wrent.v
rtl/rsd_rq_rdent.v
rtl/rsd_rq_hazard.v
rtl/rsd_rq_fwd.v
rtl/rsd_rq_ret.v
rtl/rsd_rq.v
rtl/rsd_rq_buf.v
rtl/rsd_bank_timer.v
rtl/rsd_bank_entry.v
rtl/rsd_bank.v
rtl/rsd_rmw.v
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
rtl/rsd_ref.v
rtl/rsd_init.v
rtl/rsd_csr_age.v
rtl/rsd_csr.v
rtl/rsd_pc_hold.v
rtl/rsd_pc.v
rtl/rsd_hbmc.v
