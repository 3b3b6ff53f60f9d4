# gatesyn synth_unit.tcl FILELIST TOP SDC OUTDIR [NAME=VALUE..]: synthesize
# one unit alone at the slow corner, with the given parameters, against the
# unit port budgets of SDC, and write its worst slack and endpoints
lassign $argv filelist top sdc out
set parameters [lrange $argv 4 end]
file mkdir $out

source [file join [file dirname [info script]] synth_common.tcl]
synth_libraries
synth_read $filelist $top $parameters
read_sdc $sdc
set_thread_count [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 2}]

synthesize

# Reports
report_results > $out/results.txt
report_wns > $out/wns.txt
report_checks -path_count 40 -group_path_count 2 -format end > $out/paths_end.txt
report_checks -path_count 4 > $out/paths_full.txt
report_checks -to [all_outputs] -path_count 5000 -group_path_count 5000 -format end > $out/outputs_end.txt
report_checks -to [all_registers -data_pins] -path_count 20 -group_path_count 20 -format end > $out/registers_end.txt
