foreach lib $::env(CZ_SYN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(CZ_SYN_NETLIST)
link_design $::env(CZ_SYN_TOP)
read_sdc $::env(CZ_SYN_SDC)

# Recovery and removal checks stay off until placement buffers the reset net.
# In the synthesized netlist one unbuffered net drives every flop's reset pin.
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
