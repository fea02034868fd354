# A unit taken alone has ports and macro pins that need more hold padding than the flow's
# repair may add by default, so hold is repaired again here with a higher buffer cap. Reaching
# the cap ends the repair with an error, which is caught because the sign-off hold check still
# reports whatever is left.
set hold_margin $::env(HOLD_SLACK_MARGIN)
if {[catch {repair_timing -hold -hold_margin $hold_margin -max_buffer_percent 60} message]} {
  puts "hold repair stopped: $message"
}
detailed_placement
check_placement
