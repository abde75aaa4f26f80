# Corner-by-corner timing and routing of a finished layout run.
source $::env(SCRIPTS_DIR)/load.tcl

set stage 6_final
if { [info exists ::env(CZ_PNR_STAGE)] } {
  set stage $::env(CZ_PNR_STAGE)
}
set report $::env(REPORTS_DIR)/${stage}_corners.rpt
set out [open $report w]

proc emit { line } {
  global out
  puts $out $line
  flush $out
}

load_design $stage.odb $stage.sdc
if { [string index $stage 0] >= 4 } {
  set_propagated_clock [all_clocks]
}
if { $stage eq "6_final" } {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} elseif { [string index $stage 0] >= 5 } {
  estimate_parasitics -global_routing
} else {
  estimate_parasitics -placement
}

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
set block [ord::get_db_block]
set unrouted 0
set routed 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  } else {
    incr routed
  }
}
emit "== ROUTING"
emit "routed nets $routed"
emit "unrouted nets $unrouted"
emit "recovery removal checks $::sta_recovery_removal_checks_enabled"

# PORT DELAYS
# The port delays that the stage SDC holds (the values hold repair last aimed
# at), then the finished tree's arrivals at every corner, from which the
# delays of the checks below are set again.
emit "== PORT DELAYS"
set sdc_file [open $::env(RESULTS_DIR)/$stage.sdc]
foreach line [split [read $sdc_file] "\n"] {
  if { [regexp {^set_(input|output)_delay ([-0-9.]+) -clock \[get_clocks \{(\S+)\}\] -(min|max) .*-reference_pin \[get_pins \{(.+)\}\] \[get_ports \{(.+)\}\]$} \
          $line -> direction value clock bound ref port] } {
    if { $port eq "rst_ni" } {
      set direction reset
    }
    set repair($direction,$bound,$clock,$ref,[format %.2f $value]) 1
  } elseif { [regexp {^set_(input|output)_delay } $line] } {
    set repair(unreferenced) 1
  }
}
close $sdc_file
foreach key [lsort [array names repair]] {
  if { $key eq "unreferenced" } {
    emit "repair delay without a reference pin"
  } else {
    lassign [split $key ,] direction bound clock ref value
    emit "repair $direction $bound $value clock $clock reference $ref"
  }
}
if { [string index $stage 0] >= 4 } {
  lassign [cz_set_port_delays "final timing"] sink_count ranges last margins
  source $::env(CZ_PNR_PORT_BUDGET)
  emit [format "budget port_max %.2f port_min_in %.2f port_min_out %.2f reset_max %.2f reset_min %.2f" \
    $port_max $port_min_in $port_min_out $reset_max $reset_min]
  emit "registers $sink_count"
  foreach {scene range} $ranges {
    emit [format "tree %s early %.2f to %.2f late %.2f to %.2f" $scene {*}$range]
  }
  emit "reference $last"
  foreach {scene range} $ranges {
    emit [format "reference %s early %.2f late %.2f" $scene {*}[cz_clock_pin_arrival [get_pins $last] $scene]]
  }
  foreach name {input_setup input_hold output_setup output_hold} margin $margins {
    emit [format "used %s %.2f" [string map {_ " "} $name] $margin]
  }
}

# CHECKS PER CORNER
# Every endpoint's worst path is sorted by its check (setup, hold, recovery,
# removal), so that reset recovery and removal are reported apart from the
# data paths.
foreach name [sta::scenes] {
  foreach delay {max min} {
    foreach path [find_timing_paths -scenes $name -path_delay $delay \
                    -group_path_count 10000000 -endpoint_path_count 1] {
      set role [$path check_role]
      switch -- $role {
        "output setup" { set role setup }
        "output hold" { set role hold }
      }
      set role [string map {" " _} $role]
      if { ![info exists count($name,$role)] } {
        set count($name,$role) 0
        set tns($name,$role) 0.0
        set wns($name,$role) 1e30
        set fail($name,$role) 0
        lappend roles($name) $role
      }
      set slack [expr { [$path slack] * 1e12 }]
      incr count($name,$role)
      if { $slack < $wns($name,$role) } {
        set wns($name,$role) $slack
      }
      if { $slack < 0 } {
        set tns($name,$role) [expr { $tns($name,$role) + $slack }]
        incr fail($name,$role)
      }
    }
  }
}

# Any other check found is listed too, so the check script sees it.
emit "== SUMMARY"
foreach name [sta::scenes] {
  set listed {setup hold recovery removal}
  if { [info exists roles($name)] } {
    foreach role $roles($name) {
      if { $role ni $listed } {
        lappend listed $role
      }
    }
  }
  foreach role $listed {
    if { [info exists count($name,$role)] } {
      emit [format "corner %s %s endpoints %d wns %.1f tns %.1f violators %d" \
        $name $role $count($name,$role) $wns($name,$role) $tns($name,$role) \
        $fail($name,$role)]
    } else {
      emit "corner $name $role endpoints 0"
    }
  }
}
close $out

foreach name [sta::scenes] {
  foreach delay {max min} {
    report_checks -scenes $name -path_delay $delay -path_group clk_i \
      -fields {slew cap fanout} -format full_clock_expanded >> $report
    report_checks -scenes $name -path_delay $delay -path_group asynchronous \
      -fields {slew cap fanout} -format full_clock_expanded >> $report
  }
}
puts "corner report in $report"
