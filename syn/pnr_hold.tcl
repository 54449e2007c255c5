# HOLD REPAIR
# Long register chains with no logic between them (the correlator's pipeline) need more hold
# buffers at the fast corner than the flow's repair adds, which stops at a fifth of the instance
# count. The repair goes on here with a cap of one buffer per instance, and the new buffers are
# legalized. At 60 percent and a 40 ps margin the correlator stopped short with hold still failing.
# A unit with PNR_HOLD_TAKES_SETUP set lets hold take setup slack, which the later setup repair
# wins back. In the loop engine the repair otherwise stopped with 24,838 input hold ends failing,
# because its buffers would have cost more than 5 percent of the period in setup slack.
set hold_options {}
if {[info exists ::env(PNR_HOLD_TAKES_SETUP)] && $::env(PNR_HOLD_TAKES_SETUP) eq "1"} {
  lappend hold_options -allow_setup_violations
}
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 {*}$hold_options
detailed_placement
check_placement
