# HOLD REPAIR
# Long register chains with no logic between them (the correlator's pipeline) need more hold
# buffers at the fast corner than the flow's repair adds, which stops at a fifth of the instance
# count. The repair goes on here with a cap of one buffer per instance, and the new buffers are
# legalized. At 60 percent and a 40 ps margin the correlator stopped short with hold still failing.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100
detailed_placement
check_placement
