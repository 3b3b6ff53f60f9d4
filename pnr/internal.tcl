# Time a finished layout again and write the worst register to register
# paths at each corner (6_internal_*.rpt), as signoff.tcl does for layouts
# that ran with it. Run with the flow's variables of that layout.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_1_fill.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef
set reg_starts [all_registers -clock_pins]
set reg_ends [all_registers -data_pins]
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -from $reg_starts -to $reg_ends -format full \
    > $::env(REPORTS_DIR)/6_internal_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -from $reg_starts -to $reg_ends -format full \
    > $::env(REPORTS_DIR)/6_internal_hold_$corner.rpt
}
