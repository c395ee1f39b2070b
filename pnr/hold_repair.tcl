# =============================================================================
# hold_repair.tcl : second hold repair after the clock tree
# =============================================================================

# The flow's own repair stops once it has added buffers equal to 20 % of the
# cells. This pass goes on to the cap that the layout sets.
repair_timing -hold \
  -hold_margin        $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent $::env(SBK_HOLD_BUFFERS)

detailed_placement
check_placement
