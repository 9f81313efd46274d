# =============================================================================
# pnr_hold.tcl : timing repair after CTS without the buffer limit
# =============================================================================

# The stock repair after CTS stops with an error once new buffers reach 20
# percent of the cells. A block of a few hundred cells beside RAM macros has
# every registered input port short of the clock tree delay and reaches that
# limit first, so config.mk skips the stock step and it runs here unlimited.
repair_timing_helper -max_buffer_percent 100

set result [catch { detailed_placement } msg]
if { $result != 0 } {
  error "Detailed placement failed after timing repair: $msg"
}
check_placement -verbose
