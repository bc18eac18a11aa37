# Hold repair after the clock tree

# Repair hold again with a larger buffer budget than the flow's own call, because the flow's limit
# of 20% of the instances can stop the repair with short paths still failing at the fast corner.
set hold_margin [expr {[info exists ::env(HOLD_SLACK_MARGIN)] ? $::env(HOLD_SLACK_MARGIN) : 0}]
repair_timing -hold -hold_margin $hold_margin -max_buffer_percent 60 -verbose
