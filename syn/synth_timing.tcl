foreach lib $::env(CZ_SYN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(CZ_SYN_NETLIST)
link_design $::env(CZ_SYN_TOP)
read_sdc $::env(CZ_SYN_SDC)

# Recovery and removal checks stay off until placement buffers the reset net.
# In the synthesized netlist the synchronized reset is one unbuffered net to
# every flop's reset pin, so these checks would only report the missing tree.
# Data pins are timed in full, and the summary line below states the setting.
set sta_recovery_removal_checks_enabled 0

puts "== WORST PATH"
report_checks -path_delay max -fields {fanout cap slew} -digits 1

puts "== WORST ENDPOINTS"
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -format end -digits 1

puts "== WORST REGISTER PATH"
report_checks -path_delay max -to [all_registers -data_pins] -fields {fanout} -digits 1

puts "== WORST REGISTER ENDPOINTS"
report_checks -path_delay max -to [all_registers -data_pins] -group_path_count 20 \
  -endpoint_path_count 1 -format end -digits 1

puts "== HOLD"
report_checks -path_delay min -digits 1

puts "== SUMMARY"
report_tns -digits 1
report_wns -digits 1
report_worst_slack -max -digits 1
puts "violating endpoints [sta::endpoint_violation_count max]"
puts "recovery removal checks [expr {$sta_recovery_removal_checks_enabled ? {on} : {off}}]"

# Setup slack of every register and output endpoint, summed per instance of
# the top module. Ports count as the top's own endpoints.
puts "== UNITS"
set unit_worst [dict create]
set unit_tns [dict create]
set unit_count [dict create]
foreach pin [concat [all_registers -data_pins] [all_outputs]] {
  set path [split [get_full_name $pin] /]
  set unit [expr {[llength $path] > 2 ? [lindex $path 0] : "(top)"}]
  set slack [get_property $pin slack_max]
  if {$slack eq "" || $slack eq "INF"} {
    continue
  }
  if {![dict exists $unit_worst $unit]} {
    dict set unit_worst $unit $slack
    dict set unit_tns $unit 0.0
    dict set unit_count $unit 0
  }
  if {$slack < [dict get $unit_worst $unit]} {
    dict set unit_worst $unit $slack
  }
  if {$slack < 0} {
    dict set unit_tns $unit [expr {[dict get $unit_tns $unit] + $slack}]
    dict incr unit_count $unit
  }
}
foreach unit [lsort [dict keys $unit_worst]] {
  puts [format "unit %-16s worst %8.1f tns %10.1f violating %d" $unit \
    [dict get $unit_worst $unit] [dict get $unit_tns $unit] [dict get $unit_count $unit]]
}
