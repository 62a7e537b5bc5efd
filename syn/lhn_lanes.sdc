# Line reduction lanes alone, at the lhn36 clock, in the ps units of the ASAP7 libraries

set clock_period [expr {1.0e6 / 360.0}]

# Until the lanes are placed in the line cache, their neighbours are not known, so
# every port gets the block's own port budgets: 30% of the cycle on each side.
set input_delay_max [expr {0.30 * $clock_period}]
set output_delay_max [expr {0.30 * $clock_period}]
set output_delay_min [expr {-0.02 * $clock_period}]

# DFFHQNx1 CLK to QN fall at BC (FF), least slew and load, as no fabric flop launches sooner
set input_delay_min 32

create_clock -name clk -period $clock_period [get_ports clk]

set_input_delay -clock clk -max $input_delay_max [all_inputs -no_clocks]
set_input_delay -clock clk -min $input_delay_min [all_inputs -no_clocks]
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# rst_n comes from the block's reset synchronizer, whose timing is checked with the
# block, so no path from the port is timed here.
set_false_path -from [get_ports rst_n]
