# Figures of the routed layout, one "name value" line each
set block [ord::get_db_block]
set physical_only [find_physical_only_masters]
set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Cells and area, without fill and tap cells
set dbu [$block getDbUnitsPerMicron]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $report "cells $cells"
puts $report [format "area %.1f" $area]

# Signal nets with two or more pins, and those of them with wires
set nets 0
set routed 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}
puts $report "nets $nets"
puts $report "routed_nets $routed"

# Worst slack per corner, and the worst setup path at each
foreach corner $::env(CORNERS) {
  puts $report [format "setup_%s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $report [format "hold_%s %.1f" $corner [worst_slack -min -corner $corner]]
}
close $report

foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -format full \
    > $::env(REPORTS_DIR)/6_worst_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -format full \
    > $::env(REPORTS_DIR)/6_worst_hold_$corner.rpt
}

# The 20 worst endpoints of each check, one path each, start and end
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 20 -endpoint_path_count 1 \
    -format summary > $::env(REPORTS_DIR)/6_ends_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -group_path_count 20 -endpoint_path_count 1 \
    -format summary > $::env(REPORTS_DIR)/6_ends_hold_$corner.rpt
}

# The worst path inside the unit, register to register, apart from the
# paths through its ports, which the boundary rule judges
set reg_starts [all_registers -clock_pins]
set reg_ends [all_registers -data_pins]
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -from $reg_starts -to $reg_ends -format full \
    > $::env(REPORTS_DIR)/6_internal_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -from $reg_starts -to $reg_ends -format full \
    > $::env(REPORTS_DIR)/6_internal_hold_$corner.rpt
}
