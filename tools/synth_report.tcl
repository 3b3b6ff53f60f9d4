# gatesyn synth_report.tcl FILELIST TOP OUTDIR: synthesize one build at the
# slow corner and write the timing and area reports
lassign $argv filelist top out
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

set files {}
set handle [open $filelist]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line]} { lappend files $line }
}
close $handle
read_rtl -top $top {*}$files
link_design $top
read_sdc syn/constraints.sdc
set_thread_count [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 4}]
synthesize
report_checks -path_count 40 -group_path_count 2 -format end > $out/paths_end.txt
report_checks -path_count 8 > $out/paths_full.txt
report_estimate -path_count 4 > $out/estimate.txt
report_design_area > $out/area.txt
report_wns > $out/wns.txt
write_verilog $out/$top.v
