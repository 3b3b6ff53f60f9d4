# gatesyn synth_part.tcl FILELIST TOP SDC OUTDIR NAME [PARAM=VALUE..]: synthesize
# one module of a build alone at the slow corner with the given parameters,
# as a unit of its own named NAME, for layout; writes OUTDIR/NAME.v, its
# elaborated RTL (units.sv, the reference of its proof) and the stages
lassign $argv filelist top sdc out name
set params [lrange $argv 5 end]
file mkdir $out
source [file join [file dirname [info script]] synth_common.tcl]
synth_libraries
synth_read $filelist $top $params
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
