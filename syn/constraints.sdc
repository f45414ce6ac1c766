# Bracken-RSP timing constraints, ASAP7 units (ps)

set clock_period 1666
set port_max     400
set port_min     20

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 40 [get_clocks clk]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

# Port budgets, separate limits for setup and hold
set_input_delay  -max $port_max -clock clk $data_inputs
set_input_delay  -min $port_min -clock clk $data_inputs
set_output_delay -max $port_max -clock clk [all_outputs]
set_output_delay -min $port_min -clock clk [all_outputs]

# Wire to the next unit on every output, the 200 um of the joined timing
set wire_load 34.7
set_load -max $wire_load [all_outputs]
