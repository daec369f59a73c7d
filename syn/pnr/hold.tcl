# Second hold pass after the clock tree
#
# The input minimum delay is one value for both corners, counted from the ideal clock
# edge, so the inputs of a unit with a long tree can need more delay buffers than the
# flow's own pass may add. A pass that runs out of buffers is logged and the flow goes
# on, so that the final report shows what is left.

set hold_args [list -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) -verbose]
if { [catch { log_cmd repair_timing {*}$hold_args } message] } {
  puts "Hold repair stopped: $message"
}
log_cmd detailed_placement
check_placement -verbose
