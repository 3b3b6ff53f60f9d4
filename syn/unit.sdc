# Boundary budget of one unit laid out alone, on the core clock
set clock_period 2222
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 15 [get_clocks clk]

# Every unit input arrives 733 ps after the edge. Every output must arrive
# by 633 ps, which leaves 100 ps for the wire to the next unit.
set input_arrival 733
set output_arrival 633
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_arrival -clock clk $data_inputs
set_input_delay -min 10 -clock clk $data_inputs
set_output_delay -max [expr {$clock_period - $output_arrival}] -clock clk [all_outputs]
set_output_delay -min 10 -clock clk [all_outputs]

# The reset is not buffered before placement
set_false_path -from [get_ports rst]
