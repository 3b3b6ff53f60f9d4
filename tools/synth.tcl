# gatesyn synth.tcl FILELIST TOP SDC OUTDIR [UNIT..]: synthesize one build at
# the slow corner with each UNIT module kept whole, for layout unit by unit
lassign $argv filelist top sdc out
set units [lrange $argv 4 end]
file mkdir $out

# Libraries
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set libs [concat \
  [glob $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_2*.lib*] \
  [glob $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_2*.lib*] \
  [glob $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_2*.lib*] \
  [glob $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_2*.lib*] \
  [list $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib]]
foreach macro {fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64} {
  lappend libs $lib_dir/$macro.lib
}
foreach lib $libs { read_liberty $lib }

# The layout's platform bars these cells, so synthesis must not use them
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Sources
set files {}
set handle [open $filelist]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line]} { lappend files $line }
}
close $handle
# SYNTH_PARAMETERS="NAME=VALUE ..." sets top parameters, for a unit taken alone
set params {}
if {[info exists ::env(SYNTH_PARAMETERS)]} {
  foreach param $::env(SYNTH_PARAMETERS) { lappend params -parameter $param }
}
read_rtl -top $top {*}$params {*}$files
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
