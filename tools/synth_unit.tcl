# gatesyn synth_unit.tcl FILELIST TOP SDC OUTDIR [NAME=VALUE..]: synthesize
# one unit alone at the slow corner, with the given parameters, against the
# unit port budgets of SDC, and write its worst slack and endpoints
lassign $argv filelist top sdc out
set parameters [lrange $argv 4 end]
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
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Sources
set files {}
set handle [open $filelist]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line]} { lappend files $line }
}
close $handle
set options {}
foreach parameter $parameters { lappend options -parameter $parameter }
read_rtl -top $top {*}$options {*}$files
read_sdc $sdc
set_thread_count [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 2}]

synthesize

# Reports
report_results > $out/results.txt
report_wns > $out/wns.txt
report_checks -path_count 40 -group_path_count 2 -format end > $out/paths_end.txt
report_checks -path_count 4 > $out/paths_full.txt
