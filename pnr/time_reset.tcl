# Time the reset from placement on
# The floorplan still sees the reset unbuffered and leaves it out of timing.
# Placement buffers it, so we read the constraints again with reset_timed
# set, and every later stage times it like any other input. The flow clears
# SDC_FILE before this stage, so the file is found from here.
set ::reset_timed 1
read_sdc [file normalize [file dirname [info script]]/../syn/constraints.sdc]
