# Core clock near 450 MHz; ASAP7 time unit is the picosecond
set clock_period 2222
create_clock -name clk -period $clock_period [get_ports clk]
# Jitter and margin count against setup. Hold is checked on one edge, so it
# keeps only a skew margin, or every short register to register path would
# need a hold buffer.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 15 [get_clocks clk]

# Ports are registered inside, so a third of the cycle is left to the
# logic outside on each side
set io_max [expr {$clock_period * 0.33}]
set io_min 10
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# The reset is not buffered until placement, so synthesis and the floorplan
# leave it out of timing. The layout reads this file again with reset_timed
# set once placement has buffered it, and from then on the reset is timed
# like any other input.
if {[info exists ::reset_timed] && $::reset_timed} {
  unset_path_exceptions -from [get_ports rst]
} else {
  set_false_path -from [get_ports rst]
}
