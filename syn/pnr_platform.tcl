source $::env(PLATFORM_DIR)/liberty_suppressions.tcl

# Reset recovery and removal are timed at every asynchronous reset pin
set ::sta_recovery_removal_checks_enabled 1

# Hold repair buffer limit
# The packet join's inputs feed its output FIFO registers with no logic
# between, so every one of them needs hold buffers against the port -min delay.
# The flow's helper has no setting for the limit, so it is wrapped once here.
if {[info exists ::env(CZ_PNR_HOLD_BUFFER_PERCENT)] &&
    [info procs cz_flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper cz_flow_repair_timing_helper
  proc repair_timing_helper {args} {
    cz_flow_repair_timing_helper {*}$args -max_buffer_percent $::env(CZ_PNR_HOLD_BUFFER_PERCENT)
  }
}
