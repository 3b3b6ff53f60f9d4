# gatesyn synth_part.tcl FILELIST TOP SDC OUTDIR NAME [PARAM=VALUE..]: synthesize
# one module of a build alone at the slow corner with the given parameters,
# as a unit of its own named NAME, for layout; writes OUTDIR/NAME.v, its
# elaborated RTL (units.sv, the reference of its proof) and the stages
lassign $argv filelist top sdc out name
set params [lrange $argv 5 end]
file mkdir $out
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
read_sdc $sdc
set_thread_count [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 2}]
write_elaborated_rtl $out/units.sv
synthesize -stages $out/stages
report_results > $out/results.txt
write_verilog $out/$name.v.tmp
# The module takes NAME, in the netlist and in its reference
foreach {from to} [list $out/$name.v.tmp $out/$name.v $out/units.sv $out/units.sv] {
  set handle [open $from]
  set text [read $handle]
  close $handle
  regsub -line "^module $top\\(" $text "module $name\(" text
  set handle [open $to w]
  puts -nonewline $handle $text
  close $handle
}
file delete $out/$name.v.tmp
