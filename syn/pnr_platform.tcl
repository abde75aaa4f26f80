source $::env(PLATFORM_DIR)/liberty_suppressions.tcl

# Reset recovery and removal are timed at every asynchronous reset pin
set ::sta_recovery_removal_checks_enabled 1

# Hold repair buffer limit
# The flow's helper has no setting for the limit, so it is wrapped once here.
# Called from the CTS step, the wrapper first sets the port clock (below).
if {[info procs cz_flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper cz_flow_repair_timing_helper
  proc repair_timing_helper {args} {
    if { [file tail [info script]] eq "cts.tcl" } {
      cz_set_port_clock
    }
    cz_flow_repair_timing_helper {*}$args -max_buffer_percent $::env(CZ_PNR_HOLD_BUFFER_PERCENT)
  }
}

# PORT CLOCK
# The port delays count from clk_port, which stands for the neighbouring
# blocks' registers on the same clock tree. Once CTS has built the tree and
# before its timing repair, the tree's insertion delay at the sinks of clk_i
# (the mean of the earliest and latest sink) becomes the latency of clk_port,
# late from WC and early from BC because one SDC serves both corners, and the
# larger of the two corners' skews becomes the uncertainty between clk_port
# and clk_i. The flow writes these values into the stage SDC after CTS, so
# every later step and the final timing read the same ones.
proc cz_tree_latency { scene } {
  sta::redirect_string_begin
  set failed [catch { report_clock_latency -clocks [get_clocks clk_i] -scenes $scene } message]
  set report [sta::redirect_string_end]
  if { $failed } {
    error "clock latency of clk_i at $scene: $message"
  }
  set values {}
  foreach line [split $report "\n"] {
    if { [regexp {^\s*([-0-9.]+)\s+([-0-9.]+)\s+latency\s*$} $line -> early late] } {
      lappend values [list $early $late]
    }
  }
  if { [llength $values] == 0 } {
    error "no clock latency of clk_i at $scene"
  }
  return [lindex $values 0]
}

proc cz_set_port_clock { } {
  if { [llength [get_clocks -quiet clk_port]] == 0 } {
    error "the layout SDC has no clk_port"
  }
  set skew 0.0
  foreach scene [sta::scenes] {
    lassign [cz_tree_latency $scene] early late
    set insertion($scene) [expr { ($early + $late) / 2.0 }]
    set skew [expr { max($skew, $late - $early) }]
    puts [format "port clock: %s tree sinks %.1f to %.1f ps" $scene $early $late]
  }
  set_clock_latency -max $insertion(WC) [get_clocks clk_port]
  set_clock_latency -min $insertion(BC) [get_clocks clk_port]
  set_clock_uncertainty $skew -from [get_clocks clk_port] -to [get_clocks clk_i]
  set_clock_uncertainty $skew -from [get_clocks clk_i] -to [get_clocks clk_port]
  puts [format "port clock: latency %.1f ps late, %.1f ps early, uncertainty %.1f ps" \
    $insertion(WC) $insertion(BC) $skew]
}
