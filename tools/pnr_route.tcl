# ============================================================================
# pnr_route.tcl : timing repair of the routed and extracted unit
# ============================================================================

# The flow repairs hold last on global routes, and detailed routing has moved
# hold slack by up to 15 ps from that estimate. The routed unit is therefore
# extracted, repaired to the same margins, routed and extracted again. The
# router's DRC report is written again by the last routing pass.
define_process_corner -ext_model_index 0 X
repair_routed_timing \
  -setup_margin $::env(AZR_SETUP_MARGIN) \
  -hold_margin  $::env(AZR_HOLD_MARGIN) \
  -extract_args [list -ext_model_file $::env(RCX_RULES)] \
  -route_args   [list -output_drc $::env(REPORTS_DIR)/5_route_drc.rpt]
