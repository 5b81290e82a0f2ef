rtl/rsd_ram_1r1w.v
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
