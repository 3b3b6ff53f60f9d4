# Core clock near 450 MHz; ASAP7 time unit is the picosecond
set clock_period 2222
create_clock -name clk -period $clock_period [get_ports clk]
# Jitter and margin count against setup. Hold is checked on one edge, so it
# keeps only a skew margin, or every short register to register path would
# need a hold buffer.
set setup_uncertainty 50
set hold_uncertainty 15
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk]

# The router's own ports are registered inside, so a third of the cycle is
# left to the logic outside on each side
set io_max [expr {$clock_period * 0.33}]
set io_min 10
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# Port load and drive
# Every output drives four flop inputs, at the D pin capacitance of
# DFFHQNx1_ASAP7_75t_R in the RVT FF library (0.621 fF, the largest of the
# three corners). Every data input is driven by an RVT BUFx2. The driving
# cell names no library, because the corners' libraries have names of their
# own, so each corner takes the cell from its own.
set port_load [expr {4 * 0.621}]
set_load $port_load [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# A unit timed or laid out alone. UNIT_PORTS names a file that sets
# router_outputs, the unit's outputs that drive the router's own outputs
# and no other unit, and unread_outputs, those that nothing reads. The
# first keep the router's budget above, and the second are not timed.
# Every other output is read by a unit, which assumes, like every
# unit input, that it arrives io_max after the edge; the wire between the
# two units may take up to unit_wire. So the output must arrive by
# io_max - unit_wire. The check at an output already subtracts the setup
# uncertainty, which the receiving unit's own check counts once for the
# whole path, so the output delay gives it back:
#   unit_out_max = period - io_max + unit_wire - setup uncertainty
#                = 2222 - 733.26 + 100 - 50 = 1538.74 ps,
# and the layout proves arrival <= 2222 - 1538.74 - 50 = 633.26 ps.
# For hold the receiving unit assumes the input changes no earlier than
# io_min, and the check at an output adds the hold uncertainty, so
#   unit_out_min = hold uncertainty - io_min = 5 ps,
# and the layout proves the output changes no earlier than 10 ps.
# The clock is taken to reach every unit's clock port at the same time.
# Unit ports keep the load and driver above, which stand for the port cells
# of the neighbouring unit as well as for logic outside the router.
if {[info exists ::env(UNIT_PORTS)] && $::env(UNIT_PORTS) ne ""} {
  set unit_wire 100
  set unit_out_max [expr {$clock_period - $io_max + $unit_wire - $setup_uncertainty}]
  set unit_out_min [expr {$hold_uncertainty - $io_min}]
  set router_outputs {}
  set unread_outputs {}
  source $::env(UNIT_PORTS)
  array set to_router {}
  foreach name [concat $router_outputs $unread_outputs] {
    set to_router($name) 1
  }
  set unit_outputs {}
  foreach port [all_outputs] {
    if {![info exists to_router([get_full_name $port])]} {
      lappend unit_outputs $port
    }
  }
  if {[llength $unit_outputs] > 0} {
    set_output_delay -max $unit_out_max -clock clk $unit_outputs
    set_output_delay -min $unit_out_min -clock clk $unit_outputs
  }
  if {[llength $unread_outputs] > 0} {
    unset_output_delay -clock clk [get_ports $unread_outputs]
  }
}

# The reset is not buffered until placement, so synthesis and the floorplan
# leave it out of timing. The layout reads this file again with reset_timed
# set once placement has buffered it, and from then on the reset is timed
# like any other input.
if {[info exists ::reset_timed] && $::reset_timed} {
  unset_path_exceptions -from [get_ports rst]
} else {
  set_false_path -from [get_ports rst]
}
