# =============================================================================
# hold_repair.tcl : reset checks and buffer limit of the timing repair
# =============================================================================
# Reset checks
set ::sta_recovery_removal_checks_enabled 1

# Buffer limit
# The clock uncertainty of the SDC applies to hold as well, so with the hold
# margin nearly every flop-to-flop path needs a delay cell at the fast corner.
# The repair stops at 20 % new buffers by default, which is too few, so the
# limit is raised for the repair after clock tree synthesis and global route.
if {[info commands sn_stock_repair_timing_helper] eq ""} {
  rename repair_timing_helper sn_stock_repair_timing_helper

  proc repair_timing_helper {args} {
    sn_stock_repair_timing_helper {*}$args -max_buffer_percent 60
  }
}
