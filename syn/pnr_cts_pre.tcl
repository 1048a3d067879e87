# The neighbour's clock latency is set before the tree is built, because the
# flow repairs setup and hold right after building it with no hook between.
# Nothing is timed before that repair, so the ideal clock never sees it.
read_sdc $::env(ERX_CTS_SDC)

# HOLD BUFFER LIMIT
# The flow has no setting for the buffer limit of its timing repair, so the
# repair call of this step is wrapped to pass it.
if {[info exists ::env(ERX_MAX_BUFFER_PERCENT)]} {
  rename repair_timing_helper erx_repair_timing_helper
  proc repair_timing_helper {args} {
    erx_repair_timing_helper -max_buffer_percent $::env(ERX_MAX_BUFFER_PERCENT) {*}$args
  }
}
