# Hold repair past the flow's buffer share
# Every unit input may change 10 ps after the edge at the clock port, while
# a register behind it sees the edge some 200 ps later through the unit's own
# clock tree. A unit whose inputs feed registers directly (the crossbar's own
# logic has over 11,000) needs more hold buffers than the flow's repair adds
# before it stops at its share, so we repair hold again here with the share
# of HOLD_BUFFER_PERCENT. A unit that already meets hold gets nothing.
proc hold_state {} {
  format "worst hold %.1f ps, %d instances" [worst_slack -min] \
    [llength [[ord::get_db_block] getInsts]]
}

puts "Hold repair after the clock tree: [hold_state]"
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) -verbose

detailed_placement
check_placement -verbose
estimate_parasitics -placement
puts "Hold repair done: [hold_state]"
