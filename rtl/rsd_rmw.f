rtl/rsd_rmw.v
