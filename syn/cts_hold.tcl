# HOLD REPAIR WITHOUT THE BUFFER CAP
# Where ports feed register files directly, as in the ray store, thousands
# of port paths need hold padding and the flow's repair stops at its cap of
# 20 % new buffers. The port clock carries one latency for both corners, the
# earliest arrival at BC, so these paths read about 150 ps short at WC. The
# repair runs again here with no cap, which only adds delay.
if {[worst_slack -min] < $::env(HOLD_SLACK_MARGIN)} {
  repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
  detailed_placement
  check_placement -verbose
}
