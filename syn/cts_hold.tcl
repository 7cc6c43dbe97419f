# Hold repair past the default buffer cap
#
# Nearly every input of a unit feeds a register directly, and its minimum
# input delay is far below the clock insertion delay, so most endpoints need
# several hold buffers. The flow's own repair stops at 20% new buffers, so we
# finish the hold repair here with a higher cap before the design is routed.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
