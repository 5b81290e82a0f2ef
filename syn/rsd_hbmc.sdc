# CLOCK
# The flow reads the period from the clk_period line and gives it to ABC as its
# delay target, so the value stays a literal.
set clk_period 2500
# A top without a clock port holds logic between flops of its neighbours, so
# its port delays refer to a virtual clock of the same period.
set clock_ports [get_ports -quiet clk]
if {[llength $clock_ports] > 0} {
  create_clock -name core_clock -period $clk_period $clock_ports
} else {
  create_clock -name core_clock -period $clk_period
}
set_clock_uncertainty 50 [get_clocks core_clock]

# PORT DELAYS
# Inputs are launched and outputs captured by flops of the same clock outside
# the block. The budget leaves 60 percent of the clock to logic inside. Every
# port but the clock gets a minimum and a maximum delay. At the block top rst_n
# reaches only the two flops of rsd_rst_sync and is timed like any other input.
set inputs [delete_from_list [all_inputs] $clock_ports]
set outputs [all_outputs]
set_input_delay -clock core_clock -max [expr {0.4 * $clk_period}] $inputs
set_input_delay -clock core_clock -min [expr {0.05 * $clk_period}] $inputs
set_output_delay -clock core_clock -max [expr {0.4 * $clk_period}] $outputs
set_output_delay -clock core_clock -min 0 $outputs

# FLOP-DRIVEN INPUTS OF A UNIT RUN ALONE
# A unit synthesized or laid out alone keeps the budgets above on its ports,
# as inside the block. The inputs below are the exception. Inside rsd_hbmc each
# of them is driven straight from a flop (rst_n from the reset synchronizer, the
# others from a flop of a neighbouring unit), so their maximum delay is a flop's
# clock-to-output plus the wire between units, 10 percent of the clock. The
# lists were taken from the elaborated block at 16 banks and depth 8 and must
# follow the RTL when a driver changes. The init_table_rdata input of rsd_csr
# comes from the table read flop of rsd_init, loaded in the APB setup phase.
set flop_driven_inputs [dict create \
  rsd_pc {
    rst_n axi_rd_bank axi_rd_row axi_rd_chunk axi_rd_mask axi_wr_bank axi_wr_row
    axi_wr_chunk axi_wr_mask axi_wr_strb axi_wr_data axi_drain_entry axi_free_entry
    cfg_t_rcd cfg_t_rp cfg_t_ras cfg_t_rc cfg_t_rrds cfg_t_rrdl cfg_t_faw cfg_t_ccdl
    cfg_t_rtp cfg_t_rd2wr cfg_t_wr2rds cfg_t_wr2rdl cfg_t_wr2pre cfg_t_rfcpb cfg_t_rfcab
    cfg_t_rrefd cfg_t_xs cfg_t_ckesr cfg_t_mrd cfg_row_policy cfg_idle_close cfg_age_cap
    cfg_t_refi cfg_temp_2x cfg_temp_4x cfg_temp_hyst cfg_sr_idle cfg_sr_req
    axi_outstanding init_req_mr init_req_value init_req_cmd init_stop init_ref_enable
    init_ref_forced
  } \
  rsd_axi {
    rst_n cfg_mask_pc cfg_mask_bg0 cfg_mask_bg1 cfg_mask_ba0 cfg_mask_ba1 rq_rd_ready
    rq_rd_entry
  } \
  rsd_axi_limit {
    rst_n
  } \
  rsd_init {
    rst_n cfg_init_start cfg_table_len cfg_update_interval pc_init_ack
  } \
  rsd_csr {
    rst_n init_update_err init_table_rdata pc_rate pc_debt_err axi_decerr axi_decerr_addr
    phy_row_valid phy_row_cmd phy_col_valid phy_col_write pc_stat_row_hit pc_stat_turnaround
    pc_stat_forward pc_stat_merge
  } \
  rsd_rq {
    rst_n axi_rd_bank axi_rd_row axi_rd_chunk axi_rd_mask axi_wr_bank axi_wr_row
    axi_wr_chunk axi_wr_mask axi_wr_strb axi_free_entry rmw_alloc_wentry rmw_copy_rentry
    cfg_age_cap sc_row_valid sc_row_cmd sc_row_bank sc_row_row sc_col_valid sc_col_write
    sc_col_ap sc_col_bank sc_col_entry sc_col_pos rq_buf_fill_valid rq_buf_fill_wentry
    rq_buf_fill_rentry rq_buf_fill_mask
  } \
  rsd_rq_buf {
    rst_n axi_wr_strb axi_wr_data rmw_copy_valid rmw_copy_rentry rmw_copy_wentry
    axi_drain_entry copy_rbuf_wr_addr copy_rbuf_wr_data copy_wbuf_rd_addr sc_col_valid
    sc_col_write sc_col_entry sc_col_pos
  } \
  rsd_sched {
    rst_n cfg_row_policy cfg_idle_close rq_rd_bank rq_rd_row rq_rd_chunk rq_rd_older
    rq_rd_urgent rq_wr_bank rq_wr_row rq_wr_chunk rq_wr_older rq_wr_urgent rq_hold_pos
    ref_req_cmd ref_req_bank ref_req_forced init_req_mr init_req_value init_req_cmd init_stop
  } \
  rsd_bank {
    rst_n cfg_t_rcd cfg_t_rp cfg_t_ras cfg_t_rc cfg_t_rrds cfg_t_rrdl cfg_t_faw cfg_t_ccdl
    cfg_t_rtp cfg_t_rd2wr cfg_t_wr2rds cfg_t_wr2rdl cfg_t_wr2pre cfg_t_rfcpb cfg_t_rfcab
    cfg_t_rrefd cfg_t_xs cfg_t_ckesr cfg_t_mrd sc_row_valid sc_row_cmd sc_row_bank
    sc_row_row sc_col_valid sc_col_write sc_col_ap sc_col_bank
  } \
  rsd_ref {
    rst_n cfg_t_refi cfg_temp_2x cfg_temp_4x cfg_temp_hyst cfg_sr_idle cfg_sr_req cfg_t_xs
    rq_rd_bank rq_wr_bank axi_outstanding sc_ref_ack sc_ref_cmd sc_ref_bank init_ref_enable
    init_ref_forced
  } \
  rsd_rmw {
    rst_n rq_wr_older rq_rmw_rentry
  }]

set top [current_design]
if {[dict exists $flop_driven_inputs $top]} {
  foreach port [dict get $flop_driven_inputs $top] {
    set pins [get_ports -quiet $port]
    if {[llength $pins] == 0} {
      error "flop-driven input $port is not a port of $top"
    }
    set_input_delay -clock core_clock -max [expr {0.1 * $clk_period}] $pins
  }
}

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 $outputs
