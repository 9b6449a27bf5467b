# Core clock: 400 MHz (ASAP7 units are picoseconds)
create_clock -name clk -period 2500 [get_ports clk_i]
set_clock_uncertainty 100 [get_clocks clk]

# Ports: inputs arrive and outputs leave at 40% of the period
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay  -max 1000 -clock clk $data_inputs
set_input_delay  -min 50   -clock clk $data_inputs
set_output_delay -max 1000 -clock clk [all_outputs]
set_output_delay -min 50   -clock clk [all_outputs]

# The reset is synchronized inside the core and its input is not timed.
set_false_path -from [get_ports rst_ni]

# Configuration inputs are not timed. The integrator holds boot_addr_i and
# hart_id_i stable from before the reset is released until the next reset,
# and the core reads them only while out of reset.
set_false_path -from [get_ports {boot_addr_i[*] hart_id_i[*]}]

# Design rules
# The library's slew limit is set on the design so that synthesis buffers
# high fan-out nets itself. Without it the netlist keeps single gates driving
# a hundred pins, which layout repairs, and its timing report is not usable.
set_max_transition 320 [current_design]
