# One unit alone at 400 MHz (ASAP7 units are picoseconds)
create_clock -name clk -period 2500 [get_ports clk_i]

# Ports between units are timed against the registers of the neighbouring
# unit, which sit on a tree like this one, so every port delay counts from
# the clock at one register of this unit, at each corner on its own. A
# virtual clock has one latency for both corners, which would cost every
# output and every path through the unit the difference between the trees
# of the two corners.
set reference_pin [lindex [all_registers -clock_pins] 0]

# Setup keeps the margin of the core constraints. Hold compares one edge with
# itself, so cycle jitter does not enter, and the tree's skew is timed after
# clock tree synthesis. Its margin is 20 ps. With 100 ps every register that
# holds its own value through an enable needs padding on its feedback path.
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold  20  [get_clocks clk]

# PORT BUDGETS
# The output delay of a net's driver and the input delay of its receivers
# add up to the period less the setup uncertainty, plus 100 ps for the wire
# between the units, so the two units never spend more than one cycle
# between them. Nets that need another split, and the ports of the core,
# are set per unit below this template (syn/units).
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay  -max 1250 -clock clk -reference_pin $reference_pin $data_inputs
set_output_delay -max 1250 -clock clk -reference_pin $reference_pin [all_outputs]

# A driver holds each output to the clock edge, and a receiver takes each
# input to change right at the edge. Each side keeps its own hold margin.
set_input_delay  -min 0 -clock clk -reference_pin $reference_pin $data_inputs
set_output_delay -min 0 -clock clk -reference_pin $reference_pin [all_outputs]

# The reset comes from the core's synchronizer and is timed like the data
# inputs, with its recovery and removal checks.

# Each input is driven by the last buffer of the route from the other unit,
# and each output drives the first segment of that route and its buffer.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 10 [all_outputs]

# Design rules, as for the core
set_max_transition 320 [current_design]
