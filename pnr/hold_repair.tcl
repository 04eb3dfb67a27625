# ============================================================================
# hold_repair.tcl : hold repair without the buffer cap, after the tree
# ============================================================================

# Where ports feed RAM macros directly, hold repair needs more buffers than
# the default share of the instance count. Repair again without that cap,
# then legalize the new buffers.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
