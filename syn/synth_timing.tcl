foreach lib $::env(CZ_SYN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(CZ_SYN_NETLIST)
link_design cz_top
read_sdc $::env(CZ_SYN_SDC)

# Recovery and removal checks stay off until placement buffers the reset net.
# In the synthesized netlist one unbuffered net drives every flop's reset pin.
set sta_recovery_removal_checks_enabled 0

puts "== WORST PATH"
report_checks -path_delay max -fields {fanout cap slew} -digits 1

puts "== WORST ENDPOINTS"
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -format end -digits 1

puts "== HOLD"
report_checks -path_delay min -digits 1

puts "== SUMMARY"
report_tns -digits 1
report_wns -digits 1
puts "violating endpoints [sta::endpoint_violation_count max]"
