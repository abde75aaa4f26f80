source $::env(PLATFORM_DIR)/liberty_suppressions.tcl

# Reset recovery and removal are timed at every asynchronous reset pin
set ::sta_recovery_removal_checks_enabled 1

# Hold repair buffer limit
# The flow's helper has no setting for the limit, so it is wrapped once here.
# Called from the CTS step or from global routing, the wrapper first sets the
# port delays from the tree as it stands (below).
if {[info procs cz_flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper cz_flow_repair_timing_helper
  proc repair_timing_helper {args} {
    switch -- [file tail [info script]] {
      cts.tcl { cz_set_port_delays "CTS" }
      global_route.tcl { cz_set_port_delays "global routing" }
    }
    cz_flow_repair_timing_helper {*}$args -max_buffer_percent $::env(CZ_PNR_HOLD_BUFFER_PERCENT)
  }
}

# PORT DELAYS
# The port delays count from clk_port, which stands for the neighbouring
# blocks' registers on the same clock tree. Up to CTS it is a virtual clock
# with the ideal edge of clk_i. Once the tree is built, every port delay is
# set again relative to the clock pin of the register that the tree reaches
# last at WC (the reference register), so each corner takes that register's
# own early and late arrival there. A generated clock would take its early
# latency from BC and its late latency from WC in every corner. A neighbour's
# register can sit anywhere between our earliest and latest register, so four
# margins widen the budgets by what separates the reference register from the
# worst placed neighbour in the worst corner:
#   input setup    latest late arrival less the reference's late arrival
#   input hold     reference's early arrival less the earliest early arrival
#   output setup   reference's late arrival less the earliest early arrival
#   output hold    latest late arrival less the reference's early arrival
# Macro clock pins are left out, because their liberty arcs count from the
# clock pin. The budgets are those of the layout SDC, which the Makefile
# writes to the file named by CZ_PNR_PORT_BUDGET. The flow writes the delays
# into the SDC of each step, so later steps read them too.
proc cz_clock_pin_arrival { pin scene } {
  sta::redirect_string_begin
  set failed [catch { report_arrival -scene $scene -digits 3 $pin } message]
  set report [sta::redirect_string_end]
  if { $failed } {
    error "report_arrival at [get_full_name $pin] in $scene: $message"
  }
  foreach line [split $report "\n"] {
    if { [regexp {^\(clk_i \^\) r ([-0-9.]+):([-0-9.]+) } $line -> early late] } {
      return [list $early $late]
    }
  }
  error "no clk_i rise arrival at [get_full_name $pin] in $scene"
}

proc cz_register_sinks { } {
  sta::find_timing
  set sources {}
  foreach clock [all_clocks] {
    foreach source [get_property $clock sources] {
      lappend sources [get_full_name $source]
    }
  }
  set pins {}
  foreach cell [get_cells -hierarchical -filter "ref_name =~ DFF*"] {
    foreach pin [get_pins -of_objects $cell -filter "direction == input && is_clock"] {
      if { [get_full_name $pin] ni $sources } {
        lappend pins $pin
      }
    }
  }
  if { [llength $pins] == 0 } {
    error "no register clock pin"
  }
  set count [llength $pins]
  set last ""
  set last_late -1e30
  foreach scene [sta::scenes] {
    set range($scene) {1e30 -1e30 1e30 -1e30}
  }
  foreach pin $pins {
    foreach scene [sta::scenes] {
      lassign [cz_clock_pin_arrival $pin $scene] early late
      lassign $range($scene) early_min early_max late_min late_max
      set range($scene) [list [expr { min($early_min, $early) }] [expr { max($early_max, $early) }] \
                           [expr { min($late_min, $late) }] [expr { max($late_max, $late) }]]
      if { $scene eq "WC" && $late > $last_late } {
        set last_late $late
        set last [get_full_name $pin]
      }
    }
  }
  set ranges {}
  foreach scene [sta::scenes] {
    lappend ranges $scene $range($scene)
  }
  return [list $count $ranges $last]
}

# Each scene's register range is early_min early_max late_min late_max, and
# the reference's arrival early late. Returns the four margins in ps.
proc cz_port_margins { ranges last } {
  set margins {0.0 0.0 0.0 0.0}
  foreach {scene range} $ranges {
    lassign $range early_min early_max late_min late_max
    lassign [cz_clock_pin_arrival [get_pins $last] $scene] ref_early ref_late
    set candidates [list [expr { $late_max - $ref_late }] [expr { $ref_early - $early_min }] \
                      [expr { $ref_late - $early_min }] [expr { $late_max - $ref_early }]]
    set next {}
    foreach margin $margins candidate $candidates {
      lappend next [expr { max($margin, $candidate) }]
    }
    set margins $next
  }
  return $margins
}

proc cz_set_port_delays { when } {
  if { ![info exists ::env(CZ_PNR_PORT_BUDGET)] } {
    error "CZ_PNR_PORT_BUDGET names no port budget file"
  }
  source $::env(CZ_PNR_PORT_BUDGET)
  foreach name {port_max port_min_in port_min_out reset_max reset_min} {
    if { ![info exists $name] } {
      error "the port budget file sets no $name"
    }
  }
  lassign [cz_register_sinks] count ranges last
  lassign [cz_port_margins $ranges $last] in_setup in_hold out_setup out_hold
  set ref [get_pins $last]

  set inputs [all_inputs -no_clocks]
  set reset [get_ports -quiet rst_ni]
  set data_inputs {}
  foreach port $inputs {
    if { [get_full_name $port] ne "rst_ni" } {
      lappend data_inputs $port
    }
  }
  unset_input_delay -clock [get_clocks clk_port] $inputs
  unset_output_delay -clock [get_clocks clk_port] [all_outputs]
  set_input_delay -max [expr { $port_max + $in_setup }] -clock clk_i -reference_pin $ref $data_inputs
  set_input_delay -min [expr { $port_min_in - $in_hold }] -clock clk_i -reference_pin $ref $data_inputs
  if { [llength $reset] > 0 } {
    set_input_delay -max [expr { $reset_max + $in_setup }] -clock clk_i -reference_pin $ref $reset
    set_input_delay -min [expr { $reset_min - $in_hold }] -clock clk_i -reference_pin $ref $reset
  }
  set_output_delay -max [expr { $port_max + $out_setup }] -clock clk_i -reference_pin $ref [all_outputs]
  set_output_delay -min [expr { $port_min_out + $out_hold }] -clock clk_i -reference_pin $ref [all_outputs]

  puts [format "port delays: %s, %d registers, reference %s" $when $count $last]
  foreach {scene range} $ranges {
    puts [format "port delays: %s %s early %.2f to %.2f, late %.2f to %.2f ps" $when $scene {*}$range]
  }
  puts [format "port delays: %s margins input setup %.2f, input hold %.2f, output setup %.2f, output hold %.2f ps" \
    $when $in_setup $in_hold $out_setup $out_hold]
  return [list $count $ranges $last [list $in_setup $in_hold $out_setup $out_hold]]
}
