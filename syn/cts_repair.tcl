# Timing repair after clock tree synthesis with a higher hold buffer cap
repair_timing_helper -max_buffer_percent $::env(SJ_HOLD_BUFFER_PERCENT)

set result [catch { detailed_placement } msg]
if { $result != 0 } {
  error "Detailed placement failed after the hold repair: $msg"
}
check_placement -verbose
