# gatesyn timing_ends.tcl NETLIST TOP OUT COUNT [PINFILE]: time a synthesized
# netlist at the slow corner, list the COUNT worst endpoints in OUT and, when
# PINFILE names endpoints one a line, write the full path to each in OUT.N
lassign $argv netlist top out count pinfile
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set libs [concat \
  [glob $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_2*.lib*] \
  [glob $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_2*.lib*] \
  [glob $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_2*.lib*] \
  [glob $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_2*.lib*] \
  [list $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
        $lib_dir/fakeram7_256x256.lib $lib_dir/fakeram7_64x256.lib $lib_dir/fakeregfile_128x64.lib]]
foreach lib $libs { read_liberty $lib }

read_verilog $netlist
link_design -as_written $top
read_sdc syn/constraints.sdc
report_checks -path_count $count -format end > $out
report_wns

if {$pinfile ne ""} {
  set handle [open $pinfile]
  set pins [split [string trim [read $handle]] "\n"]
  close $handle
  set n 0
  foreach pin $pins {
    report_checks -to $pin > $out.$n
    incr n
  }
}
