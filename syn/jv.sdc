# Unit timing constraints

set clk_period 2600
set clk_port_name clk

# Budget the ports as fractions of the period. A unit keeps 70 % of the
# period for its own logic at each port. The minimum delays model the
# launching register's clock-to-output time on the far side (1 % of the
# period, below the fast-corner clock-to-output of a flop), so a unit
# must hold its outputs that long after the edge.
set input_max_fraction 0.30
set input_min_fraction 0.01
set output_max_fraction 0.30
set output_min_fraction -0.01

# Define the clock
create_clock -name clk -period $clk_period [get_ports $clk_port_name]

# Constrain every port except the clock
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max [expr {$input_max_fraction * $clk_period}] $data_inputs
set_input_delay -clock clk -min [expr {$input_min_fraction * $clk_period}] $data_inputs
set_output_delay -clock clk -max [expr {$output_max_fraction * $clk_period}] [all_outputs]
set_output_delay -clock clk -min [expr {$output_min_fraction * $clk_period}] [all_outputs]

# Drive inputs and load outputs like a neighboring unit
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
