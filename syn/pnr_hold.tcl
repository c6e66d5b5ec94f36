# ============================================================================
# pnr_hold.tcl : hold repair of unit inputs after clock tree synthesis
# ============================================================================

# A unit input arrives 50 ps after the ideal clock edge, but the registers
# behind it see the whole insertion delay of the tree. Where one input feeds
# every entry of a queue, the stage's hold repair stops at its default buffer
# cap of 20 % with ends still missing, so it runs again here with a higher cap.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
