# timing repair after clock-tree synthesis with a higher buffer limit than the
# flow's call, which stops at 20% of the instances
repair_timing_helper -max_buffer_percent $::env(TIC_CTS_BUFFER_PERCENT)

set result [catch { detailed_placement } msg]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed after the CTS repair: $msg"
}
check_placement -verbose
