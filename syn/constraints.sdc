current_design cz_top

# CLOCK
set clk_period 2222
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# A neighbouring block's register at one of our ports is clocked from the
# chip's clock tree like our own, so port delays count from clk_port, a
# virtual copy of clk_i. Both clocks are ideal here and in synthesis. After
# CTS the layout flow sets every port delay again from these budgets, counted
# from the clock pin of one register of the tree and widened by the tree's
# spread, so that each corner sees its own insertion delay.
create_clock -name clk_port -period $clk_period

# PORT DELAYS
# Every port meets a register of a neighbouring SoC block on clk_i. We give
# that block 30 percent of the cycle on each side (its clock-to-output and
# wire for inputs, its wire and setup for outputs) and keep 70 percent for
# our own logic between the port and the first or last register.
set port_max [expr {0.30 * $clk_period}]

# For hold an input is launched by the neighbour's flop with no wire. The
# platform's DFFHQNx1 gives 32 ps clock-to-output at FF into its lightest load
# table entry, so 30 ps is taken, as for rst_ni in layout.
set port_min_in 30

# An output meets the neighbour's flop with no wire, so its hold requirement
# is ours. DFFHQNx1 at FF asks for up to 5.5 ps of hold, taken as 6 ps, so the
# minimum output delay is minus that.
set port_min_out -6

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $port_max -clock clk_port $data_inputs
set_input_delay -min $port_min_in -clock clk_port $data_inputs
set_output_delay -max $port_max -clock clk_port [all_outputs]
set_output_delay -min $port_min_out -clock clk_port [all_outputs]

# EXCEPTIONS
# rst_ni asserts asynchronously and is released to the flops only through the
# last stage of the reset synchronizer, two clocks after the pin rises, so no
# path from the pin itself needs timing.
set_false_path -from [get_ports rst_ni]

# The synchronized reset reaches asynchronous reset pins only, and no data
# pin. Its release from the synchronizer's last flop is a timed path, so
# recovery and removal checks apply to every reset pin once placement has
# buffered the net. No exception here cuts the synchronizer. The synthesis
# timing report alone turns those checks off, because before placement the
# net is one unbuffered driver of every flop.

# qreq_ni is asynchronous by the Q-channel protocol and is sampled only by a
# two-flop synchronizer. Only the chip has this port, so a unit run skips it.
if {[llength [get_ports -quiet qreq_ni]] > 0} {
  set_false_path -from [get_ports qreq_ni]
}

# The power controller's gated unit clocks are clocks, not data. In the chip
# they are nets inside the block that root the units' clock trees, and their
# enables are timed by the clock gate cells' own setup and hold checks. Only
# a unit run of the power controller has them as ports, so the output delays
# above do not apply to them.
if {[llength [get_ports -quiet unit_clk_o*]] > 0} {
  set_false_path -to [get_ports unit_clk_o*]
}
