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
# blocks' registers on the same clock tree. Up to CTS it is a virtual clock
# with the ideal edge of clk_i. Once CTS has built the tree and before its
# timing repair, clk_port becomes a clock generated from clk_i at the sink
# that the tree reaches last at WC, so at each corner it arrives with that
# corner's insertion delay. The larger of the two corners' skews (latest
# less earliest sink) becomes the uncertainty between clk_port and clk_i, so
# that a neighbour's register can sit at any sink. Taken from the last sink,
# the uncertainty makes hold of an input and setup of an output exact for a
# neighbour at the earliest sink, and the two other checks pessimistic.
# The flow writes the clock into the stage SDC after CTS, so every later
# step and the final timing read the same one.
proc cz_tree_latency { clock scene } {
  sta::redirect_string_begin
  set failed [catch { report_clock_latency -clocks [get_clocks $clock] -scenes $scene } message]
  set report [sta::redirect_string_end]
  if { $failed } {
    error "clock latency of $clock at $scene: $message"
  }
  set early ""
  set late ""
  set sinks {}
  foreach line [split $report "\n"] {
    if { [regexp {^\s*([-0-9.]+)\s+network latency (\S+)\s*$} $line -> value pin] } {
      lappend sinks $pin
    }
    if { [regexp {^\s*([-0-9.]+)\s+([-0-9.]+)\s+latency\s*$} $line -> early late] } {
      break
    }
  }
  if { $early eq "" || [llength $sinks] != 2 } {
    error "no clock latency of $clock at $scene"
  }
  return [list $early $late {*}$sinks]
}

proc cz_set_port_clock { } {
  if { [llength [get_clocks -quiet clk_port]] == 0 } {
    error "the layout SDC has no clk_port"
  }
  set skew 0.0
  foreach scene [sta::scenes] {
    lassign [cz_tree_latency clk_i $scene] early late first last
    set sink($scene) $last
    set skew [expr { max($skew, $late - $early) }]
    puts [format "port clock: %s tree sinks %.1f to %.1f ps, last %s" $scene $early $late $last]
  }
  create_generated_clock -name clk_port -source [get_ports clk_i] -divide_by 1 \
    [get_pins $sink(WC)]
  set_propagated_clock [get_clocks clk_port]
  set_clock_uncertainty $skew -from [get_clocks clk_port] -to [get_clocks clk_i]
  set_clock_uncertainty $skew -from [get_clocks clk_i] -to [get_clocks clk_port]
  puts [format "port clock: generated at %s, uncertainty %.1f ps" $sink(WC) $skew]
}
