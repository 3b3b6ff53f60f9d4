# Budgets of one unit synthesized or laid out alone. Every input arrives
# 733 ps after the edge, and every output must be out by 633 ps, which
# leaves 100 ps for the wire to the next unit.
set clock_period 2222
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 15 [get_clocks clk]

set in_arrival 733
set out_required 633
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $in_arrival -clock clk $data_inputs
set_input_delay -min 10 -clock clk $data_inputs
# The check at an output takes off the 50 ps setup uncertainty itself, and
# the receiving unit counts it once for the whole path, so the output delay
# gives it back: 2222 - 633 - 50 = 1539 ps proves arrival by 633 ps (as in
# syn/constraints.sdc, see pnr/README.rst). For hold the output must not
# change before the receiving unit's 10 ps, and the check adds the 15 ps
# hold uncertainty: minimum output delay 15 - 10 = 5 ps.
set_output_delay -max [expr {$clock_period - $out_required - 50}] -clock clk [all_outputs]
set_output_delay -min [expr {15 - 10}] -clock clk [all_outputs]

# Port load and drive, as in syn/constraints.sdc: four flop D pins of
# DFFHQNx1_ASAP7_75t_R (0.621 fF each, RVT FF library) on every output and
# an RVT BUFx2 on every data input. No library is named, so each corner
# finds the cell in its own.
set_load [expr {4 * 0.621}] [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# The lane streams are the router's own ports and keep the router's budget,
# a third of the cycle outside
set lane_outputs [get_ports -quiet lane.*]
if {[llength $lane_outputs] > 0} {
  set_output_delay -max [expr {$clock_period * 0.33}] -clock clk $lane_outputs
}

# The reset is not buffered until placement
set_false_path -from [get_ports rst]
