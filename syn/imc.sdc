# Sunstone-IMC constraints, in ps and fF as in the ASAP7 libraries

# Core clock
set clock_period 3125
create_clock -name core_clock -period $clock_period [get_ports i_clk]

# Room for the clock tree
# Synthesis and placement time an ideal clock. We hold 50 ps of every cycle back for skew and
# jitter until the tree is built, and 20 ps on hold so that hold repair has a margin.
set_clock_uncertainty -setup 50 [get_clocks core_clock]
set_clock_uncertainty -hold 20 [get_clocks core_clock]

# Port budgets
# The logic on the other side of a port (host fabric, DRAM controller, APB master, or the next
# unit when a unit is built alone) launches from a flop and may use a third of the cycle before
# our input, and needs a third after our output. We keep two thirds from a port to a flop and
# one third through the block.
set io_max [expr {round($clock_period / 3.0)}]

# The earliest input comes from a flop that drives the port with no logic, and its clock-to-Q
# at the fast corner is about 34 ps (DFFHQNx1), so 30 ps.
set input_min 30

# A flop right behind an output needs its data held up to about 20 ps after the edge at the
# slow corner, so our outputs must not change earlier than that.
set output_min -20

# Clock of the neighbours
# The registers on the other side of a port sit on the same clock tree as ours, so every port
# delay counts from the clock's arrival at one of our registers (the first by name). Counted from
# the ideal edge, every input would miss hold by the whole insertion delay once the tree is
# built. Before the tree the two are the same.
set reference [lindex [lsort [lmap pin [all_registers -clock_pins] { get_full_name $pin }]] 0]
set neighbour [list -clock core_clock -reference_pin [get_pins $reference]]

# Inputs, reset included
# i_rst_n is synchronous. It reaches data pins only and is timed as one more data input.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max {*}$neighbour $data_inputs
set_input_delay -min $input_min {*}$neighbour $data_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# Outputs
# Each output is taken to drive about three flop inputs over a short wire (2 fF).
set_output_delay -max $io_max {*}$neighbour [all_outputs]
set_output_delay -min $output_min {*}$neighbour [all_outputs]
set_load 2.0 [all_outputs]
