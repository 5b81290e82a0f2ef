# The reset nets are buffered only from placement on, so the timing repair of
# the floorplan step works on data pins alone.
set sta_recovery_removal_checks_enabled 0
