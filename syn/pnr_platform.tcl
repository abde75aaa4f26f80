source $::env(PLATFORM_DIR)/liberty_suppressions.tcl

# Reset recovery and removal are timed at every asynchronous reset pin
set ::sta_recovery_removal_checks_enabled 1

# Hold repair buffer limit
# The flow's helper has no setting for the limit, so it is wrapped once here.
# Called from the CTS step, the wrapper first sets the port clock (below).
# Called from global routing, it first sets the port clock's uncertainty from
# the tree as repaired and legalized, with global routing parasitics.
if {[info procs cz_flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper cz_flow_repair_timing_helper
  proc repair_timing_helper {args} {
    switch -- [file tail [info script]] {
      cts.tcl { cz_set_port_clock }
      global_route.tcl { cz_update_port_uncertainty "global routing" }
    }
    cz_flow_repair_timing_helper {*}$args -max_buffer_percent $::env(CZ_PNR_HOLD_BUFFER_PERCENT)
  }
}

# PORT CLOCK
# The port delays count from clk_port, which stands for the neighbouring
# blocks' registers on the same clock tree. Up to CTS it is a virtual clock
# with the ideal edge of clk_i. Once CTS has built the tree and before its
# timing repair, clk_port becomes a clock generated from clk_i at the
# register that the tree reaches last at WC, so that it arrives with the
# tree's insertion delay. OpenSTA takes its early latency from BC and its
# late latency from WC in every corner. A neighbour's register can sit
# anywhere between our earliest and latest register, and the larger of the
# two corners' skews (latest less earliest) is the uncertainty in the checks
# that this can make worse: hold at an input, whose launch can come earlier
# than the port clock, and setup at an output, whose capture can. Setup at an
# input and hold at an output already see the latest register, so they get
# none.
# Macro clock pins are left out, because CTS balances them against the
# macro's own insertion delay. The flow writes the clock into the stage SDC
# after CTS, so every later step and the final timing read the same one.
proc cz_register_sinks { } {
  sta::find_timing
  set sources {}
  foreach clock [all_clocks] {
    foreach source [get_property $clock sources] {
      lappend sources [get_full_name $source]
    }
  }
  set count 0
  foreach cell [get_cells -hierarchical -filter "ref_name =~ DFF*"] {
    foreach pin [get_pins -of_objects $cell -filter "direction == input && is_clock"] {
      if { [get_full_name $pin] in $sources } {
        continue
      }
      set vertex [lindex [$pin vertices] 0]
      set late [sta::vertex_worst_arrival_path_rf $vertex rise max]
      set early [sta::vertex_worst_arrival_path_rf $vertex rise min]
      if { $late eq "NULL" || $early eq "NULL" } {
        continue
      }
      set late [expr { [$late arrival] * 1e12 }]
      set early [expr { [$early arrival] * 1e12 }]
      if { $count == 0 } {
        set wc [list $late $late]
        set bc [list $early $early]
        set last [get_full_name $pin]
      }
      if { $late > [lindex $wc 1] } {
        set last [get_full_name $pin]
      }
      set wc [list [expr { min([lindex $wc 0], $late) }] [expr { max([lindex $wc 1], $late) }]]
      set bc [list [expr { min([lindex $bc 0], $early) }] [expr { max([lindex $bc 1], $early) }]]
      incr count
    }
  }
  if { $count == 0 } {
    error "no register clock pin with a clock arrival"
  }
  return [list $count $wc $bc $last]
}

proc cz_sink_skew { wc bc } {
  return [expr { max([lindex $wc 1] - [lindex $wc 0], [lindex $bc 1] - [lindex $bc 0]) }]
}

proc cz_set_port_uncertainty { skew } {
  set_clock_uncertainty -setup 0 -from [get_clocks clk_port] -to [get_clocks clk_i]
  set_clock_uncertainty -hold $skew -from [get_clocks clk_port] -to [get_clocks clk_i]
  set_clock_uncertainty -setup $skew -from [get_clocks clk_i] -to [get_clocks clk_port]
  set_clock_uncertainty -hold 0 -from [get_clocks clk_i] -to [get_clocks clk_port]
}

proc cz_set_port_clock { } {
  if { [llength [get_clocks -quiet clk_port]] == 0 } {
    error "the layout SDC has no clk_port"
  }
  lassign [cz_register_sinks] count wc bc last
  set skew [cz_sink_skew $wc $bc]
  puts [format "port clock: %d registers, WC %.1f to %.1f ps, BC %.1f to %.1f ps, last %s" \
    $count {*}$wc {*}$bc $last]
  create_generated_clock -name clk_port -source [get_ports clk_i] -divide_by 1 [get_pins $last]
  set_propagated_clock [get_clocks clk_port]
  cz_set_port_uncertainty $skew
  puts [format "port clock: generated at %s, input hold and output setup uncertainty %.1f ps" \
    $last $skew]
}

# The tree changes after CTS (repair, legalization, routed clock nets), so
# global routing and the final timing take the uncertainty from the tree as
# it stands. The generated clock keeps its register.
proc cz_update_port_uncertainty { when } {
  if { [llength [get_clocks -quiet clk_port]] == 0 } {
    error "the layout SDC has no clk_port"
  }
  lassign [cz_register_sinks] count wc bc
  set skew [cz_sink_skew $wc $bc]
  cz_set_port_uncertainty $skew
  puts [format "port clock: %s, %d registers, WC %.1f to %.1f ps, BC %.1f to %.1f ps, uncertainty %.1f ps" \
    $when $count {*}$wc {*}$bc $skew]
  return $skew
}
