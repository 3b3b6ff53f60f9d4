# Port budgets of one unit laid out alone. Every unit input arrives 733 ps
# after the edge, and every output must leave by 633 ps, which keeps 100 ps
# for the wire to the next unit.
set clock_period 2222
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 15 [get_clocks clk]

set input_arrival 733
set output_arrival 633
set io_min 10
set_input_delay -max $input_arrival -clock clk [all_inputs -no_clocks]
set_input_delay -min $io_min -clock clk [all_inputs -no_clocks]
set_output_delay -max [expr {$clock_period - $output_arrival}] -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# The reset is not buffered until placement
if {[info exists ::reset_timed] && $::reset_timed} {
  unset_path_exceptions -from [get_ports rst]
} else {
  set_false_path -from [get_ports rst]
}
