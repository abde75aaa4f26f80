foreach lib $::env(CZ_SYN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(CZ_SYN_NETLIST)
link_design $::env(CZ_SYN_TOP)
read_sdc $::env(CZ_SYN_SDC)

# Toggle counts of the scene run, scoped to one instance of the unit
read_saif -scope $::env(CZ_POWER_SCOPE) $::env(CZ_POWER_SAIF)

puts "== ANNOTATION"
report_activity_annotation

puts "== POWER"
report_power -digits 6
