# Hold repair after the clock tree

# Repair hold again with a larger buffer budget than the flow's own call. At the fast corner the
# 40 ps clock uncertainty leaves most short register-to-register paths short of hold, and the
# flow's limit of 20% of the instances stops the repair with paths still failing.
set hold_margin [expr {[info exists ::env(HOLD_SLACK_MARGIN)] ? $::env(HOLD_SLACK_MARGIN) : 0}]
repair_timing -hold -hold_margin $hold_margin -max_buffer_percent 60 -verbose
