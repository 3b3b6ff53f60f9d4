# gatesyn synth_unit.tcl FILELIST TOP SDC OUTDIR [PARAM=VALUE..]: synthesize
# one unit alone at the slow corner with the given parameters and write its
# worst slack and worst paths
lassign $argv filelist top sdc out
set params [lrange $argv 4 end]
file mkdir $out

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set libs [concat \
  [glob $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_2*.lib*] \
  [glob $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_2*.lib*] \
  [glob $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_2*.lib*] \
  [glob $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_2*.lib*] \
  [list $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
        $lib_dir/fakeram7_256x256.lib $lib_dir/fakeram7_64x256.lib $lib_dir/fakeregfile_128x64.lib]]
foreach lib $libs { read_liberty $lib }
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set files {}
set handle [open $filelist]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line]} { lappend files $line }
}
close $handle
set options {}
foreach param $params { lappend options -parameter $param }
read_rtl -top $top {*}$options {*}$files
link_design $top
read_sdc $sdc
set_thread_count [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 4}]
synthesize

report_wns > $out/wns.txt
report_design_area > $out/area.txt
report_checks -path_count 60 -group_path_count 3 -format end > $out/paths_end.txt
report_checks -path_count 50 -endpoint_path_count 1 > $out/paths_full.txt
