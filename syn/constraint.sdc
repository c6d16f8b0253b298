# Bressay-FTL timing constraints (ASAP7 units are picoseconds)
set clk_period 1739
create_clock -name clk -period $clk_period [get_ports clk]

# Ports: inputs arrive at 40% and outputs are needed at 60% of the cycle from
# the neighbouring blocks' flops. An input changes no earlier than 5% after the
# edge, and an output must hold for 5% after it, which is a negative minimum
# output delay.
set in_ports [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max [expr $clk_period * 0.4] $in_ports
set_input_delay -clock clk -min [expr $clk_period * 0.05] $in_ports
set_output_delay -clock clk -max [expr $clk_period * 0.4] [all_outputs]
set_output_delay -clock clk -min [expr -$clk_period * 0.05] [all_outputs]

# The reset is synchronous and registered at every flop; it is a data input.
set_input_delay -clock clk -max [expr $clk_period * 0.4] [get_ports rst_n]
set_input_delay -clock clk -min [expr $clk_period * 0.05] [get_ports rst_n]
