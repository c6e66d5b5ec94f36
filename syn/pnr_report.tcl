# ============================================================================
# pnr_report.tcl : unit figures after routing, one value a line
# ============================================================================

set report_dir $::env(REPORTS_DIR)
set block      [ord::get_db_block]
set dbu        [$block getDbUnitsPerMicron]
set summary    [open $report_dir/azr_pnr.rpt w]

puts $summary "unit $::env(DESIGN_NAME)"

# ============================================================================
# Cells, macros and area
# ============================================================================

# Fill, tap and other physical-only cells are not counted as cells
set cells      0
set macros     0
set cell_area  0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area   [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master getType] eq "CORE"} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}

set core      [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set die       [$block getDieArea]
set die_area  [expr {double([$die dx]) * [$die dy] / $dbu / $dbu}]

puts $summary "cells $cells"
puts $summary "macros $macros"
puts $summary [format "cell_area_um2 %.1f" $cell_area]
puts $summary [format "macro_area_um2 %.1f" $macro_area]
puts $summary [format "core_area_um2 %.1f" $core_area]
puts $summary [format "die_area_um2 %.1f" $die_area]
puts $summary [format "utilization_pct %.1f" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]

# ============================================================================
# Routing
# ============================================================================

# A signal net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $summary "unrouted_nets $unrouted"

# ============================================================================
# Timing at both corners
# ============================================================================

foreach corner $::env(CORNERS) {
  puts $summary [format "setup_wns_%s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $summary [format "setup_tns_%s %.1f" $corner [total_negative_slack -max -corner $corner]]
  puts $summary [format "hold_wns_%s %.1f" $corner [worst_slack -min -corner $corner]]
  puts $summary [format "hold_tns_%s %.1f" $corner [total_negative_slack -min -corner $corner]]
  report_checks -path_delay max -corner $corner -group_path_count 5 > $report_dir/azr_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -group_path_count 5 > $report_dir/azr_hold_$corner.rpt
}

# ============================================================================
# Reset
# ============================================================================

# A unit without rst_n may have no asynchronously reset register, so both
# are counted for the checker. Recovery and removal are reported only where
# the port exists, because a path report from a missing port is an error.
set reset_ports [llength [get_ports -quiet rst_n]]
set async_registers [dict create]
foreach pin [all_registers -async_pins] {
  dict set async_registers [get_full_name [$pin instance]] 1
}
puts $summary "reset_ports $reset_ports"
puts $summary "async_registers [dict size $async_registers]"

if {$reset_ports > 0} {
  report_checks -from [get_ports rst_n] -path_delay min_max -no_line_splits > $report_dir/azr_reset.rpt
}

close $summary
