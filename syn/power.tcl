foreach lib $::env(CZ_SYN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(CZ_SYN_NETLIST)
link_design $::env(CZ_SYN_TOP)
read_sdc $::env(CZ_SYN_SDC)

# Toggle counts of the scene run in the netlist's names, for one unit
read_saif -scope $::env(CZ_POWER_SCOPE) $::env(CZ_POWER_SAIF)

puts "== ANNOTATION"
report_activity_annotation

puts "== ANNOTATED PINS"
report_activity_annotation -report_annotated

puts "== POWER"
report_power -digits 6

# OpenSTA gives every clock pin the SDC clock's activity and ignores the
# toggle count of clk_i. The unit's clock gate is modelled by stretching the
# clock to the gated clock's mean period. The SAIF is read again because its
# counts are turned into activity per clock period when read.
set clock [get_clocks clk_i]
set period [expr {[get_property $clock period] / $::env(CZ_POWER_CLOCK_SHARE)}]
create_clock -name clk_i -period $period [get_ports clk_i]
read_saif -scope $::env(CZ_POWER_SCOPE) $::env(CZ_POWER_SAIF)

puts "== POWER WITH THE GATED CLOCK"
report_power -digits 6
