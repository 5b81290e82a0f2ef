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
