
# UNIT RESET
# In a unit run rst_ni is the output of the chip's reset synchronizer, so the
# pin is timed as the output of a register on the clock tree instead of
# false-pathed. The delays are the synchronizer's last flop (DFFASRHQNx1) and
# its output AND gate, about 150 ps at SS and no less than 30 ps at FF.
# Recovery and removal are then checked at every asynchronous reset pin of
# the unit.
set reset_max 150
set reset_min 30
set_input_delay -max $reset_max -clock clk_port [get_ports rst_ni]
set_input_delay -min $reset_min -clock clk_port [get_ports rst_ni]
