# Hold repair limits and cells for the CTS and global-route steps.
# The flow's repair helper passes no -max_buffer_percent, so repair_timing
# stops with RSZ-0060 once it has added a fifth of the instance count in
# buffers. A small top whose flops each miss hold by a few picoseconds needs
# about one buffer per flop, and flops are more than a fifth of its cells.
# The limit bounds the tool's effort and is no timing constraint, so the
# wrapper raises it and leaves the margins and the SDC as they are.
#
# repair_timing counts every repaired endpoint as a pass, and its default of
# 10,000 passes ends the hold repair of a top with more failing endpoints
# after its first sweep. RSD_REPAIR_MAX_PASSES raises that bound where set.
#
# Where RSD_HOLD_BUFFER_CELLS names cells, the wrapper repairs setup first and
# lifts dont_use from those cells for the hold pass alone. The hold repair
# takes the buffer with the most delay per area, and setup repair and sizing
# keep the platform list.
if {[info procs rsd_flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper rsd_flow_repair_timing_helper
  proc repair_timing_helper {args} {
    set limits [list -max_buffer_percent $::env(RSD_MAX_BUFFER_PERCENT)]
    if {[env_var_exists_and_non_empty RSD_REPAIR_MAX_PASSES]} {
      lappend limits -max_passes $::env(RSD_REPAIR_MAX_PASSES)
    }
    set hold_cells {}
    if {[info exists ::env(RSD_HOLD_BUFFER_CELLS)]} {
      set hold_cells [string trim $::env(RSD_HOLD_BUFFER_CELLS)]
    }
    if {$hold_cells eq "" || "-setup" in $args || "-hold" in $args} {
      rsd_flow_repair_timing_helper {*}$args {*}$limits
      return
    }

    rsd_flow_repair_timing_helper -setup {*}$args {*}$limits

    unset_dont_use $hold_cells
    rsd_flow_repair_timing_helper -hold {*}$args {*}$limits
    set_dont_use $hold_cells
  }
}
