# ============================================================================
# syn.tcl : gatesyn synthesis and timing reports of azr_top
# ============================================================================

# Arguments: file list, output folder, thread count, then Liberty files with
# the macros last, since the first library sets the time unit.
set file_list [lindex $argv 0]
set out_dir   [lindex $argv 1]
set threads   [lindex $argv 2]
set libraries [lrange $argv 3 end]
set sdc_file  $::env(SYNTH_SDC)

# Units that get their own figures, by instance in azr_top
set units {
  u_intake        azr_intake
  u_sector_buffer azr_sector_buffer
  u_detector      azr_detector
  u_ldpc          azr_ldpc
  u_sched         azr_sched
  u_outer         azr_outer
  u_output        azr_output
  u_regs          azr_regs
}

# ============================================================================
# Libraries and sources
# ============================================================================

foreach library $libraries {
  read_liberty $library
}

set_thread_count $threads

# Arrays over 4,096 bits are macros behind the RAM wrappers, so a larger
# flip-flop memory is an error.
set_memory_limit 4096

set_design_rules -same_polarity
set_keep_hierarchy [dict values $units]

source [file join [file dirname [info script]] syn_read.tcl]
azr_read_rtl azr_top $file_list
read_sdc $sdc_file

# ============================================================================
# Synthesis
# ============================================================================

synthesize -profile

write_netlist $out_dir/azr_top.v

# ============================================================================
# Reports
# ============================================================================

report_results              > $out_dir/results.rpt
report_cell_usage           > $out_dir/cells.rpt
report_memories             > $out_dir/memories.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_worst_slack -max     > $out_dir/worst_slack.rpt
report_tns -max             > $out_dir/tns.rpt
report_checks -path_count 10 > $out_dir/paths_top.rpt
report_checks -group_path_count 5000 -format end > $out_dir/endpoints.rpt

foreach {instance module} $units {
  report_checks -path_count 10 -to [get_cells $instance/*] > $out_dir/paths_$instance.rpt
}

# ============================================================================
# Summary by unit
# ============================================================================

# Cells and macros of each kept module, from the cell usage report
proc module_counts {report} {
  set counts [dict create]
  set module ""
  set handle [open $report r]
  foreach line [split [read $handle] "\n"] {
    if {[regexp {^=== (.+) ===$} $line -> name]} {
      set module $name
      dict set counts $module [list 0 0]
    } elseif {$module ne "" && [regexp {^\s+(\d+)\s+\S+\s+cells$} $line -> cells]} {
      dict set counts $module [list $cells [lindex [dict get $counts $module] 1]]
    } elseif {$module ne "" && [regexp {^\s+(\d+)\s+\S+\s+fake\S+$} $line -> macros]} {
      set entry [dict get $counts $module]
      dict set counts $module [list [lindex $entry 0] [expr {[lindex $entry 1] + $macros}]]
    }
  }
  close $handle
  return $counts
}

# Worst slack of the first path in a report, or none
proc first_slack {report} {
  set handle [open $report r]
  set text [read $handle]
  close $handle
  if {[regexp {slack (-?[0-9.]+)} $text -> slack]} {
    return $slack
  }
  return none
}

# Least slack of every path in a report, or none. The estimate lists its
# paths by group, so its first path need not be the latest.
proc least_slack {report} {
  set handle [open $report r]
  set text [read $handle]
  close $handle
  set least none
  foreach {match slack} [regexp -all -inline {slack (-?[0-9.]+)} $text] {
    if {$least eq "none" || $slack < $least} {
      set least $slack
    }
  }
  return $least
}

set counts [module_counts $out_dir/cells.rpt]
set summary [open $out_dir/units.rpt w]
puts $summary "estimated_slack [least_slack $out_dir/estimate.rpt]"
puts $summary [format "%-18s %-18s %10s %7s %14s" unit module cells macros netlist_slack]
foreach {instance module} $units {
  set entry [dict get $counts $module]
  puts $summary [format "%-18s %-18s %10d %7d %14s" $instance $module \
    [lindex $entry 0] [lindex $entry 1] [first_slack $out_dir/paths_$instance.rpt]]
}
set entry [dict get $counts "design hierarchy"]
puts $summary [format "%-18s %-18s %10d %7d %14s" all azr_top \
  [lindex $entry 0] [lindex $entry 1] [first_slack $out_dir/paths_top.rpt]]
close $summary
