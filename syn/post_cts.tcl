# Hold repair after clock tree synthesis
#
# Wide register-to-register copies (512-bit words) miss hold at the fast corner
# by a few tens of ps each, and the flow's own repair stops at its buffer limit
# with thousands of endpoints left. We repair again with a higher limit.

repair_timing -hold -hold_margin 0 -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
