# One unit alone at 400 MHz (ASAP7 units are picoseconds)
create_clock -name clk -period 2500 [get_ports clk_i]
set_clock_uncertainty 100 [get_clocks clk]

# Ports between units: the other unit takes 20% of the period on each side
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay  -max 500 -clock clk $data_inputs
set_input_delay  -min 50  -clock clk $data_inputs
set_output_delay -max 500 -clock clk [all_outputs]
set_output_delay -min 50  -clock clk [all_outputs]

set_false_path -from [get_ports rst_ni]

# Design rules, as for the core
set_max_transition 320 [current_design]
