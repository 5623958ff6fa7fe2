# Hold repair with room for port buffers

# Keep the unit's hold margin where its configuration sets one
set hold_margin 0
if {[info exists ::env(HOLD_SLACK_MARGIN)]} {
  set hold_margin $::env(HOLD_SLACK_MARGIN)
}

# A unit that registers most of its port bits on both sides needs a hold buffer on nearly every one
# of them, beyond the default cap of a fifth of its instances, so hold repair runs again here with
# a larger cap.
repair_timing -hold -hold_margin $hold_margin -max_buffer_percent 50
detailed_placement
