# Layout build timing constraints, in the ps units of the ASAP7 libraries.
# Clock, port delays and the reset exception are those of lhn36.sdc.

set clock_period [expr {1.0e6 / 360.0}]

# port budgets as shares of the period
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

# rst_n only reaches the reset synchronizer, whose release is two edges late.
set_false_path -from [get_ports rst_n]

# The synchronized reset reaches over 10,000 flops on one unbuffered net until
# placement buffers it. Its recovery and removal checks are cut here so that
# the floorplan's timing repair works on data paths only, and
# time_resets.tcl takes the cut back at the end of the floorplan.
set_false_path -to [all_registers -async_pins]
