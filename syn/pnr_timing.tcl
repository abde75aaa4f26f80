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

# PORT CLOCK
# The port clock that CTS generated and its uncertainty, as the stage SDC
# holds them (the value hold repair last aimed at), beside the clock arrival
# at the registers of the finished tree at each corner. The checks below use
# the finished tree's skew as the uncertainty.
emit "== PORT CLOCK"
set sdc_file [open $::env(RESULTS_DIR)/$stage.sdc]
foreach line [split [read $sdc_file] "\n"] {
  if { [regexp {^(create_generated_clock|set_clock_uncertainty) .*clk_port} $line] } {
    emit "sdc $line"
  }
}
close $sdc_file
lassign [cz_register_sinks] sink_count sink_wc sink_bc
emit [format "tree WC sinks %.2f to %.2f" {*}$sink_wc]
emit [format "tree BC sinks %.2f to %.2f" {*}$sink_bc]
if { [string index $stage 0] >= 4 } {
  set final_skew [cz_update_port_uncertainty "final timing"]
  emit [format "used input hold %.2f" $final_skew]
  emit [format "used output setup %.2f" $final_skew]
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
    foreach group {clk_i clk_port} {
      report_checks -scenes $name -path_delay $delay -path_group $group \
        -fields {slew cap fanout} -format full_clock_expanded >> $report
    }
    report_checks -scenes $name -path_delay $delay -path_group asynchronous \
      -fields {slew cap fanout} -format full_clock_expanded >> $report
  }
}
puts "corner report in $report"
