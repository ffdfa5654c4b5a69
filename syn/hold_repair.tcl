# Second hold repair after the clock tree, with room for more buffers

# Units with many short register-to-register paths (the result writer's
# queues, for example) need more hold buffers than the flow's repair may add,
# because the clock uncertainty counts against hold as well.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 50
detailed_placement
check_placement -verbose
