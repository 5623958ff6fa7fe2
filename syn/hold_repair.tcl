# Hold repair with room for port buffers

# A unit that registers most of its port bits on both sides needs a hold buffer on nearly every one
# of them, beyond the default cap of a fifth of its instances, so hold repair runs again here with
# a larger cap.
repair_timing -hold -hold_margin 0 -max_buffer_percent 50
detailed_placement
