# ============================================================================
# pnr_hold.tcl : reset delay and hold repair after clock tree synthesis
# ============================================================================

# ============================================================================
# Reset delay
# ============================================================================

# Where rst_n reaches few registers, placement builds no tree on it, and the
# reset arrives long before the clock at the end of a large tree, so removal
# fails. Hold repair does not always mend it. Buffers are put in after the
# port one at a time until removal meets the hold margin at every corner, and
# kept from later repairs.
proc azr_removal_slack {} {
  set worst ""
  foreach corner $::env(CORNERS) {
    foreach path [find_timing_paths -from [get_ports rst_n] -path_delay min -corner $corner] {
      set slack [sta::time_sta_ui [$path slack]]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
  }
  return $worst
}

set reset_delay_limit 64
if {[llength [get_ports -quiet rst_n]] > 0} {
  set reset_delays 0
  set removal [azr_removal_slack]
  while {$removal ne "" && $removal < $::env(HOLD_SLACK_MARGIN)
         && $reset_delays < $reset_delay_limit} {
    set buffer [insert_buffer -buffer_cell BUFx2_ASAP7_75t_R -net [get_nets rst_n] \
                  -buffer_name azr_reset_delay -net_name azr_reset_delay]
    set_dont_touch $buffer
    incr reset_delays
    estimate_parasitics -placement
    set removal [azr_removal_slack]
  }
  puts "azr_reset_delay: $reset_delays buffers, removal slack $removal"
}

# ============================================================================
# Hold repair
# ============================================================================

# A unit input arrives 50 ps after the ideal clock edge, but the registers
# behind it see the whole insertion delay of the tree. Where one input feeds
# every entry of a queue, the stage's hold repair stops at its default buffer
# cap of 20 % with ends still missing, so it runs again here with a higher cap.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
