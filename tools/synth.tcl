# gatesyn synth.tcl FILELIST TOP SDC OUTDIR [UNIT..]: synthesize one build at
# the slow corner with each UNIT module kept whole, for layout unit by unit
lassign $argv filelist top sdc out
set units [lrange $argv 4 end]
file mkdir $out

source [file join [file dirname [info script]] synth_common.tcl]
synth_libraries
synth_read $filelist $top {}
if {[llength $units] > 0} {
  set_keep_hierarchy -ports {*}$units
}
read_sdc $sdc
set_thread_count [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 4}]

# Each kept unit as elaborated RTL, the reference for its routed netlist
if {[llength $units] > 0} {
  write_elaborated_rtl -keep_hier $out/units.sv
}

synthesize -stages $out/stages

# Reports
report_results > $out/results.txt
report_design_area > $out/area.txt
report_cell_usage > $out/cells.txt
report_cell_usage -flat > $out/cells_flat.txt
report_wns > $out/wns.txt
report_checks -path_count 40 -group_path_count 2 -format end > $out/paths_end.txt
report_checks -path_count 4 > $out/paths_full.txt
report_estimate -path_count 4 > $out/estimate.txt
write_verilog $out/$top.v
