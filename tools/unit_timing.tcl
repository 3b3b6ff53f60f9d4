# gatesyn unit_timing.tcl NETLIST MODULE SDC PORTS OUT: time one unit module
# of a synthesized netlist alone at the slow corner, under the boundary rule
# of the SDC with PORTS as its UNIT_PORTS, and write the worst path to every
# output (OUT.ends, one "Endpoint PORT, slack S, from START" line each) and
# the full path to each failing output (OUT.paths)
lassign $argv netlist module sdc ports out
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
link_design -as_written $module
set ::env(UNIT_PORTS) [file normalize $ports]
read_sdc -read_dir [file dirname [file normalize $ports]] $sdc
set outputs [all_outputs]
report_checks -path_count [expr {[llength $outputs] + 1}] -format end -to $outputs > $out.ends
report_checks -path_count 2000 -slack_max 0 -to $outputs > $out.paths
report_wns > $out.wns
