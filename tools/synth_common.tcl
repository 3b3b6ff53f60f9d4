# Steps shared by the synthesis scripts: the slow-corner libraries and the
# sources of a file list with the top's parameters

proc synth_libraries {} {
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
}

# PARAMETERS holds NAME=VALUE words for the top
proc synth_read {filelist top parameters} {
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
}
